Arberth-ME interface specification
==================================

Arberth-ME is a matching engine for one instrument partition. Eight gateways
send 32-byte order messages, each stamped at the wire with 64-bit nanosecond
time. The engine merges the eight streams and its own internal events into one
global order by timestamp, gives every released item a global sequence
number, and runs the resulting stream through one book engine that serves 64
instruments from shared SRAM. Everything after the sequencer is a function of
the sequenced stream alone, so replaying the journal reproduces every report,
every market data message and every book.

This document fixes what is seen at the ports and registers. It is written so
that a testbench and a reference model can be built from it without the RTL.

Top-level ports
---------------

The block has one clock and one active-low asynchronous reset. All AXI4-Stream
ports are 64 bits wide with an 8-bit ``tkeep`` and ``tlast``; they carry no
``tid``, ``tdest`` or ``tuser``. In the table, ``N`` runs from 0 to 7.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, synchronised inside
   * - ``time_i``
     - in
     - 64
     - time core, nanoseconds, never decreasing
   * - ``inN_tvalid_i``, ``inN_tready_o``, ``inN_tdata_i``, ``inN_tkeep_i``, ``inN_tlast_i``
     - slave
     - 64
     - order entry from gateway N (session N)
   * - ``rptN_tvalid_o``, ``rptN_tready_i``, ``rptN_tdata_o``, ``rptN_tkeep_o``, ``rptN_tlast_o``
     - master
     - 64
     - execution reports for session N
   * - ``md_tvalid_o``, ``md_tready_i``, ``md_tdata_o``, ``md_tkeep_o``, ``md_tlast_o``
     - master
     - 64
     - market data
   * - ``jnl_tvalid_o``, ``jnl_tready_i``, ``jnl_tdata_o``, ``jnl_tkeep_o``, ``jnl_tlast_o``
     - master
     - 64
     - journal and drop copy
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i`` (12), ``apb_pwdata_i`` (32), ``apb_pstrb_i`` (4), ``apb_pprot_i`` (3)
     - in
     -
     - APB4 requester side
   * - ``apb_pready_o``, ``apb_prdata_o`` (32), ``apb_pslverr_o``
     - out
     -
     - APB4 completer side

The top-level parameters ``FeatAuction``, ``FeatIceberg``, ``FeatStp`` and
``FeatSnapshot`` select the build options. The reduced build has all four
off. The default build has all four on (see build options).

Byte order
~~~~~~~~~~

Every frame is sent beat 0 first. Within a beat, byte 0 of the frame is
``tdata[7:0]``, so a 64-bit field at byte offset 0 is the whole of beat 0 and
multi-byte fields are little-endian. Bit ranges below are given within a beat.
The shared package ``ame_pkg`` holds the same layouts as packed structs
(``order_msg_t``, ``event_msg_t``, ``report_t``, ``md_msg_t``).

Clock, reset and initialisation
-------------------------------

There is one clock domain. ``rst_ni`` is asserted asynchronously and released
through a two-flop synchroniser, so the logic leaves reset two clock edges
after ``rst_ni`` rises. Reset clears all control state, every counter, every
port state (all ports are down), the sequence numbers and the instrument
table. RAM contents are not reset.

After reset an initialisation pass clears the valid state that lives in RAM
(order-ID map, level directory, leaf bitmaps, ownership bitmaps, instrument
table). It takes about 2,100 cycles. ``STATUS.init_done`` shows when it has
finished. Until then every ingress port holds ``tready`` low and the sequencer
releases nothing. The APB port is usable from the first cycle after reset, so
software can configure ports and sessions while initialisation runs. A port
enabled before ``init_done`` joins normally, but its ingress only takes data
once ``init_done`` is set.

The output ports hold ``tvalid`` low in reset and until they have data. No
port accepts a transfer while the logic behind it is in reset. Every output
``tvalid`` and ``tlast`` is driven from flops that reset clears, so the first
cycle after reset shows ``tvalid`` and ``tlast`` low on every output port. A
frame that was partly sent when reset came is not resumed, and the first
frame after reset starts at beat 0 with its stream's sequence number 1.

Order-entry messages
--------------------

An order-entry message is exactly four beats (32 bytes) with ``tlast`` on the
fourth and every ``tkeep`` bit set.

.. list-table:: Order-entry message
   :header-rows: 1

   * - Beat
     - Bits
     - Field
     - Meaning
   * - 0
     - 63:0
     - timestamp
     - gateway wire time, ns
   * - 1
     - 31:0
     - session_seq
     - session sequence number, first message after a port joins is 1
   * - 1
     - 39:32
     - msg_type
     - 1 new order, 2 cancel, 3 cancel-replace, 4 mass cancel, 5 heartbeat
   * - 1
     - 47:40
     - instrument
     - 0 to 63
   * - 1
     - 48
     - side
     - 0 buy, 1 sell
   * - 1
     - 49
     - ord_type
     - 0 limit, 1 market
   * - 1
     - 51:50
     - tif
     - 0 day, 1 IOC, 2 FOK, 3 reserved
   * - 1
     - 52
     - post_only
     -
   * - 1
     - 53
     - mc_instr_filter
     - mass cancel: only orders of ``instrument``
   * - 1
     - 54
     - mc_side_filter
     - mass cancel: only orders of ``side``
   * - 1
     - 63:55
     - reserved
     - must be zero
   * - 2
     - 31:0
     - clordid
     - client order ID
   * - 2
     - 63:32
     - orig_or_display
     - original client order ID (cancel, cancel-replace), display quantity (new order, 0 means not an iceberg)
   * - 3
     - 31:0
     - price
     - signed ticks
   * - 3
     - 63:32
     - quantity
     - unsigned

A heartbeat is a full message of type 5. Only its timestamp is read.

Ingress
-------

Each port buffers up to 64 messages. ``tready`` is raised at the start of a
message only when a whole free slot exists, and once the first beat of a
message is taken the other three are taken without a bubble from the ingress
side. ``tready`` is low while the block is in reset or initialising and while
the port is down, leaving or dead.

Ingress drops a message and counts it in ``DROP_COUNT[N]`` when:

* ``tlast`` is not on the fourth beat (a longer frame is consumed up to its
  ``tlast`` and dropped once),
* any beat has a ``tkeep`` other than ``8'hff``,
* ``msg_type`` is not 1 to 5,
* the timestamp is below the port's watermark (equal is accepted),
* the timestamp is at or below the port's join time,
* ``FUTURE_BOUND`` is not zero and the timestamp is more than
  ``FUTURE_BOUND`` above ``time_i`` in the cycle its first beat is taken,
* its port left or died while the message was in progress. The message is
  still taken to its end, and is dropped even when the port has joined again
  by then.

These checks apply to heartbeats as well, so a heartbeat stamped below the
watermark is dropped and counted. The watermark of a port is the largest
timestamp it has accepted, from data or from a heartbeat. A heartbeat moves the watermark and is not buffered. A
message dropped at ingress never reaches the sequencer, gets no sequence
number and no report, because its session and timestamp cannot be trusted.

Sequencing
----------

Port states
~~~~~~~~~~~

Every port is down after reset.

.. list-table::
   :header-rows: 1

   * - State
     - Ingress
     - Release rule
     - Left by
   * - down
     - closed
     - left out
     - a ``PORT_ENABLE`` write of 1 (to joining)
   * - joining
     - open, stamps above the join time
     - left out
     - release of its port-up event (to live)
   * - live
     - open
     - included
     - a ``PORT_ENABLE`` write of 0 (to leaving), silence (to dead)
   * - leaving
     - closed
     - watermark counts as infinite
     - release of its port-down event (to down)
   * - dead
     - closed
     - left out
     - a ``PORT_ENABLE`` write of 1 (to joining)

When software writes 1 to a down or dead port's ``PORT_ENABLE`` bit, the port
joins. A port-up event stamped with ``time_i`` (the join time ``t_up``) is
queued, carrying the port's ``SESSION_CFG`` value in its argument. When that
event is released the port is live, and its watermark is the larger of
``t_up`` and the largest stamp it took while joining. Messages stamped at or
below ``t_up`` are dropped at ingress.

When software writes 0 to a joining or live port's bit, the port leaves. A
port-down event stamped with ``time_i`` is queued and ingress closes at the
next message boundary. A leaving port's messages that are already buffered
are still released in order, and its watermark counts as infinite, because no
more data will come. When the port-down event is released the port is down,
and whatever its buffer still holds is dropped and counted. A write of 1 to a
leaving port, or to a port whose port-down still waits for room in the event
queue, is ignored. The bit then reads 0, and software writes 1 again once the
port is down.

A live port is declared dead when its buffer is empty and ``time_i`` is more
than ``SILENCE_BOUND`` past its watermark (a bound of zero disables this). The
sequencer checks one port a cycle, so the death comes 5 to 13 cycles after the
bound has passed, and only if the buffer is still empty then. The port is left
out of the release rule from the cycle of its death. A message whose first
beat was taken in between, and which is not yet in the buffer when the port
dies, is dropped with the port and counted in ``DROP_COUNT[N]``. A port-dead
event stamped with ``time_i`` is queued so that the death is reported and
journaled in sequence. A dead port stays dead until software enables it
again.

Release rule
~~~~~~~~~~~~

The sequencer has nine sources: the eight ports and the internal event queue.
Each port has a rank, and the ranks are a permutation of 0 to 7 (rank ``N``
for port ``N`` after reset).

The sequencer releases the head with the smallest key (timestamp, class,
rank), where the internal queue beats every port at an equal timestamp and a
smaller rank wins among ports. It may release the head ``m`` of port ``p``,
stamped ``t``, only when both of these hold:

* every other live port ``q`` has a buffered head, or a watermark above
  ``t``, or a watermark equal to ``t`` and a larger rank than ``p``,
* no internal event stamped at or below ``t`` can still be raised, that is
  the next internal event is stamped above ``t``, or ``time_i`` has passed
  ``t`` and the timer has ruled out a tick at or below ``t``.

It may release the next internal event, stamped ``t``, when every live port
has a buffered head or a watermark at or above ``t``.

After a port's message is released, that port takes rank 7 and the ports that
ranked behind it move up by one, so a burst at one timestamp alternates
between the ports that hold it. Internal events do not change ranks.

For example, ports 0 and 1 both hold messages at time 100 and port 2 is live
with a watermark of 100 from a heartbeat. Port 0 (rank 0) may go first,
because port 2 ranks after it. Port 0 then takes rank 7, so port 1 holds rank
0 and goes next. Had port 2 held data at 100, it would have been released
after port 1. Whether port 2's heartbeat arrived before or after the
messages does not change the order.

The release order is therefore a function of the (port, timestamp) streams,
the join and leave times and the internal events alone, and never of the
cycle in which a message arrived. Ports in the leaving state count as having
an infinite watermark, and down, joining and dead ports are left out.

Internal events
~~~~~~~~~~~~~~~

Internal events other than ticks enter one 16-entry queue, one every second
cycle at most, and are stamped with ``time_i`` in the cycle they enter. A
tick is stamped with its multiple of the tick interval and waits in the
timer. The next internal event is the tick or the head of the queue,
whichever has the lower stamp, and the tick when both are equal, so internal
events are released in timestamp order. The timer raises a tick a few cycles
after ``time_i`` crosses its multiple, and until then a queued event stamped
at or above the multiple waits behind it. Requests that wait together enter
the queue in this order: slow-consumer disconnects (lowest port first), port
deaths (lowest port first), port up and down (lowest port first, a port's up
before its down), journal stall, software commands.

.. list-table:: Event codes (``event_msg_t.code``)
   :header-rows: 1

   * - Code
     - Name
     - Raised by
     - Argument
   * - 0x01
     - tick
     - timer
     - ``arg[7:0]`` the value of ``SNAPSHOT_DEPTH`` when the tick left the
       timer
   * - 0x02
     - port up
     - ``PORT_ENABLE`` write of 1
     - ``arg[31:0]`` session configuration
   * - 0x03
     - port down
     - ``PORT_ENABLE`` write of 0
     -
   * - 0x04
     - port dead
     - silence bound
     -
   * - 0x05
     - slow consumer
     - egress high-water mark
     -
   * - 0x06
     - journal stall
     - journal or market data output stall
     -
   * - 0x10
     - instrument state
     - software
     - ``arg[2:0]``: 0 close, 1 pre-open, 2 open, 3 halt, 4 resume
   * - 0x11
     - set tick
     - software
     - ``arg[4:0]``: tick size is ``2**arg``
   * - 0x12
     - set bands
     - software
     - ``arg[31:0]`` static band, ``arg[63:32]`` dynamic band, in ticks, 0 disables
   * - 0x13
     - set limits
     - software
     - ``arg[31:0]`` maximum order quantity (0 is no limit), ``arg[36:32]``
       iceberg ratio shift, ``arg[47:40]`` volatility interruption length in
       ticks
   * - 0x14
     - set reference price
     - software
     - ``arg[31:0]``, also sets the last trade price
   * - 0x15
     - recenter
     - software
     - ``arg[31:0]`` new window base, a multiple of 64
   * - 0x16
     - kill instrument
     - software
     -
   * - 0x17
     - kill session
     - software
     -
   * - 0x18
     - unkill session
     - software
     -
   * - 0x19
     - resume all
     - software
     -

An event travels as a 32-byte frame: beat 0 is the stamp, beat 1 holds the
code in bits 7:0, the session in bits 15:8 and the instrument in bits 23:16,
and beat 2 is the 64-bit argument. Other bits are zero.

Nothing raised into a full queue is lost. Each request waits in a latch of
its own until there is room, and is stamped when it enters.

.. list-table:: Requests while the queue is full
   :header-rows: 1

   * - Request
     - While it waits
   * - port dead
     - the port is already dead and left out of the release rule
   * - port up, port down
     - the port keeps its state (down or dead, live or joining) until the
       event enters, and the join time is the stamp
   * - slow consumer
     - no port-up of the same port is taken, so the request stays current
   * - journal stall
     - at most one waits, and none is raised again until a resume-all enters
       the queue
   * - software command
     - waits in the command queue, and a ``CMD`` write into a full command
       queue is refused

A slow-consumer request enters ahead of the port deaths and port events that
wait with it, because the report that raised it belongs to the connection
before any of them. A request of a connection older than the port's latest
port-up in the queue is dropped instead (see slow consumers).

Timer ticks are raised when ``time_i`` crosses one or more whole multiples of
the tick interval, stamped at the largest multiple not above ``time_i``.
When ``time_i`` steps by 1,024 ns or more in one cycle and passes several
multiples, the multiples not yet ticked give one tick, stamped at the largest
multiple passed. Multiples that ``time_i`` passes one at a time while a tick
waits to be released each get their own tick, released in order. A tick that
waits keeps the release rule from passing its stamp. The tick interval is
``TICK_INTERVAL``, except that a non-zero value below 1,024 ns is used as
1,024 ns (a value of 100 gives ticks at multiples of 1,024). The minimum
leaves the timer time to raise one tick per crossing.

When the interval changes, every multiple of the old interval up to the value
of ``time_i`` two cycles before the change takes effect is ticked, and the
first tick of the new interval is at its first multiple above that value. The
change takes effect in the cycle after the write, unless the timer is busy
with a tick that is due, waits to be released or is still being worked out.
The change then waits for it, so no tick is lost. Working out the first
multiple of a new interval, or the largest multiple a step of ``time_i`` has
passed, takes up to 140 cycles. Until it is done, port messages and internal
events stamped at or above the time the new interval counts from, or at or
above the first multiple not ticked before the step, are held back by the
release rule, although they still enter and are stamped as usual. A zero
interval stops the timer. Ticks drive every
time-based action after the sequencer, so those actions land at fixed places
in the sequence.

Sequence numbers
~~~~~~~~~~~~~~~~

Every released message and event gets a 64-bit global sequence number. The
first release after reset is number 1 and every later one is one more, with
no gaps. Heartbeats and dropped messages get no number.

Sessions
--------

Session ``N`` is port ``N``. A session is enabled by its port-up event, which
also sets its expected sequence number to 1 and latches its configuration,
and disabled by port-down, port-dead and slow-consumer events. The kill switch
is separate and survives a reconnect.

Each sequenced message is checked in this order, and the first failing check
gives the reject reason:

#. the session is enabled (``SESSION_DISABLED``),
#. the session is not killed (``SESSION_KILLED``),
#. the session sequence number equals the expected one. A lower number is a
   duplicate (``SEQ_DUPLICATE``) and a higher one a gap (``SEQ_GAP``), and
   neither moves the expected number. An equal number moves it by one,
   whatever a later check decides,
#. the throttle. The window is ``timestamp >> throttle_shift`` and the count
   restarts when the window changes. Every message that reaches this check
   counts. When ``throttle_limit`` is not zero and the count before this
   message has reached it, the message is rejected (``THROTTLED``). A port-up
   restarts neither the count nor the stored window number, so a reconnect
   inside one window keeps the count. The next message's window is compared
   with the stored number as it is, also when the new configuration has
   another ``throttle_shift``,
#. the static fields. An instrument above 63 (for new order, cancel and
   cancel-replace, and for mass cancel when ``mc_instr_filter`` is set),
   reserved bits that are not zero, or ``tif`` 3 give ``BAD_FIELD`` on any
   message. A new order gives ``BAD_FIELD`` when it is a market order with
   ``post_only``, when it is post-only with IOC or FOK, or when it has a
   display quantity and is a market, IOC or FOK order. A cancel-replace gives
   ``BAD_FIELD`` unless it is a limit day order without ``post_only``. A zero
   quantity on a new order or cancel-replace gives ``ZERO_QTY`` when none of
   these ``BAD_FIELD`` checks fails,
#. the build. A display quantity on a new order without the iceberg option
   gives ``FEATURE_ABSENT``.

Apart from the ``tif`` 3 check above, the order flags of a cancel or a mass
cancel are not read, and neither is the display field of a cancel-replace,
which carries the original client order ID. ``NOT_SUPPORTED`` keeps its
code for later message kinds, and neither the session stage nor the book
engine gives it in this release.

Books
-----

Instruments
~~~~~~~~~~~

Each instrument has a state, a window base, a tick size, a static band around
its reference price, a dynamic band around its last trade price, a maximum
order quantity, an iceberg ratio shift, a reference price and a last trade
price. After reset every instrument is closed with all of these zero.

.. list-table:: Instrument states
   :header-rows: 1

   * - Value
     - State
     - New orders
     - Cancels
   * - 0
     - closed
     - rejected
     - taken
   * - 1
     - pre-open
     - rest without matching
     - taken
   * - 2
     - continuous
     - match, then rest
     - taken
   * - 3
     - halted
     - rejected
     - taken
   * - 4
     - volatility interruption
     - rest without matching
     - taken

Pre-open and volatility interruption are the call phases. In a call phase a
limit order rests without matching, so the book may be crossed, and
cancel-replace is taken. Market, IOC and FOK orders are rejected there with
``CALL_PHASE``. Cancel-replace is taken in the states that take new orders and
rejected with ``INSTR_STATE`` in the others.

.. list-table:: State commands
   :header-rows: 1

   * - Command
     - Allowed from
     - Result
   * - close
     - any state
     - closed
   * - pre-open
     - closed
     - pre-open
   * - open
     - closed, pre-open
     - continuous
   * - halt
     - pre-open, continuous, volatility interruption
     - halted, remembering the state it came from
   * - resume
     - halted
     - the remembered state
   * - kill instrument
     - any state
     - halted, remembering the state it came from (a halted instrument keeps
       the state it remembers), with its whole book cancelled

A command that is not allowed is rejected with ``BAD_COMMAND``, and so is any
instrument command naming an instrument above 63. A recenter is allowed only
in the closed, pre-open and halted states and only to a base that is a
multiple of 64, and otherwise it is rejected with ``BAD_COMMAND``.
Argument bits outside the fields listed for a command are ignored. A rejected
command is reported in the journal only, because it belongs to no session.
Its record is a rejected report (type 0x02) with session 0, the reason and
the command's instrument field as written (all 8 bits), no handle, and every
other field zero.

Every move into continuous trading (open, a resume that returns to continuous
trading, and the end of a volatility interruption) first runs the uncross
when the book is crossed, so a book is never crossed in continuous trading.
A close cancels nothing. A book that a call phase left crossed stays crossed
while the instrument is closed, and the next open uncrosses it, whether it
comes from the closed state or from a later pre-open.
The volatility interruption is entered only through the dynamic band and left
only on a timer tick, as described under volatility interruptions below.

A journal-stall event sets a global halt that makes every instrument reject
new orders and cancel-replaces as if halted, and a resume-all command clears
it. Cancels are taken throughout. While the global halt is set no trade can
happen: an open or resume command is rejected with ``BAD_COMMAND`` and timer
ticks do not count towards the end of a volatility interruption.

The instrument table is split by how its fields are written. The settings
that only commands change (remembered state, window base, tick size, bands,
maximum quantity, iceberg ratio shift and reference price) are kept in a
64-entry RAM, which the initialisation pass clears. The state, last trade
price and interruption length of every instrument are kept in registers that
reset clears, because trades, band breaches and tick ends write them outside
commands. A command reads its record from the RAM and is evaluated two cycles
after it is offered, or later when engines keep the RAM busy with reads. Its settings are written to the RAM in the first cycle
after the commit in which no engine reads a record, and until then a read of
that instrument is answered from the waiting write, so a command counts for
the next message whatever the cycle of the write.

For the interruption, the table keeps one mark for each instrument instead of
a count. Counted ticks (those that arrive while the global halt is clear) are
numbered modulo 512. While an instrument is in the interruption its mark is
the number of the tick that ends it, and every counted tick compares its own
number with the mark of each instrument in the interruption. A halt or a kill
during the interruption turns the mark into the count so far, a resume turns
it back into an end tick, and a set limits command during the interruption
moves the end tick by the change of length, or to the next tick when the new
length is at or below the count. The rules below are the same as with a count.

New orders
~~~~~~~~~~

A new order is a limit or a market order (``ord_type``) with a time in force
of day, IOC or FOK (``tif``), and a limit order may be post-only or an iceberg
(a non-zero display quantity). The book engine checks a new order in this
order, each failure a reject:

#. the instrument is in a state that takes new orders and the global halt is
   clear (``INSTR_STATE``),
#. the price is a multiple of the tick size (``TICK``),
#. with a static band, ``|price - reference| <= band`` (``STATIC_BAND``),
#. with a maximum quantity, ``quantity <= maximum`` (``MAX_QTY``),
#. the price is inside the window ``[base, base + 511]`` (``WINDOW``),
#. for an iceberg, ``quantity <= display << min(iceberg_shift, 8)``,
   computed without overflow (``ICEBERG_PEAK``). The shift is held at 8 so
   that one iceberg gives at most 256 slices and one message a bounded number
   of fills,
#. no live order of the session has the same client order ID
   (``DUPLICATE_ID``),
#. in a call phase the order is a limit day order, and without the auction
   option it would not cross the best opposite level (``CALL_PHASE``),
#. in continuous trading a post-only order would not cross the best opposite
   level (``POST_ONLY_CROSS``).

A market order has no price. Checks 2, 3 and 5 are skipped for it, its price
field is not read, and its reports carry price 0 where they would carry its
limit. A reject is the exception, because it repeats the message's fields,
price field included. A display quantity at or above the quantity makes an
iceberg whose whole quantity is displayed, which behaves as a plain order but
still takes two handles. The check of the peak against zero in the iceberg
rule cannot fail, because a zero display quantity means a plain order.

A passed order is accepted. The accept report gives the handle that the order
will use if it rests: the next handle of the allocator (see handles below),
or no handle when every handle is in use. An iceberg needs two handles, the
next two of the allocator, and its accept report gives the first of them, or
no handle when fewer than two are free. Market, IOC and FOK orders never rest
and their accept report gives no handle. An order accepted without a handle
can trade but cannot rest.

In continuous trading the order then matches while quantity remains and the
best opposite level crosses its limit (a buy crosses an ask at or below its
price, a sell a bid at or above, and a market order crosses every level).
Each fill is against the head order of that level, for the smaller of the
aggressor's open quantity and the resting order's displayed quantity, at the
resting order's price. A resting order whose open quantity is used up leaves
the book. Fills follow strict price-time priority: better prices first, and
within a price the order that rested or refreshed first.

With a dynamic band set, a fill whose price is more than the band away from
the instrument's last trade price is not done. The reference is the last
trade price as it stood when the message started, and it is updated to the
message's last fill price only when the message completes, so one sweep
cannot walk the band along with it. The band is checked on the best level
before self-trade prevention looks at its head order. A fill that is not done
for the band starts a volatility interruption (see below).

When matching stops, the remainder of the order is handled by its type:

.. list-table::
   :header-rows: 1

   * - Order
     - Remainder
   * - limit day, post-only, iceberg
     - rests at the tail of its price level
   * - limit IOC
     - cancelled (``IOC_REMAINDER``)
   * - market, day or IOC
     - cancelled (``MARKET_REMAINDER``)
   * - stopped by the band, limit day
     - rests in the volatility interruption that the breach started, or is
       cancelled (``BAND_BREACH``) without the auction option
   * - stopped by the band, market or IOC
     - cancelled (``BAND_BREACH``)
   * - stopped by self-trade prevention
     - cancelled (``STP``), see below

A cancel of a remainder, for any reason, carries the order's own client order
ID, its handle from the accept report, its limit price (0 for a market order)
and the cancelled quantity. Resting needs a handle (two for an iceberg), an
order-ID map entry, a level and room in the level total. When one is missing
the remainder is cancelled with ``STORE_FULL``, ``MAP_FULL``, ``LEVEL_FULL``
or ``LEVEL_TOTAL``, checked in that order, and the fills already made stand,
so the order's quantity still adds up.

FOK orders
~~~~~~~~~~

An FOK order (limit or market) is decided before any fill by a read-only pass
over the opposite side, from the best level while a level crosses the limit
and lies within the dynamic band of the latched reference. Without an STP
group on the aggressor's session the pass adds up the level totals (hidden
quantity included). With a group it visits each level's orders in FIFO
order and counts what matching would fill. An order of the same group is not
counted. When the session's action is cancel resting, every other order
counts its whole open quantity, because matching stays in a level until it is
empty. When the action is cancel aggressor or cancel both, the first order of
the same group ends the pass, and the orders before it in that level count
only their displayed quantity, because an iceberg's refreshed slice goes to
the tail behind that order and is never reached. In a level that the pass
crosses to its tail without meeting an order of the group, every order counts
its whole open quantity. For example, a level holding
an iceberg of another session displaying 10 of 100 and then an order of the
aggressor's group gives a count of 10 under cancel aggressor and 100 under
cancel resting. The pass stops as soon as the count reaches the order's
quantity. When the count reaches the quantity the
order executes in full exactly as an ordinary order would, including the
self-trade cancels that the pass met. Otherwise its accept report is followed
by one cancel of the whole quantity (``FOK_KILL``), and the book is unchanged.
The pass runs inside the FOK's own message and holds the sequence behind it
for at most 16 cycles plus 4 cycles per level it visits, or, with an STP
group, 4 cycles per order it visits and 2 more for each iceberg among them.
An iceberg costs more because the pass reads its extension too, for the
hidden quantity, once the main record has named it.

Post-only orders
~~~~~~~~~~~~~~~~

A post-only order is a limit day order that must add liquidity. In continuous
trading it is rejected with ``POST_ONLY_CROSS`` when its price crosses the
best opposite level, and otherwise it rests without matching. In a call phase
it rests like any limit order.

Cancels and mass cancels
~~~~~~~~~~~~~~~~~~~~~~~~

A cancel names the order by the session's own ID and the original client
order ID. An unknown ID, including an order that has already ended, is
rejected with ``UNKNOWN_ORDER``. A cancel is taken in every instrument state.
Its instrument and side are not compared with the order's, and its cancel
report carries the order's instrument and side.

The unlink engine reads the order, then its level, takes the order out of the
level list and frees its handles. An iceberg sits in the list by its main
record alone, so only that record is unlinked. The engine reads the
extension, which the main record's body names, for the hidden quantity and
the level id before it reads the level, and frees the extension after the
main record.

A mass cancel cancels every resting order of the session, filtered by
instrument and by side when the flags are set, in ascending handle order
(``MASS_CANCEL``), and then reports the number cancelled. The same mass cancel
runs without filters when a session is shut for a slow consumer or killed by
software, and when its port dies or is disabled and its configuration has
``cancel_on_disconnect`` set. Its cancels carry the reason ``DISCONNECT``
(slow consumer, port death, port disabled) or ``SESSION_KILL``, and the
mass-cancel-done report follows them as for a message. The engine cancels at
most one order every four cycles, so that the egress queues are not flooded.

The engine finds the session's orders in the ownership bitmap of the order
store, 64 handles to a word, and reads the order and its level for every
handle the session owns, because the instrument and side of an order are held
by its level. A filtered mass cancel therefore visits all of the session's
orders, also those it skips. It never walks the instrument's levels instead,
even when they hold far fewer of the session's orders, because the levels give
the orders by price and time and the cancels must come out in handle order,
and because the engine keeps no count of resting orders per instrument that
could choose the cheaper walk. The level id of an iceberg is in its extension,
so its level read waits for the extension read, which costs an iceberg that is
skipped a store request and a few cycles more than a plain order. An
instrument kill follows each level's list from its head instead and reads an
iceberg's extension only for the hidden quantity.

The reads run ahead of the cancels. The engine asks for the next two ownership
words while the handles of the current one are still being read, reads the
owned handles back to back and drops the skipped orders as their levels
return. The orders read wait in eight slots, enough to keep the store busy
while an iceberg's three dependent reads (main record, extension, level) are
in flight, and those to be cancelled leave one every four cycles. The level
write or remove of a cancel can wait behind up to two later cancels, so a
remove that keeps the level index busy does not hold up the outcomes.

Mass cancels, session mass cancels and instrument kills are bulk cancels, and
each takes at most the sum of the costs below, counted from the cycle in
which the book engine takes the item to the cycle in which its last outcome
leaves the engine, while the engine's output is always ready.

.. list-table:: Cycle bound of a bulk cancel
   :header-rows: 1

   * - Part
     - Cycles
   * - start and end, once per item
     - 24
   * - each order a filter skips
     - 2
   * - each iceberg a filter skips, in addition
     - 1
   * - each order cancelled
     - 4
   * - each iceberg cancelled, in addition
     - 2
   * - each level of an instrument kill, in addition
     - 2
   * - each ownership word holding an order of the session, where the order
       store sets the rate (mass cancels, see below)
     - 2

For example, a mass cancel filtered by instrument of a session with 1,170
orders on other instruments and 30 plain orders on the named one, held in 32
ownership words, takes at most 24 + 2 x 1,170 + 4 x 30 = 2,484 cycles.
An iceberg costs a store read of its extension on top of its main record, and
a cancelled one also the free of the extension, which the two iceberg terms
pay for. A session of 400 icebergs that a filter skips whole therefore takes
at most 24 + 3 x 400 = 1,224 cycles, not counting its ownership words.

The word term covers a session spread thinly over the handles, with a few
orders in each of its words, where the order store and not the pace sets the
rate. Such a session needs a find for every few orders, and a find answers
three cycles after it is asked. Otherwise the finds go out in spare store
cycles and the word term is not spent. A cancel in the middle of its level
takes three store requests in its four cycles: the free, which also writes
the prev link of the order behind (see Order store requests), the next-link
write of the order in front, and the read of a later order. The fourth cycle
is left for the find.

Cancel-replace
~~~~~~~~~~~~~~

A cancel-replace names a live order by the session's own ID and the original
client order ID, and gives it a new client order ID, a new price and a new
open quantity (hidden quantity included for an iceberg). The instrument and
side fields must be those of the order. The book engine checks it in this
order:

#. the instrument takes new orders and the global halt is clear
   (``INSTR_STATE``),
#. a live order of the session has the original client order ID
   (``UNKNOWN_ORDER``), so a replace sequenced after the fill or cancel that
   ended the order is rejected,
#. that order has the message's instrument and side (``BAD_FIELD``),
#. the tick, static band, maximum quantity and window checks of a new order
   on the new price and quantity,
#. for an iceberg, the new quantity against the order's own display quantity
   as for a new iceberg (``ICEBERG_PEAK``),
#. when the new client order ID differs from the original, no other live
   order of the session has it (``DUPLICATE_ID``),
#. in a call phase without the auction option, the new price would not cross
   the best opposite level (``CALL_PHASE``).

A rejected replace leaves the order as it was. An accepted one gives a
replaced report (new client order ID, the order's handle, new price, new
quantity, leaves equal to the new quantity). The order keeps its handles, and
its map entry moves to the new client order ID: the old entry is removed at
once, and the new one is placed by the rules of the order-ID map, right away
when the order keeps its place, or when its remainder rests when it loses its
place. When the map has no room for it in the first case, the order is
cancelled whole with ``MAP_FULL`` (its new client order ID, with a level
message) after the replaced report, and the replaced report then has no
level message of its own.

When the price is the same and the new quantity is below the open quantity,
the order keeps its place. Its open quantity and its level total drop by the
difference, and an iceberg displays ``min(displayed, new quantity)`` and hides
the rest of the new quantity. A level message follows when the displayed
quantity changed. For example, an iceberg displaying 5 with 15 hidden that is
replaced to 12 at the same price displays 5 with 7 hidden and gives no level
message, and replaced again to 3 it displays 3 with nothing hidden.

An iceberg that keeps its place has its main record and its extension
written in place.

Otherwise the order loses its place. It is taken out of its level (with a
level message), by its main record alone for an iceberg, and then runs as a
new limit day aggressor of the new
quantity at the new price: in continuous trading it matches, with
self-trade prevention and the dynamic band as for a new order, and its
remainder rests at the tail of its new level with a level message. An iceberg
rests again with displayed quantity ``min(display, open)``. The fills carry
the new client order ID. When resting fails for a full structure the
remainder is cancelled with the reason of the new-order rules, except that
``STORE_FULL`` cannot happen because the order keeps its handles.

For quantity accounting a replace sets the order's open quantity to the new
quantity, so after it the order's new quantity equals its later fills plus
what rests plus what is cancelled.

Icebergs
~~~~~~~~

An iceberg rests with displayed quantity ``min(display, open)`` and keeps the
rest as hidden quantity. It takes two handles: its main record, which sits in
the level FIFO like any order and is the only one in the session's ownership
bitmap, and an extension record, which holds the hidden quantity in 32 bits
of its body and the display quantity in the other 19 bits of its body and 13
bits of its previous link. The extension sits in no list. The main record's
body names it in place of a level id (its two spare bits and its 12-bit level
field hold the extension's handle), and the extension's next link holds the
iceberg's level id instead. The main record's next link names the order
behind the iceberg, and that order's previous link names the main record, so
the main record is the level's tail when the iceberg is the last order there.
The extension is never the head or the tail of a level and never seen by the
ports.

A fill takes at most the displayed quantity. When the displayed quantity is
used up and hidden quantity is left, the order refreshes: it displays
``min(display, hidden)``, its hidden quantity drops by that amount, and its
main record moves to the tail of its level, behind every order at that price.
The extension stays where it is and only its hidden quantity is written. A refresh within a sweep counts as a fill of the sweep, and the
refreshed slice is met again by the same aggressor when it reaches it in
time order. An iceberg with nothing hidden left rests as a plain order until
it is filled.

Level totals count hidden quantity. Market data shows displayed quantity
only. Fill reports of an iceberg give as leaves its whole open quantity,
displayed and hidden, and a cancel of an iceberg cancels both. The two handles
are freed together, main first.

Self-trade prevention
~~~~~~~~~~~~~~~~~~~~~

Each session has an STP group (0 is none) and an action, latched from its
configuration at port-up. When an aggressor's session has a non-zero group
and the head order that it is about to fill belongs to a session with the
same group (its own session included), the aggressor session's action
decides instead of a fill:

.. list-table::
   :header-rows: 1

   * - Action
     - Result
   * - cancel resting (0)
     - the resting order is cancelled whole, hidden quantity included
       (``STP``), and matching goes on
   * - cancel aggressor (1)
     - the aggressor's remainder is cancelled (``STP``) and matching stops
   * - cancel both (2)
     - the resting order is cancelled whole and then the aggressor's
       remainder (``STP``)

Action 3 behaves as cancel aggressor. The resting order's cancel report goes
to its own session with client order ID 0 and is followed by its level
message. A refreshed iceberg slice is checked like any other resting order.
Self-trade prevention does not apply in the uncross. Two sessions with group
0 can trade with each other, and an order of a session with group 0 trades
with its own session's orders as a self-fill.

Volatility interruptions
~~~~~~~~~~~~~~~~~~~~~~~~

When a fill is not done for the dynamic band, the instrument enters the
volatility interruption at once, within the message, and a state message
follows the outcomes of that message. The interruption is a call phase. The
remainder rules are in the table under new orders: a limit remainder rests in
the call, where it may leave the book crossed, and a market or IOC remainder
is cancelled.

The interruption lasts ``vi_ticks`` timer ticks (set limits, ``arg[47:40]``,
0 counts as 1). The count starts at 0 on every entry. Each tick while the
instrument is in the interruption and the global halt is clear counts one,
and the tick that brings the count to ``vi_ticks`` or beyond ends it: the book
is uncrossed and the instrument returns to continuous trading, with a state
message. A set limits command during the interruption takes effect from the
next tick, so a length at or below the count ends the interruption on the
next tick. Instruments whose interruption ends on one tick are handled in
ascending instrument order, within that tick's processing.

A halt or a kill during the interruption remembers it and keeps the count, and
a resume returns to it. Ticks do not count while the instrument is halted. For
example, with ``vi_ticks`` of 3, an instrument that is halted after the first
tick of its interruption and resumed five ticks later ends it on the second
tick after the resume. A close ends the interruption without an uncross.

Without the auction option a breach cancels every remainder
(``BAND_BREACH``), and the volatility interruption takes cancels only: new
orders and cancel-replaces are rejected with ``INSTR_STATE``. It still ends
on a tick, and then nothing rested during it, so the book is not crossed and
no uncross runs.

Auction uncross
~~~~~~~~~~~~~~~

The uncross runs when an instrument moves into continuous trading with a
crossed book, that is when the best bid is at or above the best ask. The
candidate prices are the prices in ``[best ask, best bid]`` at which either
side has a level. For a candidate ``p``, ``B(p)`` is the total quantity of
the bid levels at or above ``p`` and ``A(p)`` that of the ask levels at or
below ``p``, hidden quantity included, in 46-bit sums. The executable volume
is ``V(p) = min(B(p), A(p))`` and the surplus ``S(p) = |B(p) - A(p)|``. The
price is chosen by these rules in turn, each applied to the candidates that
the rule before it left:

#. the largest executable volume,
#. the smallest surplus,
#. market pressure: when every remaining candidate has ``B(p) > A(p)`` the
   highest of them, and when every one has ``B(p) < A(p)`` the lowest,
#. the smallest ``|p - reference price|``,
#. the higher price.

For example, bids of 10 at 102 and 5 at 100 and asks of 8 at 99 and 6 at
101 give the candidates below. Volume leaves 101 and 102, surplus leaves both,
and both have a sell surplus, so the price is 101.

.. list-table::
   :header-rows: 1

   * - Price
     - ``B(p)``
     - ``A(p)``
     - Volume
     - Surplus
   * - 99
     - 15
     - 8
     - 8
     - 7 (buy)
   * - 100
     - 15
     - 8
     - 8
     - 7 (buy)
   * - 101
     - 10
     - 14
     - 10
     - 4 (sell)
   * - 102
     - 10
     - 14
     - 10
     - 4 (sell)

The uncross executes ``V`` at that one price in price-time priority on both
sides: each fill is between the head order of the best bid level and the head
order of the best ask level, for the smallest of their displayed quantities
and the volume still to execute, with iceberg refreshes as in continuous
trading and without self-trade prevention or the dynamic band. The buy order
takes the aggressor's part of every record, with the aggressor bit clear, and
a fill between two orders of one session gives one self-fill report. The
client order ID field of every uncross report and journal trade record
carries the buy order's handle, so that every record names both orders.
The uncross price becomes the last trade price, so it is the dynamic band's
new reference.

Every uncross fill gives its execution reports and one trade record in the
journal, but no trade message on the market data port, because the auction
message gives the price and volume of the whole uncross. The market data of
an uncross is, in this order:

#. a level message after each fill that empties a level, bid side first
   when a fill empties a level on both sides,
#. one level message for each level still holding quantity that the
   uncross filled, bid side first, once the last fill is done,
#. one auction message with the uncross price and the executed volume,
   saturated to 32 bits,
#. the state message of the move to continuous trading.

For example, bids of 5 at 101 and 5 at 100 against one ask of 8 at 100
uncross at 100 in two fills. The first fill empties the bid level at 101 and
gives a level message for it, the second empties the ask level and gives a
level message for the ask at 100, and the bid level at 100, left with 2, gets
its level message at the end. Then come the auction message (price 100,
volume 8) and the state message. A fill therefore gives at most two market
data messages (4 beats), and its journal trade record is also 4 beats.

The search reads the ask levels from the best ask up to the best bid once to
total them, and then reads the levels of both sides in that range once more in
a descending merge. The two walks share one directory lookup and one level
record read, so the merge takes one level a cycle, also at a price where both
sides have a level. The total uses one walk, whose queue of four entries
allows four levels every five cycles. With ``NA`` ask levels and ``NB`` bid
levels between the best ask and the best bid, the search therefore takes at
most ``9 * NA / 4 + NB + 60`` cycles. For example, a book crossed over the
whole window on both sides (512 levels each) takes at most 1,724 cycles, of
which 640 go to the total and 1,024 to the merge. The first fill follows the
price by at most 20 cycles. A book that turns out not to be crossed costs
only the read of the two best levels. The execution takes at most 4 cycles
per fill in the engine, and the journal and market data ports, each taking at
most 4 beats per fill, keep that pace when they are ready.

Instrument kill
~~~~~~~~~~~~~~~

The kill instrument command is taken in every state, also while the global
halt is set. It halts the instrument, remembering the state it was in, and an
instrument that is already halted keeps the state it remembers. A later resume
returns to that state, so a kill of a closed instrument followed by a resume
leaves it closed.

The kill cancels every resting order of the instrument, bids from the best
level down and then asks from the best level up, each level from head to
tail. Each cancel (``INSTR_KILL``) goes to the order's session with client
order ID 0 and is followed by its level message. The state report and state
message follow the last cancel, also when the instrument was halted already.

The engine takes the levels from the level stream and follows each level's
links from its head, reading the next order while the one before it is
cancelled. It cancels at most one order every four cycles, as for a mass
cancel, and the kill is a bulk cancel with the cycle bound given under
Cancels and mass cancels.

Handles
~~~~~~~

Every resting order holds a handle from 0 to 16,383, unique among live
orders. Reports name resting orders by handle. After reset handles are handed
out in ascending order from 0. A handle freed by a fill or a cancel is
appended to a FIFO, and once every handle has been handed out once,
allocation takes from the FIFO's head. For example, after two orders rest
and the first is cancelled, the next order gets handle 2, and handle 0 comes
back only after handle 16,383. The handle order therefore depends only on the
sequenced stream. An iceberg takes the next two handles for its main and
extension records, and frees them main first. An uncross fill that ends an
order on each side frees the bid's handles before the ask's, a sweep frees
the resting orders it ends in fill order, and a mass cancel frees in the
order it cancels. A cancel-replace that runs
again and does not rest frees its own handles after those of the orders it
filled or cancelled for self-trade prevention.

Outcomes
--------

Every sequenced item produces, in order, its journal input record and then
its outcomes. The response rules are:

* every sequenced message gets exactly one response, an accept or a reject
  (for a cancel, the cancel report or a reject, and for a mass cancel, the
  mass-cancel-done report),
* every accepted order ends with exactly one terminal report: a fill with no
  quantity left, or a cancel,
* for every order, quantity equals filled plus resting plus cancelled,
* no book of an instrument in continuous trading is crossed after an item
  completes. Books in a call phase, and books closed or halted from one, may
  be crossed.

Nothing leaves ahead of its journal record. An execution report or a market
data message leaves its port only after the journal port has taken the last
beat of the journal record of the outcome that caused it, and therefore every
record before it. An outcome without a record of its own (a level update, an
auction or snapshot message, a cancel carried in a trade record) goes with the
last record before it, which is at the latest its item's input record. The
number of that record is the outcome's journal position. Replay of the
journal up to any point rebuilds every report and market data message that
has left by then, so a client never holds an order that the journal does not
know, even across a reset.

.. list-table:: Outcomes of one item
   :header-rows: 1

   * - Item
     - Outcomes in order
   * - rejected message
     - reject
   * - new order
     - accept, then in the order matching meets them one fill per fill and
       one cancel with a level update per resting order cancelled by
       self-trade prevention, then a level update if it rests or a cancel of
       its remainder, then a state report if the band started a volatility
       interruption. An FOK that is killed gives accept and cancel only.
   * - cancel-replace
     - replaced report, a level update for the level it leaves or whose
       displayed quantity it changes, then as a new order after its accept
   * - cancel
     - cancel (reason ``USER_CANCEL``) with a level update
   * - mass cancel
     - one cancel per order, then mass-cancel-done
   * - session event
     - mass cancel where it applies, then a session report
   * - instrument command
     - for a move into continuous trading on a crossed book the uncross
       outcomes, for a kill the cancels, then the state report, or a reject
       with ``BAD_COMMAND`` or ``RECENTER_REFUSED``
   * - tick
     - for each instrument whose volatility interruption ends, in ascending
       order, its uncross outcomes and state report, then a depth snapshot
       when snapshots are on
   * - journal stall, resume all
     - nothing but the journal input record

Execution reports
~~~~~~~~~~~~~~~~~

Each execution report is 32 bytes in four beats, ``tlast`` on the fourth.

.. list-table:: Execution report
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 31:0
     - report sequence number of the session
   * - 0
     - 39:32
     - report type
   * - 0
     - 47:40
     - reason
   * - 0
     - 55:48
     - instrument
   * - 0
     - 56
     - side
   * - 0
     - 57
     - aggressor
   * - 0
     - 60:58
     - session
   * - 1
     - 31:0
     - client order ID
   * - 1
     - 47:32
     - handle, ``0xffff`` for none
   * - 1
     - 50:48
     - other session (self-fill)
   * - 2
     - 31:0
     - price
   * - 2
     - 63:32
     - quantity
   * - 3
     - 31:0
     - leaves quantity
   * - 3
     - 63:32
     - match number, or the passive leaves quantity of a self-fill

Unlisted bits are zero. The session field names the session that the report
goes to. A report about one order (accepted, fill, cancelled, replaced)
carries that order's instrument and side, and its handle and leaves are that
order's own. For example, the resting side's fill report has the resting
side, the resting handle and the resting order's leaves.

.. list-table:: Report types
   :header-rows: 1

   * - Code
     - Type
     - Content
   * - 0x01
     - accepted
     - reason 0, client order ID, handle, price, quantity, leaves = quantity
   * - 0x02
     - rejected
     - reason, the message's client order ID, instrument (the whole 8-bit
       field, also above 63), side, price, quantity, no handle
   * - 0x03
     - fill
     - price, fill quantity, leaves, match number, other session 0. The
       aggressor's report has the aggressor bit, its client order ID and its
       handle. The resting side's report has client order ID 0 and the
       resting handle.
   * - 0x04
     - self-fill
     - one report when both sides belong to the session: the aggressor bit
       and the aggressor's side, aggressor client order ID, resting handle,
       the session itself as other session, price, quantity, aggressor
       leaves, resting leaves. The uncross has no aggressor, so there the bit
       is clear and the buy order counts as the aggressor. The report then
       has the buy side, the buy order's handle as client order ID, the sell
       order's handle, and the buy order's leaves as aggressor leaves and the
       sell order's as resting leaves.
   * - 0x05
     - cancelled
     - reason, handle, price, cancelled quantity, leaves 0. The client order ID
       is the original one for a cancel, the order's own for a remainder, and
       0 for a resting order cancelled by a mass cancel, a kill or self-trade
       prevention.
   * - 0x06
     - replaced
     - reason 0, new client order ID, handle, new price, new quantity,
       leaves = new quantity
   * - 0x07
     - mass cancel done
     - the reason of its cancels, quantity = number of orders cancelled, no
       handle, and the mass cancel's client order ID, instrument and side as
       sent, whatever its filter flags. After a session event those three are
       zero.
   * - 0x08
     - session
     - quantity = the event code (port up, down, dead, slow consumer, kill,
       unkill)
   * - 0x09
     - disconnected
     - reason ``DISCONNECT``, no handle, sent in place of the slow-consumer
       session report of a shut session and the last report of its
       connection

Match numbers count fills from 1 after reset and appear on both sides' reports.
A self-fill takes a match number as well, which its report does not show.

.. list-table:: Reason codes
   :header-rows: 1

   * - Codes
     - Reasons
   * - 0
     - none
   * - 1 to 9
     - ``SESSION_DISABLED``, ``SESSION_KILLED``, ``SEQ_DUPLICATE``,
       ``SEQ_GAP``, ``THROTTLED``, ``BAD_FIELD``, ``ZERO_QTY``,
       ``FEATURE_ABSENT``, ``NOT_SUPPORTED``
   * - 16 to 27
     - ``INSTR_STATE``, ``TICK``, ``STATIC_BAND``, ``MAX_QTY``, ``WINDOW``,
       ``DUPLICATE_ID``, ``UNKNOWN_ORDER``, ``POST_ONLY_CROSS``,
       ``ICEBERG_PEAK``, ``CALL_PHASE``, ``RECENTER_REFUSED``,
       ``BAD_COMMAND``
   * - 32 to 45
     - ``USER_CANCEL``, ``IOC_REMAINDER``, ``FOK_KILL``,
       ``MARKET_REMAINDER``, ``MAP_FULL``, ``LEVEL_FULL``, ``LEVEL_TOTAL``,
       ``STORE_FULL``, ``STP``, ``MASS_CANCEL``, ``DISCONNECT``,
       ``SESSION_KILL``, ``INSTR_KILL``, ``BAND_BREACH``

Codes run in the order listed within each group.

An uncross fill takes a match number like any other fill. Its journal trade
record has the aggressor bit clear and the buy order's handle in the client
order ID field, as its reports do.

Reports wait for the journal in the report stage, not in the egress queues.
Each outcome with reports takes one entry of a 32-entry release queue, which
keeps the outcome's journal position, and the report stage stops taking
outcomes while that queue is full. The oldest entry is released, and its
reports enter their egress queues, at most 6 cycles after the journal port
has taken the last beat of the record at its position, and the entries
behind it follow at up to one a cycle. An egress queue therefore only ever
holds reports that the journal has released.

Report sequence numbers start at 1 and are given when a report enters the
session's egress queue. A port-up event empties the session's queue and
restarts its numbering, and the session report for that port-up is number 1.
A report that the port is already presenting (``tvalid`` high) when the
port-up arrives is still sent whole, with its old number. The reports that
the port-up removes are counted in ``EGRESS_DROP[N]``.

Slow consumers
~~~~~~~~~~~~~~

An egress queue holds 256 reports and never holds up the engine. When a report
arrives for a session whose queue already holds ``HIGH_WATER`` reports, the
session is shut at once: the arriving report and every later one for that
session are dropped, counted in ``EGRESS_DROP[N]`` and given no number, and a
slow-consumer request is raised. When the slow-consumer event is sequenced
the session is disabled and all of its orders are cancelled, whatever its
``cancel_on_disconnect`` setting, because nobody is listening for their
fills. Dropped reports still appear in the journal.

A shut queue still takes one report, the session report of the slow-consumer
event. It enters the reserved entry as a disconnected report (type 0x09,
reason ``DISCONNECT``, no handle, other fields zero), takes the next number,
and ends the connection. The session report it replaces is counted in
``EGRESS_DROP[N]`` like the other dropped reports. Because that report waits
for its own journal record like every other, a client never holds a
disconnect that the journal lacks, also across a reset. The cancels of the
session's orders come before the session report in the sequence and are
dropped. The mark is at most 255, so the reserved entry is always free.

For example, with ``HIGH_WATER`` at 16, a client that stops reading after
report 40 leaves reports 41 to 56 in its queue. Report 57 shuts the session
and is dropped, and so is everything after it until the slow-consumer event
has been sequenced and journaled. Its session report then becomes the
disconnected report, number 57, which the client reads after 56.

Reports arrive in an egress queue only once the journal has released them
(see execution reports), so the high-water check counts released reports
only, and a journal stall never disconnects a session. While the journal
port is held, the reports behind it wait in the 32-entry release queue of the
report stage, and once that is full the report stage and the engine behind
it wait too. No egress entry is kept for unreleased reports, so the number of
unreleased reports a queue can hold is zero and all 256 entries are left for
released ones. A port that is slow while the journal flows sees its reports
arrive in the same order as without the release, a few cycles later.

Note that the report at which a session is shut can move with the release
timing, because the queue level at each arrival depends on how far the port
has drained by then. A testbench should therefore take the shut point from
the queue level it sees when each report arrives, not from a fixed report
count. A session report (port up, down, dead, slow consumer, kill, unkill)
waits for its own record like every other report, so the port-up report that
restarts a session's numbering leaves only after the port-up's record.

A slow-consumer request names the connection it belongs to, so that a late
request never shuts a later connection of the same port. Every port-up starts
a connection. The egress queue counts the port-up reports it has received,
the internal event queue counts the port-up events it has taken, both modulo
64 from zero after reset, and the request carries the egress count. The event
queue compares it with its own count, including a port-up taken in the same
cycle. When they differ, a port-up of a later connection is already queued
and would be sequenced ahead of the slow-consumer event, so the request is
dropped. No event is queued, sequenced or journaled for it, and replay sees
nothing. The old connection then ends without a disconnected report, its
orders are left as its port-down or port-dead event decided, and the queue
stays shut until the new port-up report reopens it. A request that
waits for room in the event queue cannot go stale, because no port-up of its
port is taken while it waits.

For example, port 2 is disabled and enabled again while the journal port is
held. The port-down and port-up events enter the event queue at the two
writes and are sequenced, while the reports of the old connection wait in the
release queue. When the journal port resumes, those reports find the egress
queue at the mark and shut it. The request names connection 1 and the event
queue has taken port-up 2, so the request is dropped. The port-up report
reopens the queue and the new connection carries on with its orders.

The count of 64 cannot alias. A port can be enabled again only once its last
port-up has been released from the event queue and the port has gone down or
died, so at most one of its port-ups is in the event queue, and behind it the
port-ups of one port alternate with its port-down or port-dead events. Each
of those takes its own entry of the 32-entry release queue, and the session
stage, book engine and report stage around it hold a few items more, so far
fewer than 64 port-ups of one port can lie between the two counts.

Market data
~~~~~~~~~~~

Each market data message is 16 bytes in two beats, ``tlast`` on the second.

.. list-table:: Market data message
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 31:0
     - market data sequence number
   * - 0
     - 39:32
     - type: 1 level, 2 trade, 3 state, 4 auction, 5 snapshot begin, 6
       snapshot level, 7 snapshot end
   * - 0
     - 47:40
     - instrument
   * - 0
     - 48
     - side
   * - 1
     - 31:0
     - price
   * - 1
     - 63:32
     - quantity

Every message carries its instrument. The other fields depend on the type,
and a field that a type does not use is zero.

.. list-table:: Market data contents
   :header-rows: 1

   * - Type
     - Side
     - Price
     - Quantity
   * - 1 level
     - level side
     - level price
     - displayed quantity after the change, 0 when the level is gone
   * - 2 trade
     - aggressor side
     - fill price
     - fill quantity
   * - 3 state
     - 0
     - reference price
     - new state
   * - 4 auction
     - 0
     - uncross price
     - executed volume, saturated to 32 bits
   * - 5 snapshot begin
     - 0
     - last trade price
     - state
   * - 6 snapshot level
     - level side
     - level price
     - displayed quantity
   * - 7 snapshot end
     - 0
     - 0
     - number of snapshot level messages

A fill in continuous trading gives a trade message and then a level message
with the resting level's new displayed quantity, after any iceberg refresh
that the fill caused. An accept that rests, a
replace, a cancel and every order cancelled by a mass cancel, a kill or
self-trade prevention give a level message. Rebuilding each book from the
level messages gives the displayed book after every message. Every accepted
instrument command gives a state message with its state report, also when the
state does not change (a set tick, for example), and so do the start and end
of a volatility interruption.

An uncross gives no trade message. Its level messages, its auction message
and the state message of the move to continuous trading come in the order
given under the auction uncross.

Depth snapshots
~~~~~~~~~~~~~~~

Every tick carries the value of ``SNAPSHOT_DEPTH`` from the cycle in which it
leaves the timer for release, so the depth is part of the sequenced stream
and a replay of the journal gives the same snapshots. A tick with a non-zero
depth snapshots one instrument, taken in round robin from a counter that is 0
after reset and moves on by one, modulo 64, with every snapshot. The snapshot
is a snapshot begin message (instrument, price = last trade price, quantity =
state), up to depth snapshot level messages for the bid side best first, up to
depth for the ask side best first (side, price, displayed quantity), and a
snapshot end message (instrument, quantity = the number of level messages
sent). Every instrument is taken in turn whatever its state, and an empty book
gives begin and end only.

The snapshot is made during the tick's own processing, after any
interruption that the tick ends, so it shows the book exactly as the
incremental stream has left it at the begin message's sequence number. A
consumer rebuilds the top levels of a book from the snapshot and then
applies the level messages that follow it. Snapshot messages are not
journaled, because replay rebuilds them.

The book engine holds the sequence behind a snapshot. It starts reading both
sides from the level index together and sends the bid levels first, and each
level read takes at most 4 cycles. A side is read for at most ``d``
levels, because a side with fewer levels than the depth ends with one read
past its last level. A snapshot of depth ``d`` therefore takes at most
``8 d + 24`` cycles while the market data port is ready, with the 24 cycles
covering the start of the level reads and the begin and end messages. For
example, a depth of 10 takes at most 104 cycles, and a full depth of 255 at
most 2,064. When the port is not ready the snapshot waits with the rest of
the engine, and a tick that comes in the meantime waits in the internal event
queue. Each snapshot adds its time to the sequence, so software should pick a
depth and a tick interval that keep snapshots a small share of the engine's
time (a depth of 10 every 100 us takes under 0.3 % of it). The cycle figures
of the engine are stated without snapshots.

Journal
~~~~~~~

The journal is the authoritative record. Every sequenced input is journaled
first, as a six-beat record, followed by its outcomes as four-beat records.
Market data is not journaled, because replay rebuilds it.

.. list-table:: Journal records
   :header-rows: 1

   * - Record
     - Beats
     - Layout
   * - input (0x21 message, 0x22 event)
     - 6
     - beat 0 header (sequence number, type, session), beat 1 global
       sequence number, beats 2 to 5 the 32-byte frame as sequenced
   * - trade (0x20)
     - 4
     - execution report layout with the aggressor's session, side, client order
       ID, the instrument, the aggressor bit (set, and clear in the uncross),
       the resting handle and session (bits 50:48 of beat 1), price,
       quantity, aggressor leaves and resting leaves (beat 3 bits 63:32).
       The reason (beat 0 bits 47:40) is zero, or the reason of a cancel
       that the record carries (below).
   * - state (0x23)
     - 4
     - execution report layout, instrument, price = reference price, quantity =
       new state, handle ``0xffff``
   * - any other outcome
     - 4
     - the execution report of that outcome, numbered in the journal

The header is beat 0 of the execution report layout, numbered with the
journal sequence number, which starts at 1 and counts records. The session of
an input record is the source port of a message, and for an event the session
field of its frame: the port of a port or slow-consumer event, the ``CMD``
session of a command, and 0 for a tick or a journal stall. Every stream's
sequence numbers are 32 bits, start at 1, have no gaps and wrap from
``0xffffffff`` to 0. Match numbers wrap the same way.

After a trade outcome, we look at the next outcome of the same item that takes
a record of its own, and outcomes without a record in between are passed over.
When that outcome is the cancel of the trade's aggressor remainder, the cancel
gets no record of its own and the trade record carries it. The trade
record's reason field then holds the cancel's reason, and the cancelled
quantity is the trade record's aggressor leaves. This holds for every reason
decided when matching stops (``IOC_REMAINDER``, ``MARKET_REMAINDER``,
``STORE_FULL``, ``STP``, ``BAND_BREACH`` and so on). A remainder that the
book refuses to rest (``MAP_FULL``, ``LEVEL_FULL``, ``LEVEL_TOTAL``) is
decided by the rest after matching has stopped, so its cancel always keeps a
record of its own, also when the trade record before it is still held in the
report stage. Because the
journal sequence number counts records, the cancel takes no number. Its
execution report is still sent to the session's egress queue and numbered
there as before, and its journal position is that of the trade record. A
cancel that follows anything else, such as a resting order's self-trade
prevention cancel between the last fill and the remainder, keeps its own
record. Uncross fills have no aggressor and carry no cancel. For example, an
IOC that buys 2 at 100 against a single ask of 1 gives an accept, a fill, the
level update for the emptied ask level and the cancel of its remainder, and
the cancel is folded into the trade record.

For example, a limit IOC that fills once and cancels its remainder journals
14 beats: the input record (6), the accept (4) and the trade carrying the
cancel (4). A limit order with one fill journals 14 beats whether it rests
or is cancelled, except when the book refuses its remainder, which adds the
cancel's own record (4) and makes 18.

Records leave the journal port in order, one beat a cycle while the port is
ready. The journal port counts the records it has taken (the last beat of
each), and the reports and market data messages of an outcome wait until
that count has reached the outcome's journal position (see outcomes). The
count and the positions are compared modulo 256 as a signed difference, which
is exact because no more than 64 records are between the journal port and
the report stage, and every waiting message is compared every cycle.

Each entry of the release queue and of the market data queue has a done flag,
which is latched the first time the signed difference reaches zero and then
stays set until the entry is reused. A message that is held by its own port
for a long time after its record was taken can never fall out of the compare
window, because its flag no longer depends on the count. The market data
queue of the report stage holds 16 messages, and the report stage stops
taking outcomes while it has no room for an outcome's messages.

Journal stall
~~~~~~~~~~~~~

The journal and market data outputs hold the engine back when they are not
ready, because their records must not be lost. When either has held
``tvalid`` without ``tready`` for more than ``STALL_BOUND`` consecutive cycles
(zero disables this), a journal-stall event is raised, ``STATUS.journal_stall``
is set, and the sequencer stops releasing port messages until both outputs have
drained. The event halts all trading when it is sequenced. Trading stays
halted, and no second stall event is raised, until a resume-all command
enters the internal event queue, which clears ``STATUS.journal_stall``. A
stall that is still on then raises its next event in the following cycle, so
that event is sequenced after the resume-all. A stall detected in the cycle
in which a resume-all enters the queue is sequenced after it and keeps the
status set. Stall events and resume-all commands therefore take effect in
sequence order, and the last of them decides whether trading is halted.

A journal port held not ready holds every report and market data message
behind it, since they wait for their journal records. Market data messages
that wait for the journal are not presented, so the market data port's count
does not run for them, but the journal port's count runs on and reaches the
bound, and trading is halted as above. Reports meanwhile wait in the report
stage and never count towards a session's high-water mark (see slow
consumers).

For example, a resume-all written in the cycle in which a new stall is
detected enters the queue after that stall event. When the outputs are still
held, a second stall event follows the resume-all and trading stays halted.
A resume-all normally enters the queue in the cycle after its ``CMD`` write,
and later when other requests wait ahead of it or the queue is full.

Registers
---------

The APB port has 32-bit registers at word addresses. An access completes in
its first access cycle, with ``pready`` high, except that a transfer whose
setup phase fell while the logic behind the port was in reset is decoded again
in its first access cycle out of reset and completes one cycle later.
``pready`` is low in reset. ``pslverr`` is raised for an undefined address, a write to a read-only
register, and a ``CMD`` write when the command queue is full or the code is
not a software command. ``pstrb`` is ignored and writes are whole words.
Writes marked immediate take effect at once. A ``CMD`` write queues a
sequenced command, which takes effect at its place in the sequence.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x414d4531
     -
   * - 0x004
     - FEATURES
     - RO
     - build
     - [0] auction, [1] iceberg, [2] STP, [3] snapshot
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] init_done, [1] journal_stall, [15:8] port live, [23:16] port dead
   * - 0x010
     - PORT_ENABLE
     - RW, sequenced
     - 0
     - [7:0] one bit a port. Reads 1 for a joining or live port, counting a
       port-up or port-down that waits for room in the event queue as taken.
   * - 0x014, 0x018
     - SILENCE_BOUND
     - RW, immediate
     - 0
     - low and high words, ns, 0 disables
   * - 0x01c, 0x020
     - FUTURE_BOUND
     - RW, immediate
     - 0
     - low and high words, ns, 0 disables
   * - 0x024, 0x028
     - TICK_INTERVAL
     - RW, immediate
     - 0
     - low and high words, ns, 0 disables
   * - 0x02c
     - HIGH_WATER
     - RW, immediate
     - 224
     - [7:0] egress queue high-water mark
   * - 0x030
     - STALL_BOUND
     - RW, immediate
     - 0
     - cycles, 0 disables
   * - 0x034
     - SNAPSHOT_DEPTH
     - RW, immediate
     - 0
     - [7:0] levels per side, 0 disables. Reads 0 without the snapshot
       option.
   * - 0x040 + 4N
     - SESSION_CFG[N]
     - RW, latched at port-up
     - 0
     - [7:0] STP group, [9:8] STP action, [10] cancel on disconnect, [15:11]
       throttle window shift, [31:16] throttle limit
   * - 0x060, 0x064
     - CMD_ARG_LO, CMD_ARG_HI
     - RW
     - 0
     - command argument
   * - 0x068
     - CMD
     - WO, sequenced
     -
     - [7:0] code, [15:8] instrument, [23:16] session. Queues a command. Reads 0.
   * - 0x06c
     - CMD_LEVEL
     - RO
     - 0
     - commands in the command queue
   * - 0x080, 0x084
     - RELEASED
     - RO
     - 0
     - sequencer releases, low and high words
   * - 0x088
     - SESSION_REJECTS
     - RO
     - 0
     - messages rejected by the session checks
   * - 0x100 + 4N
     - DROP_COUNT[N]
     - RO
     - 0
     - messages dropped at ingress
   * - 0x120 + 4N
     - EGRESS_DROP[N]
     - RO
     - 0
     - reports dropped for a shut session

A ``CMD`` write goes into an 8-entry command queue. The sequencer takes
commands from it into its 16-entry internal event queue as soon as there is
room, and a command is stamped with ``time_i`` when it is taken. The event
next in line waits in a one-entry release slot behind the queue, so up to 25
commands can wait while the sequence is held up and ``CMD_LEVEL`` counts only
those not yet taken. Register bits outside the listed fields read 0 and
writes to them are ignored.

Counters are 32 bits and wrap. Reading ``RELEASED`` low takes a copy of the
high word, and reading ``RELEASED`` high returns that copy, so software reads
the low word first. The two halves of a 64-bit immediate register are
written one at a time, and the value in force between the two writes mixes
them. A ``CMD`` write with a session field above 7 is refused with
``pslverr``. A session's configuration is read when its
port-up event is raised and travels in that event, so the journal holds it
and replay uses it.

Where requests meet
-------------------

The engine has one order of events, the sequence, and every resource that two
requests can reach is decided by it.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two ports with equal timestamps
     - the smaller rank first, then ranks rotate
   * - a port message and an internal event with equal timestamps
     - the event first
   * - a cancel and a fill of the same order
     - sequence order. A cancel sequenced after the fill that ended the order
       is rejected with ``UNKNOWN_ORDER``.
   * - two messages of one session with the same client order ID
     - the second is rejected with ``DUPLICATE_ID`` while the first is live
   * - an APB command and a port message in the same nanosecond
     - the command first, if it was stamped at or below the message
   * - two APB commands
     - queue order
   * - a ``PORT_ENABLE`` write and a port death in the same cycle
     - the death is queued first, then the port-up
   * - an immediate register write and traffic
     - takes effect in the cycle after the write; not sequenced
   * - a report for a shut session
     - dropped, counted and unnumbered, still journaled

Build options
-------------

The auction, iceberg, self-trade prevention and snapshot options are
top-level parameters. The reduced build leaves all four out, and the default
build has all four, so its ``FEATURES`` reads ``0xf``. Without an option the block behaves as follows:

.. list-table::
   :header-rows: 1

   * - Option left out
     - Behaviour
   * - auction
     - No uncross. In a call phase a limit order that would cross the best
       opposite level is rejected with ``CALL_PHASE``, so a book never
       crosses. A band breach cancels the remainder (``BAND_BREACH``) and the
       volatility interruption takes cancels only.
   * - iceberg
     - A new order with a display quantity is rejected with
       ``FEATURE_ABSENT``.
   * - self-trade prevention
     - The STP group and action of every session are ignored, so orders of
       one session trade as self-fills.
   * - snapshot
     - ``SNAPSHOT_DEPTH`` reads 0 and writes to it are ignored.

``FEATURES`` shows which options are built.

A left-out option also removes its hardware. Registers, table fields and
engines that only an option needs sit in generate blocks and are not built
without it. Where an option only changes one arm of a state machine that both
builds share, the arm tests the parameter as a constant and synthesis removes
the logic it drives. The volatility interruption and its tick counts exist in
both builds, because the interruption is entered and left without the auction
too.

.. list-table::
   :header-rows: 1

   * - Option left out
     - Hardware removed
   * - auction
     - The price search of the uncross and its walks, the uncross execution
       and the uncross price and volume that the book engine holds between
       them, the uncross request of the trading controller, the auction
       message and uncross fill formats of the report generator, and the
       worst-first walk order of the level stream.
   * - iceberg
     - The iceberg ratio shift of every instrument record, the peak checks of
       new orders and cancel-replaces, the extension registers of the
       engines that rest, cancel, replace and sweep orders, and the sweep's
       slice sizing. The extension requests of the order store test the
       parameter as a constant.
   * - self-trade prevention
     - The per-session STP table of the book engine, the FOK pass that follows
       a level's orders to pass over the aggressor's group, and the STP group
       and action in the configuration that the session stage keeps for each
       port. ``SESSION_CFG`` still stores and reads back both fields.
   * - snapshot
     - The ``SNAPSHOT_DEPTH`` register, the snapshot engine and the book
       engine's turn counter, and the snapshot message formats of the report
       generator.

Book structures
---------------

The rules in this section decide exactly when a structure is full, so that a
model can predict the full paths. They do not change what a port shows
otherwise.

Order-ID map
~~~~~~~~~~~~

The map key is the 35-bit value ``K = session * 2**32 + clordid``. The map
has three tables of 2,048 buckets with 3 ways each, and an 8-entry stash.
Table ``t`` hashes the key with a bijection ``H_t``, a keyed Feistel network
of six half-rounds. The key is split into ``L = K[34:17]`` (18 bits) and
``R = K[16:0]`` (17 bits). The mix ``M(v, n, m, a, b, c, d, C)`` is the
``m``-bit value whose bit ``i`` is
``(v[(i+a) mod n] & v[(i+b) mod n]) ^ v[(i+c) mod n] ^ v[(i+d) mod n] ^ C[i]``.
For ``r`` from 0 to 5, with the taps and key of the table below, an even
round sets ``L ^= M(R, 17, 18, a, b, c, d, C)`` and an odd round sets
``R ^= M(L, 18, 17, a, b, c, d, C)``. Then ``H_t = L * 2**17 + R``, the
bucket is ``H_t[34:24]`` and the stored tag is ``H_t[23:0]``.

.. list-table::
   :header-rows: 1

   * - Table
     - Taps (a, b, c, d) and key for rounds 0 to 5
   * - 0
     - (9, 13, 8, 1) 0x1c500, (16, 8, 11, 3) 0x1fc70, (3, 15, 11, 0) 0x27167,
       (10, 15, 1, 0) 0x111b4, (7, 10, 2, 5) 0x3791d, (10, 5, 2, 15) 0x06b29
   * - 1
     - (11, 2, 9, 5) 0x25c6e, (2, 4, 14, 15) 0x165b8, (8, 14, 16, 1) 0x00171,
       (14, 12, 0, 8) 0x1e8bf, (14, 16, 5, 9) 0x260ff, (14, 3, 7, 11) 0x1c5a5
   * - 2
     - (5, 14, 3, 7) 0x16edb, (9, 3, 7, 13) 0x178fb, (1, 13, 11, 14) 0x1ade3,
       (0, 5, 3, 15) 0x1af6c, (7, 16, 12, 14) 0x2495d, (6, 4, 14, 3) 0x0876e

For example, session 3 with client order ID 0x1234 lands in bucket 1467 with
tag 0x6e7e09 in table 0, bucket 1867 with tag 0xdb8e1e in table 1, and
bucket 1278 with tag 0xc318ea in table 2.

A new entry goes into the first empty way of its three buckets, table 0 first
and way 0 first. When all nine are full it goes into the lowest free stash
entry, and when the stash is full as well the order cannot rest
(``MAP_FULL``). Every book request (every sequenced item except a message
rejected by the session checks) ends with up to two relocation steps,
made only while the stash holds an entry, on the oldest stash entry. A step
moves it into its first empty way if it has one. Otherwise a kick counter
(0 to 8, 0 after reset, moved only by evictions) picks table ``v / 3`` and
way ``v mod 3`` of its bucket there, the entry found there takes its place
in the stash as the newest entry, and the counter moves on by one.

Level directory
~~~~~~~~~~~~~~~

A level key is the 16-bit value ``instrument * 1024 + side * 512 + slot``,
where the slot is the price modulo 512. The directory has two tables of 1,024
buckets with 4 ways each, and an 8-entry stash. Table ``t`` hashes the key
with a bijection ``H_t`` made of four xor-shift steps on 16 bits, applied in
order. ``L a`` means ``x = (x ^ (x << a)) mod 2**16`` and ``R a`` means
``x = x ^ (x >> a)``.

.. list-table::
   :header-rows: 1

   * - Table
     - Steps
   * - 0
     - L 8, R 13, L 8, R 8
   * - 1
     - L 11, R 7, L 13, R 4

The bucket is ``H_t(key)[9:0]`` and the stored tag is ``H_t(key)[15:10]``.
Because every step can be undone, bucket and tag give back the key.

A new level goes into the less loaded of its two buckets (table 0 on a tie),
in the lowest empty way. When both are full and the stash has room, the
engine kicks. A global 2-bit kick counter, 0 after reset, picks the victim way
in the key's table-0 bucket, the new entry takes that way and the counter
moves on by one. The victim then tries its bucket in the other table, taking
the lowest empty way if there is one. Otherwise it evicts the way the counter
points at there (the second kick step, after which the counter moves on
again), and the second victim tries its bucket in table 0 in the same way.
There are never more than two kick steps, so an entry that is still homeless
then goes into the lowest empty stash entry. When both buckets are
full and the stash is full too, the level cannot be created
(``LEVEL_FULL``). Removing a level refills its way from the lowest stash entry
that maps to the same bucket of the same table, if any.

Level pool
~~~~~~~~~~

There are 4,096 level ids. They are handed out from 0 upwards after reset,
and once all have been used, from a FIFO of freed ids in the order they were
freed. A level that cannot get an id is not created (``LEVEL_FULL``), and the
directory is not touched.

Leaf bitmaps and recenter
~~~~~~~~~~~~~~~~~~~~~~~~~

Each instrument's window ``[base, base + 511]`` covers eight 64-tick blocks,
and block ``m`` (the price divided by 64, rounded down) is held in leaf word
``m mod 8``. A recenter is refused (``RECENTER_REFUSED``) when a block that
leaves the window holds a level on either side. The best bid is the set slot
with the highest price in the window and the best ask the one with the lowest.

Storage
-------

The storage figure is the total of every memory bit of the block at full
size, in logical bits with 1 Mbit being 2^20 bits. ``make synth`` reports it
in three groups. The state that sizes a partition holds the order links,
bodies and map positions, the ownership bitmaps, the order-ID map, the level
directory, the leaf bitmaps, the level pool and the instrument and session
tables. The message buffers are the ingress buffers, the egress queues and
the output FIFOs. The other memories are the small register arrays inside the
engines.

The instrument and session tables are counted with every register of
``ame_trading_ctrl`` and ``ame_session``, as the netlist holds them. The
instrument settings are one 64 x 173 array, which synthesis places on one
``fakeram7_64x256`` macro. The state, last trade price, interruption length
and interruption mark of each instrument stay in registers (64 x 52 bits),
because they are written by several engines outside commands and every
counted tick compares all marks.

Book engine internals
---------------------

This section describes interfaces inside the book engine. They are not seen
at the ports, but the engines on either side of them are built and tested
against these rules.

Level stream
~~~~~~~~~~~~

The level index gives the levels of one instrument side in price order
through two independent walks. Each walk holds the leaf word it is scanning
and takes one occupied slot from it per cycle, moving to the next word that
the side's summary marks when the word runs out. Every slot is looked up in
the directory and its level record read from the pool, and the result joins a
queue of four entries per walk that runs ahead of the consumer. The stream
uses the leaf RAM, the directory and the pool only in cycles where the
request channel does not need them for the request it is offering and no RAM
buffer must be written back, and it asks only while a queue has room.

The sweep, the auction price search, the uncross execution, the depth
snapshot and the instrument kill share the two walks in time. The match engine routes the walk ports to
the one engine that is running, and the engines use the same names with the
directions turned round (``walk_start_o`` and so on).

.. list-table:: Walk ports of the level index, per walk ``w``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``walk_start_i[w]``
     - in
     - (re)start walk ``w`` with ``walk_req_i[w]``, dropping anything
       queued for it
   * - ``walk_req_i[w]``
     - in
     - ``walk_req_t``: instrument, side, reverse, ``from_valid``,
       ``from_slot`` and the window base, which orders the slots by price
   * - ``walk_valid_o[w]``
     - out
     - an entry is offered
   * - ``walk_ready_i[w]``
     - in
     - the entry is popped when valid and ready are both high
   * - ``walk_o[w]``
     - out
     - ``walk_level_t``: ``last``, slot, price, level id and level record
   * - ``walk_stop_i[w]``
     - in
     - abandon walk ``w``

Levels come best first (bids by falling price, asks by rising price), or
worst first when ``reverse`` is set. A walk starts at ``from_slot`` inclusive
when ``from_valid`` is set and otherwise at the end of the window. After the
last level of the window one entry with ``last`` set is given, and the walk
then offers nothing until it is started again. For example, asks at 100, 103
and 170 with base 64 come out as 100, 103, 170 and then ``last``, and a
reversed walk from slot 103 gives 103, 100 and ``last``.

Every entry is exact when popped with respect to every request taken on the
level-index request channel before the pop. A ``LX_WRITE`` is forwarded into
every queued copy of its level in the cycle it is taken. A ``LX_CREATE`` or
``LX_REMOVE`` on the walk's side at a slot that the consumer has not yet
popped restarts the walk just behind the last entry popped, and the walk
offers nothing while such a request is between acceptance and its write. A
level removed behind the consumer changes nothing. A walk must be started
again after a recenter of its instrument, because it orders slots by the base
that it was given.

The first entry is offered 7 cycles after the start when the RAMs are free.
Entries from one leaf word follow one per cycle, and a move to another word
costs 2 more cycles. A restart costs the same as a start.

The level index takes a ``LX_REMOVE`` in every cycle while its remove queue of
sixteen entries has room, also right behind another remove on either side.
Removes leave the queue for the request pipeline in the order they were taken,
one every 2 cycles, and a remove that finds the queue empty and the pipeline
free enters the pipeline at once. A remove enters while the remove ahead of it
decides, because the leaf RAM and each directory table keep the write of the
decide in a one-word buffer while the next request reads, and every read takes
the buffered word in place of the RAM's. The leaf RAM has one buffer for each
side, so removes that alternate between the best bid and the best ask each
find their own leaf word still buffered. A buffer is written to its RAM in a
cycle without a read, and the cycle before a write that would meet a dirty
buffer of another word is kept free of reads for it. A remove that may start
the search for the new best level (below) keeps the next create or remove from
entering while it decides. Every other request waits until the queue has
drained, so requests still take effect and are answered in the order they were
taken. Behind a remove in the pipeline, requests other than removes wait until
its writes have issued, with one exception. A ``LX_READ`` or ``LX_WRITE`` may
enter in the cycle after a remove, because it uses only the level pool, and its
answer still comes after the remove's. A cancel that removes its level and the
level read of the next order therefore take 3 cycles together in the level
index, also when the level is the best of its side. A queued remove counts as
taken for the walks. It holds a walk whose consumer has not yet popped its
level, and a remove of a level behind the consumer changes nothing.

Each directory table keeps every way of its buckets in a RAM of its own, and
the walks note the table and way of every level they look up. In the cycle
after a remove is taken into the queue, it is matched against the levels that
the walks have popped, and when the removed level is one of them the queued
remove carries that table and way. It then reads no bucket and writes only its
own way, so two removes and two walk lookups fit in the 4 cycles of an uncross
fill that empties a level on each side. A queued remove and the walks take
turns at the directory and the leaf RAM. Once a walk has been given a RAM
while a remove waited, the next remove that can enter goes ahead of the walks,
and the walks keep every cycle in which no remove can enter, such as the cycle
after a remove has entered. A remove that skips the queue, or whose
level no walk has popped, reads both buckets as before. A kick moves directory
entries, so it drops every table and way noted before it. For example, an
uncross that has popped bids down to 120 and asks up to 100 removes the bid at
121 with the place that the bid walk found for it, while the ask walk looks up
the ask at 101 in the next cycle.

The level index also uses the walks to find the new best level when the
best level is removed. When a best-first walk on that side has popped the
removed level within its last twenty entries, the new best is the next entry
it popped that is still in the book, or its queue head, and the removal is
answered 3 cycles after it enters the pipeline, without a search. The walk
is asked in the cycle after the removal enters the pipeline, so the answer
stands when the consumer starts the walk again or stops it in that cycle.
The sweep leaves its walk running when it ends for the same reason. The
removal of the last level it filled enters the pipeline in the cycle in
which the order is done, and the next new order starts the walk again in
the cycle after. Twenty entries cover a full remove queue and four levels more, so a consumer that
removes the levels it pops in order (the uncross does) keeps this quick
answer while its removes are queued. For example, a walk that has popped
bids at 120 down to 101 while the removes of 120 to 105 wait in the queue
still answers each of them, the removal of 120 giving 119 as the new best.

When no walk has the answer and levels are left on the side, the removal of
the best level starts a search in its decide stage. The new best is the best
slot worse than the removed one in the rest of its leaf word, or, when no such
slot is left there, in the best worse word that the side's summary marks,
which the search reads from the leaf RAM in the next cycle. In that cycle no
create or remove enters and the walks do not read the leaf RAM. The search
writes the top of book 4 cycles after the decide, so searches started by
removes 2 or more cycles apart overlap and write in the order they started. A
removal that leaves its side without a level marks the side empty in its
decide stage, as a walk's answer does. A removal of the best level while a
search of the same side is in flight searches too, even when a walk has the
answer or the side is left empty, so that the top of book is written in
order. While a search is in flight, creates, finds and recenters wait,
because a create compares its level with the top of book, and removes, reads
and writes go on.

The remove that starts a search is answered 7 cycles after it enters the
pipeline, one cycle after the search has written the top of book. The answers
of the requests behind it wait for it and then leave one a cycle, so the
answers stay in the order the requests were taken, and a side is shown in the
top-of-book cache by the cycle of the answer to its last create or remove
(Order pipeline). For example, removes of the bids at 120, 119 and 118, alone
on their levels in one leaf word and each sent with a level read behind it as
a mass cancel sends them, enter 3 cycles apart. Each search takes its new best
from the rest of the word, and the three removes and the three reads are
answered 7 cycles after each entered.

Sweep lookahead
~~~~~~~~~~~~~~~

The sweep fills from orders that were read before it needs them. Two chase
units read the order store, each on its own capture slot. One follows the
level being filled and holds up to two orders behind the order being filled,
each complete with its extension when it is an iceberg. The other starts at
the head of the next level as soon as the level stream gives that level and
it passes the limit and band tests, and reads the first two orders of that
level in the same way.

Once the current level's unit has nothing left to read, we pop the level
after the next from the level stream, test it in the same way and start
that unit on its head. This is the case when the sweep has taken the last
order of the level (a plain order whose handle is the working tail), and
also as soon as the unit has drained its level. A level is drained once the
read of its working tail has gone out and no order ahead of the tail, neither
the order being filled nor one held, is an iceberg that can still refresh (an
iceberg whose extension is not yet in counts as one that can). Such a level
cannot grow, because its tail refreshes in place once it is alone, so the
unit follows on to the later level while it still holds the level's orders.
This covers a level of one order once its head read is out, a level of two
or more orders whose tail has been read but not yet taken, and a level that
ends with an iceberg's last slice. The orders of the later level sit behind
the held ones in the same unit and are shown to the sweep only from the move
on, and a unit that holds two orders of its own reads the later level's head
once the first is taken. The next level's unit does the same for the level
after that once it has drained its own level, so up to four levels are read
at once. Before the first move there is no current level, and the idle unit
takes the level after the first right away.

The pop is decided from the lookahead's registers alone, so the walk's ready
never waits on the level move, which waits on the store's ready. A pop in the
cycle of a move goes one level further than it would without the move.

A level move swaps the two roles, so the reads in flight carry on. When the
old level's unit already holds the level after the next it keeps it, and
otherwise it is cleared and starts on the level after the next at the move.
When the old level was neither drained nor done at the move, the level is
popped in the cycle after it.
For example, asks of one order each at 200, 201 and 202 have their three
head reads out in the first three cycles after the first level is popped,
so an iceberg at 202 is complete before the fill at 201. Asks of 1 and 1 at
200, 2 at 201 and an iceberg showing 3 of 6 at 202, swept by a market buy of
10, drain the level at 200 as soon as the read of its second ask is out, so
the iceberg is read while the asks at 200 are filled and its first fill
comes 4 cycles after the fill at 201.

A store read takes 3 cycles from its push to the cycle in which its record
can be used, and a chase unit pushes the read that a record names in the
cycle the record arrives. Following the links therefore costs 3 cycles per
order. An iceberg's main record names both the order behind it and its
extension, so when it arrives the unit reads the extension first and the
next order in the cycle after. A level of icebergs therefore costs at most 4
cycles per iceberg to follow, as much as its fill. Each unit has up to two
reads out,
so the store channel lets a capture slot have two reads out and shows each
answer in the cycle it arrives. A unit that was cleared with reads out drops
their answers, and a unit with no read out waits for another engine's read
on its slot to land before it reads.

The store has one request port, which is given in this order of priority:

#. a read of the current level's unit while it holds no complete order,
   because the fill engine is about to wait for it,
#. the fill engine's writes, frees and fill records,
#. any other read of the current level's unit,
#. the reads of the next level's unit,
#. the reads of the current level's unit for a later level.

A further fill that is ready less than 4 cycles after the fill before it can
wait a cycle and still keep the pace, so every read of the lookahead goes
ahead of it. This takes the head of the level after the next and the order
behind the next head off the cycles of short fills, where they were a cycle
late for the fill that needs them. Every read also goes ahead of the first
fill of a message, which is well inside its own budget. For example, a sell
that takes a bid of 1 at 210 and then an iceberg at 209 with a refreshed
iceberg behind it reads the order behind the iceberg head before the fill at
210, so that order is complete in time for the third fill.

A further fill record that is ready 4 cycles or more after the fill before
it goes ahead of the first kind of read when that read is for an order
further back than the next one. This is the case once the next order's
main record is landing or has landed, the read is not an extension and the
next order is not an iceberg still waiting for its extension. The read then
takes its turn with the third kind. It only paces the fills further on,
while waiting for it would make this fill late. A short level shows the
difference. Two one-lot bids at 200 are filled 2 cycles apart from orders
read before the sweep, and the move to 199 finds only that level's head
read. Without the rule, the read of the third order at 199 would put the
first fill at 199 5 cycles after the fill before it (``SweepLevelMoveTest``,
``make test``). The first fill of a message still waits for the read,
because it has its own budget and an iceberg behind a plain head would
otherwise be late for the second fill.

A chase unit stops after the record whose handle equals the level's working
tail, and goes on when a refresh moves the tail. The sweep ends a level only
when the handle it has just consumed (a plain order or an iceberg's main
record) equals the working tail, never on a link that was read earlier.

A level move is made in the cycle in which the main record of the next
level's head arrives, or later. Before the first fill of a message, when the
head's display quantity is less than the order's quantity, the move also
waits for the second order of the level or for the news that the level ends
before it. The time to the first fill has its own budget, and an iceberg
behind a plain head would otherwise be late for the second fill. A plain
head whose handle is the level's tail is itself that news, so the move can
then be made in the cycle in which its record arrives.

Each fill uses the port in the cycles below. A cycle without a request is
free for the chase units.

.. list-table:: Store requests of the fill engine per fill
   :header-rows: 1

   * - Passive order
     - Cycle 1
     - Cycle 2
     - Cycle 3
     - Cycle 4
   * - plain order
     - sizing, no request
     - fill record with the free of the order, or the write of its new
       display quantity when it stays
     -
     -
   * - iceberg refreshing to the tail
     - sizing, no request
     - no request
     - pair write of the extension's hidden quantity and the old tail's next
       link
     - fill record with the main record write (display quantity and
       previous link)
   * - iceberg refreshing in place (alone in its level)
     - sizing from the sweep's registers, no request
     - no request
     - extension write
     - fill record with the main record write
   * - iceberg filled whole
     - sizing, no request
     - no request
     - free of the main record
     - fill record with the free of the extension

The pair write (``STORE_WRITE_PAIR``) writes the extension's body and the
old tail's next link, two handles in two RAMs, in one request. An STP cancel
of a resting order takes 3 cycles, as below. The first takes the order and
the second settles the level record and frees the main record. The cancel
record then goes out in the third, with the free of an iceberg's extension.
When the store or the map is busy in the second cycle, the main record is
freed with the cancel record in the cycle after, as a plain fill's is, and
an iceberg's extension is then freed in a cycle of its own before the next
order is taken. A cancel that ends the sweep (cancel both, or the last level
emptied) frees both records before its record instead, because the order
engine takes the store once the sweep is done. For example, a bid of 2 at
210 followed by two bids of the aggressor's group at 209 gives the first
cancel 4 cycles after the fill at 210 and the second 3 cycles after the
first. An iceberg kept from its
refresh needs no read when the chase meets it again.

The table counts the requests of each sweep shape on the port and on each
RAM, with the reads of the chase units, which read all three RAMs. A free
writes the next link of the free list's last handle unless the list is
empty, which the table counts as one next-link write. The port bounds every
shape, and the reads of each order depend only on its main record, so every
shape holds 4 cycles between fills.

.. list-table:: Store requests per fill of each sweep shape
   :header-rows: 1

   * - Shape
     - Reads
     - Fill engine
     - Port
     - Next RAM
     - Prev RAM
     - Body RAM
   * - plain orders, each filled whole
     - 1
     - 1 (free with the record)
     - 2
     - 2
     - 1
     - 1
   * - icebergs, each filled once and refreshed to the tail
     - 2 (main record, extension)
     - 2 (pair write, main record write)
     - 4
     - 3
     - 3
     - 4
   * - plain orders and refreshing icebergs in turn, per pair of fills
     - 3
     - 3 (free, pair write, main record write)
     - 6
     - 5
     - 4
     - 5
   * - refreshed icebergs filled whole, read from the store
     - 2
     - 2 (free of the main record and of the extension)
     - 4
     - 4
     - 2
     - 2
   * - STP cancel of a refreshed slice, kept or read
     - 0 or 2
     - 2 (frees)
     - 2 or 4 in 3 cycles
     - 2 or 4
     - 0 or 2
     - 0 or 2

In the alternating shape the chase follows a plain order, a main record and
the next plain order in 6 cycles, and the extension read goes in the cycle
after the main record's answer, so the two orders held ahead stay complete.
A plain fill whose next order is still being read, or is an iceberg with
nothing read behind it, waits until 4 cycles after the fill or STP cancel
before it. A plain fill that empties its level waits in the same way while
the next level's head is not complete, because an iceberg head is filled 3
cycles after it is complete and a quick fill ahead of it would only widen
the gap after. An STP cancel's frees take the port from the reads behind it, and
this spreads the time those reads need over the fills instead of leaving one
long gap.

A refreshed iceberg goes to the tail and is met again when the chase reaches
the old tail's new link. Its own records are written by the same refresh, so
the chase must not read them then. The sweep keeps up to four refreshed
icebergs of the current level in refresh order, and a chase unit takes the
oldest kept copy when the link it follows names that iceberg's main record.
Refreshed icebergs reach the tail in the order they refresh and the chase
follows the level in order, so the oldest kept copy is always the next one
met. An iceberg that refreshes while four are kept is read from the store
when the chase reaches it, by which time its writes have gone out.

Every write of the fill engine either touches only the order being filled,
which no chase unit holds, or is resolved as below.

.. list-table:: Fill engine writes and the copies read ahead
   :header-rows: 1

   * - Write
     - Copy read ahead
     - Action
   * - refresh to the tail, the old tail's next link in the pair write
     - the old tail's record in the current unit (an order held, the last
       record of the chain, a read that lands later) and in the kept
       icebergs
     - the new link (the refreshed iceberg's main handle) is forwarded into
       every copy, from the cycle after the pair write until the next
       refresh or level move
   * - refresh to the tail, the extension's body and the main record write
     - the refreshed iceberg, met again behind the old tail
     - not read while kept, the chase unit takes the kept copy, which is
       shown in the same cycle as the forwarded link and the new working
       tail
   * - fill, free or display write of the order being filled, STP cancel
     - none
     - none needed, and the sweep goes on with the next order held
   * - level record write or removal
     - the next level's record, from the level stream
     - none needed, the level stream keeps it exact
   * - FOK pass reads on capture slot 0, then the restart
     - both units, cleared at the start of the message
     - a unit whose slot still has another engine's read out waits for it
       to land before it reads
   * - level move, end of the sweep
     - the old level's unit, or both
     - cleared unless it holds the level after the next, reads in flight
       land and are dropped, and the forwarded link and the kept icebergs
       are cleared
   * - the last order of the level taken, or the level drained
     - the current level's unit
     - started on the level after the next, and takes no forwarded link or
       kept iceberg once the last order is taken
   * - the fill that uses up the aggressor
     - both units
     - cleared when that order is taken, or in the level write-back cycle of
       an iceberg, and no level is popped from then to the end

End of a sweep
~~~~~~~~~~~~~~

The sweep knows that a record is its last before the record goes out, from
its own registers. The aggressor's remaining quantity tells it that a fill
ends the order, and a level emptied by the record together with the
lookahead's news that no level follows tells it that matching stops there.
The order that fills the aggressor is held ahead with its displayed
quantity, so the sweep sees this when it takes that order and clears the
lookahead in the same cycle. The last fill then goes out as soon as the
output, the map, the store and the level index can take it, because no
urgent read of the lookahead is left to go first.

The sweep answers the order engine with the end, its cause, the remaining
quantity, whether the order filled and the last fill price, all formed from
registers and the record going out. The order engine takes the answer as
below.

.. list-table:: Ends of a sweep in the order engine
   :header-rows: 1

   * - End
     - Order engine
   * - a new order filled whole
     - done in the cycle of the last fill, on a done that depends only on
       the sweep's state and the readiness of the four channels
   * - a cancel-replace filled whole
     - releases its handles from the next cycle
   * - no further level crosses, or a band breach
     - rests the remainder or cancels it from the next cycle
   * - self-trade prevention stops the aggressor, or the FOK pass finds too
       little
     - cancels the remainder from the next cycle

For example, a limit IOC order that fills one resting order of 1 lot and has
1 lot left ends its sweep in the cycle of that fill when the level stream has
already said that no level follows, and its remainder cancel goes out in the
next cycle. The same order for 1 lot is done in the cycle of its fill.

The fill that ends a sweep also tells the report stage how its trade record
ends, from the same registers. The order engine keeps in registers what it
does with a remainder when no further level crosses and when the band stops
it: the reason of the cancel, or none when the remainder goes to rest. A fill
that uses the aggressor up or leaves a remainder to rest is sent at once, and
a fill whose remainder is cancelled carries that cancel's reason, so its
record goes out whole and the cancel writes none. A self-trade stop is
marked the same way from the order that comes after the fill, either behind
it in its level or at the head of the next level that it empties its own
into. For an iceberg's fill that order is the one behind the iceberg when it
refreshes to the tail or is filled whole, and none when it refreshes in
place. The fill then carries ``STP`` when the aggressor cancels itself, and
is sent at once when a resting order's STP cancel comes next. A fill that
empties its level waits for the next level's head to be complete, but never
past 4 cycles after the fill before it, so the fill also knows whether that
head is of the aggressor's group. With the
level after the next read ahead, that order has been read in every shape we
measure, including a level of one order followed by a group's order behind
it or at the next head.

Only the aggressor's own stop needs that order. A fill that stays in its
level, or empties it while the level stream has already given the next
crossing level, can only be followed by another fill or by a resting order's
STP cancel, unless the aggressor cancels itself on a self-trade (cancel
aggressor and action 3) and the order it meets next has not been read. Such
a fill is sent at once when it is a further fill, so an aggressor without
an STP group, or one that cancels resting orders or both, leaves no further
fill open while the sweep goes on. Any other fill is left open, and the
report stage holds its record until the next outcome shows whether a cancel
folds into it. These are the first fill of a message, a fill that empties
its level before the level stream has answered, and a fill of an aggressor
that cancels itself whose next order is still being read. Holding the first
fill costs no pace, because no fill comes before it, and it keeps 4 cycles
between the first two trade records on the journal port when the second
fill comes later than that in the engine.
The last fill's record therefore keeps the 4-cycle pace of further fills on
the journal port whether the remainder rests or is cancelled, and also
before a self-trade stop. For example, a market IOC buy of a session that
cancels resting orders, over asks of 1 at 190 and 2 at 191 and a group's
iceberg heading 192, sends the fill at 191 at once, although the iceberg
has not been read by then.

Uncross execution
~~~~~~~~~~~~~~~~~

The uncross execution (``ame_match_uncross``) keeps the current level of each
side and the two levels behind it, taken from its own walk (bids on walk 0,
asks on walk 1). A head unit per side holds a chain of three orders in price
and time order: the head, which the fill decision sees, the order behind it
and the one after that. The chain runs on through the current level and the
two behind it, and the head of a level is known from its level record, so a
chain that reaches a level's tail goes on to the head of the next level
without a read. An iceberg is read as its main record and then its
extension, whose handle is in the main body. The main record also names the
order behind the iceberg, so once it is back both reads can go. Bids use
store capture slot 0 and asks slot 1, and each side has up to two reads out.
When the head leaves, the chain moves up and the order behind its new last
entry is looked for. When a level moves on, the level behind the two kept
ones is taken from the walk in the next cycle.

For example, with bids of 1 at 309, an unread iceberg at 307 and an order at
306, the chain of the bid side holds all three before the first fill. The
reads of the iceberg's main record and extension go out while the order at
309 is still the head, so when the first fill takes that order the iceberg is
ready as the new head within the 4 cycles of the fill.

A fill is decided in one cycle once both heads are ready, the order behind
each head is settled (its kind known and its last read out, or no order
left), the order after that has its first read out, both next levels are
known, and the last request of the fill before goes out in that cycle at the
latest. The first fill of an uncross, and a fill that would come at most 3
cycles after the one before, also wait until the read of the order after the
next has been out for a cycle, because an iceberg there needs its extension
and the order behind it read before the fill after next. Waiting then evens
out two gaps that would otherwise be, for example, 3 and 5 cycles, as on a
level of refreshing icebergs with a plain order among them. The level
records and head quantities are updated in the next cycle, in which the issue
unit also loads the fill's frees, links, map deletes and outcomes. Its level
removes are loaded in the decision cycle. A fill that empties a level moves
the side to the next level at once.

The head units keep every record that a fill changes and write nothing while
the fills run. A head that is partly filled, or an iceberg refreshed at the
tail of its level, stays in its head unit with its new quantities. An iceberg
refreshed in front of other orders moves to the tail: the issue unit writes
the old tail's next link, and the head unit puts the iceberg, with the old
tail as its previous order, into a keep of four entries. Every copy of the
old tail in the chain takes the new link. When the chain holds the old tail,
the iceberg goes into the chain right behind it and is taken from the keep
as soon as it is there. What the chain held beyond the old tail (orders of
the next levels, or the note that no order is left) stays, behind the new
tail, and an order pushed off the end of the chain is looked for again
later. The level is followed in order and refreshed icebergs reach the tail
in refresh order, so the chain meets the oldest kept iceberg first and takes
it from the keep without a read. A refresh behind the last kept iceberg also
sets that copy's next link. When the keep is full, the issue unit writes the
iceberg's main record at once and then its extension as a pair write that
also sets the old tail's next link, and the iceberg is read again when the
chain comes round to it. A done head is freed, main record first, and
any copy of it is dropped. After the last fill the head units write back the
held records, bids first, each main record (body and previous link) before its
extension (hidden quantity), and only then are the two level records written
and shown.

The side's reads go on while the link write of a refresh waits in the issue
unit. A read of the old tail that goes out before that write would bring back
the old next link, so the head unit notes the new link at the read's push and
keeps it over the answer. Only a read of an iceberg that the issue unit
rewrites, because the keep was full, waits until the fill's writes have gone
out.

The head reads and the issue unit share the store port. The issue unit goes
first while it has two or more requests left, and the reads, bids before
asks, take the other cycles, so a fill's last request may go out in the
decision cycle of the next fill while the reads it needs have gone out
before. Within a side the head's own reads go first, then the main records
along the chain, then the extensions. Both follow an iceberg's main record a
cycle after it arrives, and the next main record goes first so that a hop
along a level costs 4 cycles, as much as a fill. The store takes no main
record's free in the cycle after another, so the issue unit holds such a
free back for that cycle and lets a later request, an extension's free or a
read have it. The frees keep their order, because the free list depends on
it. A side whose two reads are out is offered the port in the cycle in which
the older answer is due, 3 cycles after its push, and its read goes out in
that cycle if the answer has arrived. The request on the port is therefore
chosen from registers, and the answer only decides the push. A read whose
handle comes from the level the walk offers waits a cycle for the same
reason. A later answer leaves the port unused for a cycle. A read carries the
issue unit's pending fields besides its operation and handle, which the store
does not read for a read.

The store requests of one side in one fill are the following. A fill needs
both sides' requests, and 4 cycles a fill leave room for 4.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Head of the side in the fill
     - Issue requests
     - Head reads
   * - partly filled, or an iceberg refreshed at the tail of its level
     - 0
     - 0
   * - iceberg refreshed to the tail and kept
     - 1 (old tail's next link)
     - 0 to 2 for the order the chain takes on
   * - iceberg refreshed to the tail with the keep full
     - 2 (main record, extension with the link)
     - 0 to 2, and 2 when it comes round
   * - plain order done
     - 1 (free)
     - 0 to 2 for the order the chain takes on
   * - iceberg done
     - 2 (main record's free, extension's free)
     - 0 to 2 for the order the chain takes on

The order the chain takes on takes no read when it comes from the keep or
when the side has none left, one read when it is a plain order and two when
it is an iceberg. The shapes of the unit tests give these worst gaps between
fills (``test_uncross_fill_rate``):

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Case
     - Requests per fill
     - Worst gap
   * - ``one_order_levels``, every fill ends one order on each side
     - 2 frees and 2 reads
     - 4
   * - ``deep_levels``, fills end inside levels
     - 2 to 4
     - 4
   * - ``bid_icebergs`` and ``ask_icebergs``, one side refreshes
     - 1 to 4
     - 4
   * - ``ask_icebergs``, icebergs refreshing on both sides
     - 0 to 4
     - 4
   * - ``kept_tail_taken``, a level of unread icebergs refreshing in every
       fill
     - 1 link and 2 reads
     - 4
   * - ``keep_full``, eight icebergs refreshing in turn, so that the keep
       fills, with a plain order between the fourth and the fifth
     - 2 writes and 2 reads
     - 4
   * - ``iceberg_behind_level``, the first fill empties the best bid level
       and an unread iceberg heads the next
     - 1 to 4
     - 4
   * - ``icebergs_done``, the first fill ends a bid and an ask iceberg, each
       alone on its level
     - 4 frees and 1 read
     - 5
   * - ``whole_window``, every fill empties a level on each side
     - 2 frees and 2 reads
     - 4

The ``icebergs_done`` case needs 5 requests for one gap, because an iceberg
that ends is freed as its main record and its extension.

Order pipeline
~~~~~~~~~~~~~~

The book engine runs a new order in two stages. The front stage reads the
instrument record and the top-of-book cache of the opposite side, sends the
map lookup of the client order ID and the find of the order's own level on
its own capture slots of the map and level-index channels, and runs the two
cycles of entry checks. The back end then writes the accepted outcome and
sweeps, rests or cancels the remainder, as described under new orders. While
one new order is in the back end, the request control takes the next request
into a one-entry slot, whatever it is, so that its ready does not depend on
the request offered. If that request is a new order that the session stage
passed, its front stage starts at once, on any instrument, so the lookups of
message ``N+1`` run during the sweep or rest of message ``N``.
Until the order path takes them, the front stage keeps its results exact
against everything that ``N`` writes, as described below. The input record
of ``N+1`` is written only once ``N`` is done, so every stream sees the
outcomes of one message after those of the message before it, as if the two
had run one after the other.

::

    message N     take | front stage | input | accept | sweep, rest or remainder | kick
    message N+1                      take | front stage, then watch N ..... | input | accept | ...

    front stage   record read | cache read | entry check | entry check | done
                  map lookup and own-level find sent in free cycles

The results are ready 5 cycles after the take at the earliest, and later
when the back end keeps the channels busy or the responses are late. The
hand-over costs no cycle beyond the input record. ``N``'s MAP_KICK goes out
in the cycle of ``N+1``'s input record, and an order that passed every check
is accepted in the next cycle (an FOK order takes one more cycle). The
handle of the accepted outcome is read from the free list in the back end,
once every allocate and free that the store has taken is answered, so
handles are given out in message order.

Every other request waits in the slot until the request ahead of it is done,
and no request is taken behind it. These are cancels, mass
cancels, cancel-replaces, session events (port up, down and dead, slow
consumer, session kill and unkill), instrument commands, ticks, the journal
stall and resume, and messages the session stage rejected. Because of this,
the STP group table, the global halt and every instrument state that a
command or a tick sets are stable while a front stage runs.

The back end wins every shared channel (map, order store and level index) and
the instrument-record read. The front stage sends a request or reads the
record only in a cycle in which no engine of the back end does.

A record read gives the record in the next cycle and keeps showing that
instrument until the next read, with every write made since. The settings
come from the RAM, or from the write that waits for it, and the other fields
from the registers.

A request on a channel sees every request taken on that channel before it, so
the own-level find and the map lookup are exact when they are sent, and level
records, leaf words and directory buckets are read only through the channel.
The level index shows a create or a remove in the top-of-book cache by the
cycle in which its response arrives, so the cache of one instrument and side
is exact in a cycle in which no create or remove of that instrument and side
waits in the channel or has been taken and not yet answered (the side is then
called quiet). The front stage sees every request that the back end pushes on
the level-index channel in the cycle it is pushed, and the last trade price
and the start of an interruption that the order path writes to the instrument
record. A level-index request is looked at in the cycle after it is pushed,
in the channel's request register, so that the key compare starts from a
register. A change found there is treated as pushed after any find or cache
read of the cycle before, and in that cycle the front stage cannot be taken
unless the change is the removal of the level found. Hazards are found by
level key, by instrument and side, and by map key, and each is resolved within
the cost given below.

.. list-table:: Front-stage hazards
   :header-rows: 1

   * - Resource
     - Written by ``N``
     - Read early by ``N+1``
     - Detection
     - Action
     - Cost
   * - own level (directory entry and level id)
     - rest (create), sweep (remove), rest after a failed map insert
       (remove)
     - own-level find
     - a create or remove on the own level key of ``N+1``, pushed after
       the find or in the cycle before it
     - a remove of the level found clears the found flag, every other
       change sends the find again once the answer to the last one is in
     - 0 for a remove of the level found, otherwise 4 cycles after the
       level index takes the find, which it does once the change's writes
       have issued
   * - top-of-book cache, opposite side of ``N+1``
     - rest (create), sweep (remove)
     - cache read
     - the opposite side of ``N+1`` is not quiet when the cache is read, or
       a create or remove on it is pushed after the read or in the cycle
       before it
     - the cache is read again once the side is quiet, and the entry checks
       run again
     - 3 cycles after the change is answered
   * - instrument record, last trade price
     - the end of ``N`` when it filled
     - record read
     - the last price of ``N`` is for the instrument of ``N+1``
     - the price is written into the record held
     - 0
   * - instrument record, state
     - volatility interruption
     - record read
     - ``N`` starts an interruption on the instrument of ``N+1``
     - the front stage runs again from the record read
     - 5 cycles after the interruption starts, or more when the record
       read is not free
   * - order-ID map, the key of ``N+1``
     - rest (insert of ``N``'s key), sweep (delete of the keys of filled
       orders)
     - map lookup
     - ``N+1`` was taken behind ``N``, and the lookup hits or the key of
       ``N+1`` is the key of ``N``
     - the lookup is sent again once ``N`` is done
     - 4 cycles after ``N`` is done
   * - order-ID map, other keys (shared bucket, stash, relocation)
     - rest, sweep, MAP_KICK
     - map lookup
     - none needed, a lookup answers for its key alone
     - none
     - 0
   * - free list (handles)
     - rest (allocate), sweep (free)
     - none, the handle is read in the back end
     - allocate or free of the store not yet answered
     - the accepted outcome waits
     - up to 3 cycles after a sweep that freed handles
   * - ownership words, session table
     - mass cancels and session events
     - none
     - these requests drain the pipeline
     - none
     - 0

For example, a buy that fills the last ask at 120 on instrument 3 is followed
by a sell at 120 on instrument 3. The sell's find went out during the sweep
and found the ask level at 120. The sweep's remove of that level is pushed in
the buy's last cycle and clears the sell's found flag, so the sell rests as a
new level, and its input record follows the buy's outcomes at once. Had the
buy instead rested as a new bid at 119, a sell at 119 behind it would have
read the cache while the create was still in flight, and it reads the cache
again once the create is answered, so it sweeps the buy.

Order free
~~~~~~~~~~

An order that leaves the book gives back its main record and, for an
iceberg, its extension. The free unit (``ame_match_free``) sends these frees
for the sweep, the unlink engine, the replace engine and the bulk engine. The
engine names the order and says in which cycles a step may go out. By default
the engine holds the order's fields until the last step and the unit only
remembers which step comes next. With the ``Hold`` parameter set, the unit
registers the fields in the start cycle, so the engine may move on to the next
order at once, and every step goes out from those registers in a later cycle.

.. list-table:: Ports of the free unit
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``start_i``
     - in
     - the order ends, its main record is the next step
   * - ``go_i``
     - in
     - a step may go out in this cycle, because the store (and the map,
       when it is asked for) takes a request
   * - ``keep_i``
     - in
     - the handles stay in use, so the steps take their cycles and send
       nothing
   * - ``map_i``
     - in
     - the main record's free also deletes the handle from the map
   * - ``handle_i``, ``session_i``
     - in
     - the main record and its owner, for the ownership bitmap
   * - ``iceberg_i``, ``extension_i``
     - in
     - the order has an extension, and its handle (from the main record's
       body, see Icebergs)
   * - ``relink_i``, ``relink_handle_i``, ``relink_prev_i``
     - in
     - the main record's free also writes ``relink_prev_i`` into the prev
       link of ``relink_handle_i`` (see Order store requests), low by default
   * - ``hold_ext_i``
     - in
     - the extension's step waits, so that the engine can send its own
       request first, low by default
   * - ``busy_o``
     - out
     - a step is still to go
   * - ``last_o``
     - out
     - the step that goes out in this cycle is the order's last
   * - ``store_push_o``, ``store_req_o``
     - out
     - ``STORE_FREE`` with the session, then ``STORE_FREE_EXT``
   * - ``map_push_o``, ``map_req_o``
     - out
     - ``MAP_DELETE_HANDLE`` of the main record's handle

Without ``Hold`` the main record may go out in the cycle of ``start_i`` when
``go_i`` is high, and the order starts only when no step is left. With
``Hold`` the main record goes out at the earliest in the cycle after
``start_i``, and the next order may start in the cycle in which the last step
of the one before goes out. A step of the order before always goes ahead of
the next main record. The extension goes out in a later cycle with ``go_i``.
An engine may send its own requests between the two steps, as long as its
``go_i`` or ``hold_ext_i`` keeps the extension back in those cycles. The
store request shows the main record's free while that step is due and the
extension's afterwards, whatever ``go_i`` is, so an engine can choose its own
request from registers and leave ``go_i`` to gate the push.

.. list-table:: Free steps of the engines
   :header-rows: 1

   * - Engine
     - Main record
     - Extension
   * - sweep, plain order filled whole
     - with the fill record, with the map delete
     - none
   * - sweep, iceberg filled whole
     - in the second write-back cycle, with the map delete
     - with the fill record
   * - sweep, STP cancel
     - in the third write-back cycle, with the map delete
     - with the cancel record
   * - unlink engine, cancel
     - with the cancel record, or after both neighbour links for a middle
       order
     - in the next cycle in which the store takes a request
   * - unlink engine, replace that moves
     - the same steps with ``keep_i``, so nothing is sent
     - the same step with ``keep_i``
   * - replace engine, an order that ran again and did not rest
     - in the first cycle after the release in which the store takes a
       request
     - in the next such cycle
   * - bulk engine, every cancel (``Hold``)
     - in the first cycle after the cancelled outcome in which the store
       takes a request, with the relink of a middle order
     - after the next-link write of the order in front, held back with
       ``hold_ext_i`` until that write is gone

The unlink and replace engines delete the map entry by key before the free,
and the bulk engine sends the map delete with the cancelled outcome, so they
leave ``map_i`` low. The uncross issue unit can take the unit over without
``Hold``, with its link write after the two steps.

Rest engine
~~~~~~~~~~~

The rest engine (``ame_match_rest``) puts the remainder of an accepted order
at the tail of its level. In the cycle it starts, it pushes the map insert of
the order's key and, on the own-level capture slot, a read of the level that
the front stage found or a create of a new one. A create carries the
remainder as both total and displayed quantity and the order's handle as head
and tail. For an iceberg the create's displayed quantity is a placeholder,
because the level is written again with ``min(display, open)`` and with the
extension as its tail before the rest is done.

The level answer is registered in the cycle it lands, together with the new
level total (the old total plus the remainder, with a carry bit), and is
judged in the next cycle. The decision waits for that register, the map
answer and room on the three channels, so it costs one cycle when the level
answers in the same cycle as the map or later, and nothing when the map
answers last. The level requests of the decision and of an iceberg's level
write are formed from registers and from inputs held for the whole rest,
whatever the handshakes, which only decide whether a request is pushed. No
input port therefore reaches ``lx_req_o`` through the adder or the decision.
This matters because the engine is laid out as a unit of its own, where a
path from port to port has only 20 % of the period.

.. list-table:: Decision of the rest engine, in order
   :header-rows: 1

   * - Case
     - Requests
     - Result
   * - map insert failed
     - the created level is removed
     - cancel, ``MAP_FULL``
   * - new level and the create failed
     - the key is deleted from the map
     - cancel, ``LEVEL_FULL``
   * - found level whose total would pass 32 bits
     - the key is deleted from the map
     - cancel, ``LEVEL_TOTAL``
   * - otherwise
     - handle allocation (not for a replace, which keeps its handle),
       the write of a found level for a plain order, and ``MAP_KICK``
     - the order rests

After the decision the engine writes the order body and, on a found level,
links the old tail to the new order, with the level message going out in the
last of these cycles. An iceberg first allocates its extension, waits for its
handle, writes the level and then the two bodies. For example, a plain buy for
5 that joins a level holding 20 pushes a read of that level with the map
insert. When the read lands in cycle ``t`` and the map answer in ``t`` or
earlier, the engine decides in ``t+1``, writing the level with a total of 25
and the order as its tail. The body write and the link of the old tail follow
in the next cycles in which the store takes a request, the link together with
the level message once the outcome port is free.

Order store requests
~~~~~~~~~~~~~~~~~~~~

The order store (``ame_order_store``) keeps a next link, a prev link and a
body for every handle, each in its own RAM, and an ownership bitmap for every
session, 64 handles to a word. It takes at most one request a cycle and
answers each request two cycles after taking it, in the order taken. A find
whose bound is not at the start of a word holds the store for one more cycle,
in which it reads a second word when the first holds nothing at or above the
bound, and then answers a cycle later. An allocation or free of a main record
writes its ownership word back in the next cycle, so an allocation, free or
find is not taken in that cycle.

.. list-table:: Order store requests
   :header-rows: 1

   * - Request
     - Fields read
     - Action
     - Answer
   * - ``STORE_READ``
     - ``handle``
     - reads the next link, prev link and body
     - the three fields
   * - ``STORE_WRITE``
     - ``handle``, ``we_next``, ``we_prev``, ``we_body`` and the fields they
       enable
     - writes the enabled fields
     - none
   * - ``STORE_ALLOC``
     - ``session``
     - takes the next free handle and sets its ownership bit
     - ``found`` and the handle
   * - ``STORE_ALLOC_EXT``
     - none
     - takes the next free handle for an iceberg extension, which has no
       ownership bit
     - ``found`` and the handle
   * - ``STORE_FREE``
     - ``handle``, ``session``, and ``we_prev``, ``next`` and ``prev`` for a
       relink
     - gives the handle back and clears its ownership bit, and with
       ``we_prev`` set also writes ``prev`` into the prev link of handle
       ``next``
     - none
   * - ``STORE_FREE_EXT``
     - ``handle``, and the same relink fields
     - gives an extension's handle back, with the same relink
     - none
   * - ``STORE_WRITE_PAIR``
     - ``handle``, ``we_body``, ``body``, ``next`` and ``prev``
     - writes the body of ``handle`` when ``we_body`` is set, and ``next``
       into the next link of handle ``prev``
     - none
   * - ``STORE_OWN_FIND``
     - ``session``, and ``handle`` as the bound
     - finds the session's lowest owned handle at or above the bound
     - ``found``, the handle, and the word's owned bits from the bound up in
       ``next`` and ``body``

A free uses the next-link RAM for the free list but leaves the prev-link RAM
idle, so it can carry one prev-link write of another order. We call this the
relink. The order named by ``next`` must be live and must not be the handle
freed. The bulk engine relinks when it cancels an order in the middle of its
level: the free of the cancelled order sets the prev link of the order behind
it to the order in front, and a ``STORE_WRITE`` sets the next link of the
order in front. The sweep, unlink, replace and uncross engines send their
frees with ``we_prev`` low.

A pair write likewise leaves the prev-link RAM idle and takes the address of
its next-link write from ``prev``, which must be a live handle other than
``handle``. The sweep uses it for a refresh to the tail, with the extension
in ``handle`` and the old tail in ``prev``. An extension's allocation or free
leaves the ownership bitmap alone, so it is taken in the cycle after an
ownership write as well.

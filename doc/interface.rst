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
``FeatSnapshot`` select the build options. All four are on in the default
build and off in the reduced build.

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
port accepts a transfer while the logic behind it is in reset.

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
the port is down, leaving or dead. A message that is in progress when the port
state changes is taken to its end and dropped.

Ingress drops a message and counts it in ``DROP_COUNT[N]`` when:

* ``tlast`` is not on the fourth beat (a longer frame is consumed up to its
  ``tlast`` and dropped once),
* any beat has a ``tkeep`` other than ``8'hff``,
* ``msg_type`` is not 1 to 5,
* the timestamp is below the port's watermark (equal is accepted),
* the timestamp is at or below the port's join time,
* ``FUTURE_BOUND`` is not zero and the timestamp is more than
  ``FUTURE_BOUND`` above ``time_i`` in the cycle its first beat is taken.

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
event is released the port is live, its watermark is ``t_up``, and messages
stamped at or below ``t_up`` are dropped at ingress.

When software writes 0 to a joining or live port's bit, the port leaves. A
port-down event stamped with ``time_i`` is queued and ingress closes at the
next message boundary. A leaving port's messages that are already buffered
are still released in order, and its watermark counts as infinite, because no
more data will come. When the port-down event is released the port is down,
and whatever its buffer still holds is dropped and counted.

A live port is declared dead when its buffer is empty and ``time_i`` is more
than ``SILENCE_BOUND`` past its watermark (a bound of zero disables this). It
is left out of the release rule from that cycle, and a port-dead event stamped
with ``time_i`` is queued so that the death is reported and journaled in
sequence. A dead port stays dead until software enables it again.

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
  the internal queue holds an event (stamped at least ``t`` by the minimum
  rule) or ``time_i`` has passed ``t``.

It may release the internal event at the head of its queue, stamped ``t``,
when every live port has a buffered head or a watermark at or above ``t``.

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

Internal events enter one queue in timestamp order. Each is stamped with
``time_i`` when it is raised, and never below the stamp of the event queued
before it. When several are raised in one cycle they are queued one per cycle
in this order: timer tick, port deaths (lowest port first), port up and down,
slow-consumer disconnects (lowest port first), journal stall, software
commands.

.. list-table:: Event codes (``event_msg_t.code``)
   :header-rows: 1

   * - Code
     - Name
     - Raised by
     - Argument
   * - 0x01
     - tick
     - timer
     -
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
     - ``arg[31:0]`` maximum order quantity (0 is no limit), ``arg[36:32]`` iceberg ratio shift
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

Timer ticks are raised when ``time_i`` crosses one or more whole multiples of
``TICK_INTERVAL``. One tick is queued per crossing, stamped at the largest
multiple not above ``time_i``. A zero interval stops the timer. Ticks drive
every time-based action after the sequencer, so those actions land at fixed
places in the sequence.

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
   does not restart the count, so a reconnect inside one window keeps it,
#. the static fields. An instrument above 63 (for new order, cancel and
   cancel-replace, and for mass cancel when ``mc_instr_filter`` is set),
   reserved bits that are not zero, or ``tif`` 3 give ``BAD_FIELD`` on any
   message. On a new order or cancel-replace, a market order with
   ``post_only`` gives ``BAD_FIELD`` and a zero quantity gives ``ZERO_QTY``,
#. the build. A display quantity on a new order without the iceberg option
   gives ``FEATURE_ABSENT``,
#. this release. Cancel-replace, and new orders that are market, IOC, FOK,
   post-only or icebergs, give ``NOT_SUPPORTED``. The order flags of a cancel
   or a mass cancel are not read.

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

A command that is not allowed is rejected with ``BAD_COMMAND``, and so is any
instrument command naming an instrument above 63. A recenter is allowed only
in the closed, pre-open and halted states and only to a base that is a
multiple of 64, and otherwise it is rejected with ``BAD_COMMAND``. The
instrument kill command is rejected with ``BAD_COMMAND`` in this release.
Argument bits outside the fields listed for a command are ignored. A rejected
command is reported in the journal only, because it belongs to no session. Until the
auction is built, a book must never cross in a call phase either, so in
pre-open and volatility interruption a new order that would cross the best
opposite level is rejected with ``CALL_PHASE`` and opening never finds a
crossed book.

A journal-stall event sets a global halt that makes every instrument reject
new orders as if halted, and a resume-all command clears it. Cancels are
taken throughout.

New limit orders
~~~~~~~~~~~~~~~~

The book engine checks a new order in this order, each failure a reject:

#. the instrument is in a state that takes new orders and the global halt is
   clear (``INSTR_STATE``),
#. the price is a multiple of the tick size (``TICK``),
#. with a static band, ``|price - reference| <= band`` (``STATIC_BAND``),
#. with a maximum quantity, ``quantity <= maximum`` (``MAX_QTY``),
#. the price is inside the window ``[base, base + 511]`` (``WINDOW``),
#. no live order of the session has the same client order ID
   (``DUPLICATE_ID``),
#. in pre-open or volatility interruption, the order would not cross the best
   opposite level (``CALL_PHASE``).

A passed order is accepted. The accept report gives the handle that the order
will use if it rests: the next handle of the allocator (see handles below),
or no handle when every handle is in use. An order accepted without a handle
can trade but cannot rest.

In continuous trading the order then matches while quantity remains and the
best opposite level crosses its limit (a buy crosses an ask at or below its
price, a sell a bid at or above). Each fill is against the head order of that
level, for the smaller of the two open quantities, at the resting order's
price. A resting order that is filled completely leaves the book. Fills
follow strict price-time priority: better prices first, and within a price
the order that rested first.

With a dynamic band set, a fill whose price is more than the band away from
the instrument's last trade price is not done. The reference is the last
trade price as it stood when the message started, and it is updated to the
message's last fill price only when the message completes, so one sweep
cannot walk the band along with it. In this release the remainder of an order
stopped by the band is cancelled (``BAND_BREACH``) and the state does not
change. The volatility interruption follows with the auction.

The remainder then rests at the tail of its price level. A cancel of a
remainder, for any reason, carries the order's own client order ID, its
handle from the accept report, its limit price and the cancelled quantity. Resting needs a
handle, an order-ID map entry, a level and room in the level total. When one
is missing the remainder is cancelled with ``STORE_FULL``, ``MAP_FULL``,
``LEVEL_FULL`` or ``LEVEL_TOTAL`` and the fills already made stand, so the
order's quantity still adds up.

Cancels and mass cancels
~~~~~~~~~~~~~~~~~~~~~~~~

A cancel names the order by the session's own ID and the original client
order ID. An unknown ID, including an order that has already ended, is
rejected with ``UNKNOWN_ORDER``. A cancel is taken in every instrument state.

A mass cancel cancels every resting order of the session, filtered by
instrument and by side when the flags are set, in ascending handle order, and
then reports the number cancelled. The same mass cancel runs without filters
when a session is shut for a slow consumer or killed by software, and when
its port dies or is disabled and its configuration has
``cancel_on_disconnect`` set. Its cancels carry the reason ``DISCONNECT``
(slow consumer, port death, port disabled) or ``SESSION_KILL``, and the
mass-cancel-done report follows them as for a message. The engine cancels at most one order every four
cycles.

Handles
~~~~~~~

Every resting order holds a handle from 0 to 16,383, unique among live
orders. Reports name resting orders by handle. After reset handles are handed
out in ascending order from 0. A handle freed by a fill or a cancel is
appended to a FIFO, and once every handle has been handed out once,
allocation takes from the FIFO's head. For example, after two orders rest
and the first is cancelled, the next order gets handle 2, and handle 0 comes
back only after handle 16,383. The handle order therefore depends only on the sequenced stream.

Outcomes
--------

Every sequenced item produces, in order, its journal input record and then
its outcomes. The response rules are:

* every sequenced message gets exactly one response, an accept or a reject
  (for a cancel, the cancel report or a reject, and for a mass cancel, the
  mass-cancel-done report),
* every accepted order ends with exactly one terminal report: a fill with no
  quantity left, or a cancel,
* for every order, quantity equals filled plus resting plus cancelled.

.. list-table:: Outcomes of one item
   :header-rows: 1

   * - Item
     - Outcomes in order
   * - rejected message
     - reject
   * - new order
     - accept, one fill per fill, then a level update if it rests or a cancel
       of its remainder
   * - cancel
     - cancel (reason ``USER_CANCEL``) with a level update
   * - mass cancel
     - one cancel per order, then mass-cancel-done
   * - session event
     - mass cancel where it applies, then a session report
   * - instrument command
     - state report, or reject with ``BAD_COMMAND`` or ``RECENTER_REFUSED``
   * - tick, journal stall, resume all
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

Unlisted bits are zero.

.. list-table:: Report types
   :header-rows: 1

   * - Code
     - Type
     - Content
   * - 0x01
     - accepted
     - client order ID, handle, price, quantity, leaves = quantity
   * - 0x02
     - rejected
     - reason, the message's client order ID, instrument, side, price, quantity
   * - 0x03
     - fill
     - price, fill quantity, leaves, match number. The aggressor's report has
       the aggressor bit, its client order ID and its handle. The resting
       side's report has client order ID 0 and the resting handle.
   * - 0x04
     - self-fill
     - one report when both sides belong to the session: aggressor client order
       ID, resting handle, price, quantity, aggressor leaves, resting leaves
   * - 0x05
     - cancelled
     - reason, handle, price, cancelled quantity, leaves 0. The client order ID
       is the original one for a cancel and 0 for a mass cancel.
   * - 0x07
     - mass cancel done
     - quantity = number of orders cancelled
   * - 0x08
     - session
     - quantity = the event code (port up, down, dead, slow consumer, kill,
       unkill)
   * - 0x09
     - disconnected
     - reason ``DISCONNECT``, the last report of a shut session

Match numbers count fills from 1 after reset and appear on both sides' reports.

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
session is shut at once: a disconnected report takes the next number in a
reserved entry, the arriving report and every later one for that session are
dropped, counted in ``EGRESS_DROP[N]`` and given no number, and a
slow-consumer event is raised. When that event is sequenced the session is
disabled and all of its orders are cancelled, whatever its
``cancel_on_disconnect`` setting, because nobody is listening for their
fills. Dropped reports still appear in the journal.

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
     - type: 1 level, 2 trade, 3 state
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

A fill gives a trade message (aggressor side, price, quantity) and then a
level message with the resting level's new displayed quantity. An accept that
rests, a cancel and every order of a mass cancel give a level message. A zero
quantity means the level is gone. A state change gives a state message with
the new state in the quantity field and the reference price in the price
field. Rebuilding each book from the level messages gives the displayed book
after every message.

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
     - beat 0 header (sequence number, type, session = source port), beat 1
       global sequence number, beats 2 to 5 the 32-byte frame as sequenced
   * - trade (0x20)
     - 4
     - execution report layout with the aggressor's session, side, client order
       ID, the resting handle and session (bits 50:48 of beat 1), price,
       quantity, aggressor leaves and resting leaves (beat 3 bits 63:32)
   * - state (0x23)
     - 4
     - execution report layout, instrument, price = reference price, quantity =
       new state, handle ``0xffff``
   * - any other outcome
     - 4
     - the execution report of that outcome, numbered in the journal

The header is beat 0 of the execution report layout, numbered with the
journal sequence number, which starts at 1 and counts records. Every stream's
sequence numbers are 32 bits, start at 1, have no gaps and wrap from
``0xffffffff`` to 0. Match numbers wrap the same way.

Journal stall
~~~~~~~~~~~~~

The journal and market data outputs hold the engine back when they are not
ready, because their records must not be lost. When either has held
``tvalid`` without ``tready`` for more than ``STALL_BOUND`` consecutive cycles
(zero disables this), a journal-stall event is raised, ``STATUS.journal_stall``
is set, and the sequencer stops releasing port messages until both outputs have
drained. The event halts all trading when it is sequenced. Trading stays
halted, and no second stall event is raised, until software writes a
resume-all command. A resume-all written in the cycle in which a new stall is
detected clears the status, and a stall that is still on then raises the next
event.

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
     - [7:0] one bit a port. Reads 1 for a joining or live port.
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
     - [7:0] levels per side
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
room, and a command is stamped with ``time_i`` when it is taken, so up to 24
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
top-level parameters. A build without a feature rejects the messages and
commands that need it with ``FEATURE_ABSENT``, and its hardware is removed.

Features that follow
--------------------

The rules below are fixed now so that tests and the reference model can be
written before the hardware. This release rejects the messages that need them
with ``NOT_SUPPORTED``.

* Market, IOC and FOK orders. A market order matches without a price limit and
  its remainder is cancelled (``MARKET_REMAINDER``). An IOC's remainder is
  cancelled (``IOC_REMAINDER``). An FOK first makes a read-only pass and then
  fills in full or is cancelled whole (``FOK_KILL``). The pass and every fill
  use the same latched band reference, so an FOK that passes the check always
  fills in full.
* Post-only orders are rejected when they would cross (``POST_ONLY_CROSS``).
* Cancel-replace keeps priority only for the same price and a lower quantity.
  A replace for an order that has ended is rejected.
* Icebergs rest with displayed quantity ``min(peak, total)`` and refresh to the
  tail. A new or replaced iceberg is rejected (``ICEBERG_PEAK``) when its peak
  is zero or its total is above ``peak << iceberg_shift``, which bounds the
  refreshes one order can cause. An iceberg takes two handles. The extension
  record holds the hidden quantity in 32 bits of its body and the peak in the
  other 19 bits of its body plus 13 bits of its previous link, which the
  extension does not need because it always follows its main record.
* Self-trade prevention by STP group with three actions, and the auction
  uncross, with the tie-break chain of maximum volume, minimum surplus, market
  pressure, closeness to the reference price and then the higher price.
* Periodic depth snapshots on timer ticks.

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
(``MAP_FULL``). Every book request ends with up to two relocation steps,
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
points at there, and so on, for at most two kick steps. Whatever is still
homeless then goes into the lowest empty stash entry. When both buckets are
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

The storage figure counts, in logical bits with 1 Mbit being 2^20 bits, the
state that sizes a partition: order links, bodies and map positions,
ownership bitmaps, the order-ID map, the level directory, leaf bitmaps, the
level pool and the instrument and session tables. Message buffers (ingress
buffers, egress queues and output FIFOs) and the grand total of every memory
bit are reported on separate lines by ``make synth``.

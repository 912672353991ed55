Arberth-ME physical design and timing closure
=============================================

The block has about 400,000 cells after synthesis, far more than one layout
run of the stock OpenROAD flow can take on a build machine, so we lay it out
unit by unit. Every unit is synthesized flat from the same sources and defines
as the top, with the parameters that the default build gives it, and is laid
out in its own flow variant from one configuration (``syn/config.mk``) and one
SDC (``syn/constraint.sdc``). ``ame_level_index`` and ``ame_match`` are too
large for one run, so they are laid out as their parts, and so is the uncross
execution ``ame_match_uncross`` inside ``ame_match``. This document explains
how the units are cut and constrained, how the paths between them are
budgeted, and what the gate-level checks show. The figures themselves are in
the README, each with the make target that measured it.

Layout units
------------

The units are listed in ``AME_PNR_UNITS`` of ``syn/config.mk``, and the parts
of the split units in ``AME_PARTS_ame_level_index``, ``AME_PARTS_ame_match``
and ``AME_PARTS_ame_match_uncross``. The remove queue of the level index is
laid out inside ``ame_level_entry``. ``ame_match_orders``,
``ame_match_command`` and ``ame_match_uncross`` are not parts themselves,
because their own parts are listed, so their logic counts with the glue.

A unit is built alone with its own default parameters and those named in
``AME_PARAMS_<unit>`` of ``syn/config.mk``. Every unit's defaults are the
values that the default build gives it, derived the way its parent derives
them (``ame_level_stream`` takes its pending keys and walk history from
``RemoveDepth``, as ``ame_level_index`` does), so no ``AME_PARAMS_`` is set.
``make unit-params`` (``syn/unit_params.py``) has slang elaborate the default
build with ``ame_top`` and every layout unit as further tops, with the
overrides as the flow passes them, and fails on any parameter of an instance
under ``ame_top`` that differs from the unit built alone, on a unit with no
instance, and on output it cannot read. ``make elab`` runs it, so CI does,
and ``make synth-unit``, ``make pnr`` and ``make sta-top`` run it before the
flow. ``make sta-top`` relies on it, because it drops the glue's parameter
overrides and times each unit by its model.

The logic placed directly in ``ame_top``, ``ame_level_index``,
``ame_match`` and ``ame_match_uncross`` around the laid-out parts is the
glue. In the level index it is one AND gate, which grants the level stream
its leaf read. In the book engine it is the muxes of ``ame_match``,
``ame_match_orders`` and ``ame_match_command`` that combine their parts'
outputs, and the early start of a new order's walk in ``ame_match_orders``
with its one flip-flop. ``ame_match_uncross`` only wires its two parts
together. ``make synth-glue`` synthesizes the glue with the parts as black
boxes and counts the parts' instances with it (9 cells in the level index,
732 in the book engine and 2 in ``ame_match_uncross``, its two parts). The
glue is not laid out.

Port budgets
------------

Every port of a unit has a minimum and a maximum delay against the 2,500 ps
clock. The maximum is the share of the period left to the neighbouring unit
and the wire, and the minimum is the neighbour's clock-to-output. Both are
taken from the clock pin of one of the unit's own standard-cell flip-flops, so
they follow the clock tree at each corner. The reference pin is never a
macro's, because a macro at the end of a long clock branch would charge its
insertion delay to every port.

Each unit closes hold against that reference, so every driver of its inputs
and every receiver of its outputs must be clocked at the same insertion delay
as its own flip-flops. Inside the block the neighbours are other units on the
same tree. The block's inputs go straight to ``ame_ingress``, ``ame_regs``,
``ame_sequencer``, ``ame_egress`` and ``ame_journal``, and its outputs come
straight from four of them, with no flip-flop of the glue on the way. It is
therefore an integration requirement of the block that the flip-flops that
drive its inputs and take its outputs are clocked at the units' clock
insertion delay: the clock reaches them when it reaches the units'
flip-flops. ``syn/constraint.sdc`` times the
ports of ``ame_top`` from ``io_clock``, a virtual clock of those external
flip-flops with the same period, with the same delays as a unit's ports.
Its latency is that insertion delay, which is zero in a synthesis of the
whole top with an ideal clock, and which ``make sta-top`` takes at each corner
from the units' timing models.

The reset synchronizer of ``ame_top`` sets a second integration requirement.
Its last flip-flop drives ``rst_ni`` of every unit through one inverter of
the glue, and each unit closed recovery and removal on ``rst_ni`` against
its own reference flip-flop, as it did for its data ports. A synchronizer
clocked at the root would release the reset before the clock edge reaches
the flip-flops at the end of a unit's tree. Both flip-flops of the
synchronizer must therefore be clocked at or after the latest clock
insertion delay of any unit at each corner, either from the tree at that
depth or from an earlier point with a delayed branch. A later clock only
costs recovery, and the recovery slack that ``make sta-top`` gives at the
latest insertion delay is how much later the synchronizer may still be
clocked.

.. list-table:: Port budgets in ``syn/constraint.sdc``
   :header-rows: 1

   * - Budget
     - Maximum delay
     - Used for
   * - default
     - 40 % of the period at each side
     - every port not named below
   * - ``registered_inputs``
     - 15 % of the period
     - an input that the neighbour drives from a flip-flop through a few
       gates, each listed with its source
   * - ``path_arrival``
     - the driver's measured delay to the port plus 100 ps of wire, or
       250 ps for the walked summary word
     - the ports of the order store answer path and the walked summary word,
       where 40 % at each side leaves too little for the logic between

For example, a signal that leaves ``ame_order_store`` 103.7 ps after the clock
has an input delay of 203.7 ps at ``ame_match_share``, and the store has the
other 2,296.3 ps as its output delay.

The walked summary word
~~~~~~~~~~~~~~~~~~~~~~~

``ame_level_summary`` selects the summary word of each walked side from its
array with the walk's pair register (``walk_summary_o``), and
``ame_level_stream`` searches it and sends the leaf key on to
``ame_level_leaf`` (``leaf_key_o``) in the same cycle. The stream's part took
527.9 ps in its first layout, more than the 500 ps that two 40 % budgets
leave, so the word gets a measured arrival instead: the summary's select,
558.2 ps in its netlist, and 250 ps for the wire and the select's growth in
layout, because a 128-way select spans the whole array. The stream keeps the
leaf's 40 % budget at ``leaf_key_o``, which leaves it 691.8 ps.

The store answer path
~~~~~~~~~~~~~~~~~~~~~

The order store's answer reaches the request register of the store channel in
``ame_match_share`` with no register on the way. It passes the channel's
capture select, and the sweep compares its handles and chooses the next read
from it. This is the link-following loop of a sweep. A register anywhere on it
would cost a cycle for every order followed, and so a cycle per fill, so the
loop keeps one crossing from register to register and gets its budgets from
measured delays instead.

.. list-table:: Measured budgets of the store answer path
   :header-rows: 1

   * - Boundary (driver to consumer)
     - Driver's delay (ps)
     - Input delay (ps)
     - Output delay (ps)
   * - ``ame_order_store`` ``rsp_o`` to share ``store_rsp_i``
     - 103.7
     - 203.7
     - 2,296.3
   * - ``ame_order_store`` ``rsp_valid_o`` to share ``store_rsp_valid_i``
     - 89.1
     - 189.1
     - 2,310.9
   * - ``ame_order_store`` ``rsp_o`` and ``rsp_valid_o`` to
       ``ame_match_unlink`` ``store_rsp_raw_i`` and ``store_rsp_valid_i``,
       which the bulk cancel engine takes without the capture select
     - 103.7 and 89.1
     - 203.7 and 189.1
     - the store's, above
   * - share ``store_rsp_o`` to sweep ``store_rsp_i``
     - 278.7, from its capture valid flag
     - 378.7
     - 2,121.3
   * - share ``store_got_o`` to sweep ``store_got_i``
     - 377.9, from its read pointer
     - 477.9
     - 2,022.1
   * - share ``store_pending_o`` to sweep ``store_pending_i``
     - 92.2
     - 192.2
     - 2,307.8
   * - ``ame_level_stream`` ``walk_o`` to sweep ``walk_i``
     - 551.3
     - 651.3
     - 1,848.7
   * - sweep ``store_req_o``, ``store_push_o`` and ``store_capture_o`` to the
       share's engine 0 request, push and capture
     - 1,752.4, of which 1,101.1 from ``walk_i``
     - 1,852.4
     - 647.6
   * - share ``store_push_o`` to ``ame_match_unlink`` ``store_push_i``
     - 1,927.8, of which 75.4 in the share
     - 2,027.8
     - 472.2

The order store, share and level stream delays were measured with
``syn/port_delays.tcl`` on the netlists of ``make synth-unit``, and the
sweep's on its routed layout, where they came out 60 to 172 ps longer than in
its netlist. The 100 ps wire margin at the outputs of the units measured on
their netlists must therefore also cover what their delays grow by in layout.
The sweep's self-trade groups come straight from the control unit's
``stp_group_q``, so they have the 15 % budget. The whole loop leaves 561.9 ps
at the share's request register.

Layout settings
---------------

.. list-table:: Settings of ``syn/config.mk`` beyond the stock flow
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``HOLD_SLACK_MARGIN``
     - 30 ps
     - hold is repaired on estimated wires, and the routed ``ame_ingress``
       missed fast-corner hold by 10.4 ps without a margin
   * - ``AME_DENSE_PIN_UNITS``
     - a pin on every track of M4 to M7
     - a unit cut out of the block has far more port bits for its area than a
       chip has pins, and ``ame_match_snapshot``'s 1,128 did not fit at two
       tracks apart around its die
   * - ``AME_CLOCK_PIN_UNITS``
     - ``clk_i`` alone on the bottom edge, 2 um from the corner, and no other
       pin within 1 to 3 um along that edge (``syn/clock_pin.tcl``)
     - with a pin on every track, ``ame_match_order`` and ``ame_match_cmd``
       routed ``clk_i`` with two M5 spacing violations against the pins
       beside it
   * - ``AME_MAX_BUFFER_PERCENT``
     - 50 % of the instances, 60 % in ``ame_level_leaf``
     - the resizer stops at 20 %, which ``ame_match_rest`` reached padding
       hundreds of output ports to the hold margin, and the leaf unit drives
       the data pins of eight macros straight from its ports
   * - utilisation of ``ame_match_share`` and ``ame_level_pool``
     - 30 %
     - the share overflowed the pin layers in global routing at 54 %, and two
       clock buffers found no place between the pool's 16 macros
   * - reset paths before placement
     - left out of the floorplan's repair (``syn/reset_paths.tcl``)
     - a unit's ``rst_ni`` gets its buffer tree only after global placement
   * - floorplan of ``ame_order_store``
     - a 451.8 by 369.6 um die with its macros and pins placed by hand
     - the unit is almost all macro area, and the placer spread its macros
       over a die about 540 um across
   * - clock tree of ``ame_order_store``
     - macro clusters of two, register clusters of ten within 30 um, and up
       to 80 % of a branch's sinks on one side
     - the stock clustering hung up to four macros on one buffer, and hung
       the response flops on branch points 130 um away

A unit of about 30,000 cells routes in an hour, and the largest take up to
11 GB while routing, so at most two or three layouts run at once on one
machine.

The order store floorplan
~~~~~~~~~~~~~~~~~~~~~~~~~

The order store holds 34 macros of 2,048 words by 39 bits: 16 for the body
RAM (eight rows of two columns), eight each for the next and prev links and
two for the ownership RAM. Together they cover 115,157 um2, and the logic
only about 3,600 um2 after clock tree synthesis in ``make pnr``, so we size the
die from the macros (72 % of it is cell area) and place them by hand
(``syn/order_store_macros.tcl``). A fakeram7_2048x39 is 20.33 um wide and
166.6 um tall and has every pin on one long edge, with ``rd_out`` in the 70 um
at one end, ``wd_in`` in the middle and the address, enables and ``clk`` at
the other end.

The macros stand in two tiers of 17 columns with a 30 um band for the logic
between them. The upper tier is upright and the lower tier is mirrored top to
bottom, so the read data of every macro comes out within 70 um of the band
and the clock pins are at the top and bottom of the die. Columns are paired
so that their pins face each other across an 8 um channel, and pairs stand
back to back 4 um apart, which is too narrow for any row. From left to right
the columns hold the body RAM (its first column above, its second below), the
ownership RAM, which feeds the summary flops in the middle of the band, and
the next links above the prev links. A mirrored macro sits 32 nm above a
multiple of the 48 nm M4 pitch so that its pins stay on the tracks.

The ports are placed on the left and right ends of the band
(``syn/order_store_pins.tcl``), the body fields on the left next to the body
RAM and the link fields and the rest on the right. The response flops follow
their pins to the ends of the band, which is where the clock tree is weakest.
``rsp_o`` leaves only 204 ps after the reference flop's clock, and the flop,
its inverter and the output buffer take about 160 ps of it in ``make pnr``,
so the response flops must get their clock within about 40 ps of the
reference. With the stock clustering the tree builder hung their clusters on
branch points up to 130 um away, because it keeps each branch's share of the
sinks balanced. Register clusters of ten within 30 um and an unbalance ratio
of 0.8 (``CTS_ARGS``) fix that, but the margin is small and moves by tens of
picoseconds with these settings, so a change to the band, the pins or the
clustering needs the response ports checked again. Each facing pair of macros gets its own clock
buffer, because a macro's clock pin loads 25 fF and the stock clustering hung
up to four macros as far as 333 um apart on one buffer.

Timing between units
--------------------

Every signal between two layout units is timed at both ports, but a path that
runs through a unit from port to port without a register must fit the period
as one chain across every unit that it crosses. A chain that cannot fit with
its wires is cut by a register, or its decision is made a cycle earlier from
registered state, and the cycle that a register costs is won back so that
every cycle target still holds. The link-following loop above is the one chain
that takes no register.

The order path's start
~~~~~~~~~~~~~~~~~~~~~~

The request control starts the order path in the cycle in which the front
stage is done, and the order path starts the replace engine in that same
cycle for a replace. Neither engine ends anything in its start cycle, but
their netlists had paths from the starts to the ends all the same. The
replace engine started a release only when it was not started, so its
``start_i`` reached ``released_o``, and the order path's last-price flag read
the filled flag that its start clears. Together they made one chain from the
front stage's ``done_o`` through ``ame_match_ctrl``, ``ame_match_order``,
``ame_match_replace`` and ``ame_match_order`` again into ``order_done_i`` of
``ame_match_ctrl``, which missed setup by 379.5 ps on the layouts (see the
status of sta-top below).

The replace engine now starts a release on ``release_i`` alone, because the
order path never raises it together with a start (``ReleaseWhenIdle``), and
the order path's last-price flag at an end reads the sweep's answer or the
registered flag. Neither start reaches an end any more, and no cycle changed.
The chain now stops at the replace engine's map request, which ends in the
share's map channel register.

.. list-table:: The chain from the front stage's ``done_o``, netlists of
   ``make synth-unit`` at WC with 100 ps per boundary
   :header-rows: 1

   * - Step
     - Before (ps)
     - After (ps)
   * - ``ame_match_front`` clock to ``done_o``
     - 445.3
     - 424.9
   * - ``ame_match_ctrl`` ``front_done_i`` to ``order_start_o``
     - 192.1
     - 192.1
   * - ``ame_match_order`` ``start_i`` to ``replace_start_o``
     - 176.1
     - 208.9
   * - ``ame_match_replace`` ``start_i`` to ``released_o``, now to ``map_req_o``
     - 126.6
     - 197.8
   * - ``ame_match_order`` ``replace_released_i`` to ``done_o``
     - 154.6
     - no path
   * - Setup at the end (``order_done_i`` of ``ame_match_ctrl``, now the
       share's map channel register)
     - 307.3
     - 158.3
   * - Wire margin
     - 500.0
     - 400.0
   * - Total
     - 1,902.0
     - 1,582.0

In the layouts the control unit took 772.2 ps from ``order_done_i`` to its
flip-flops, against 307.3 ps in its netlist, so the netlist sums above leave
more room than the layouts will.

The level channel's skid register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ame_level_entry`` takes a request only in a cycle in which neither the level
stream nor the level pipeline wants the leaf RAM, so its ``req_ready_o`` comes
late (212.2 ps from ``stream_leaf_req_i`` and 307.9 ps from ``search_due_i``
in its netlist). The share passed it on as ``lx_ready_o``, and from there it
reached the push decision of every engine. Three such chains missed setup in
the run of sta-top with netlist models described below.

The level channel of the share (``u_lx_chan``) now has a skid register behind
its request register. A push that finds the request register waiting goes to
the skid register, and the request register is loaded from it when the entry
takes its request, so requests still reach the level index in push order. The
channel is ready unless the skid register is full or the responses
outstanding would reach the channel's depth, both from flip-flops, so
``lx_ready_o`` leaves the share 318.0 ps after the clock and depends on no
input. A stall of the entry now shows to the engines one cycle later.

A ready channel no longer means that every earlier request has reached the
level index. The level stream holds a walk only for the level writes that the
entry has taken, so a walk must not be popped while a write it could miss is
still in the channel. ``lx_flushed_o`` gives the old meaning: the skid
register is empty, and the request register is empty or taken in this cycle.
The order path accepts an order, and the replace engine runs a replaced order
again, only with the channel flushed. The command engine starts an instrument
kill's walks and an uncross's price search only once the channel is idle, as
it already did for a snapshot. The front stage looks at a pushed request in
the skid register if that is full and in the request register otherwise, and
counts a create or remove of its opposite side in either register as held
when it reads the top of book.

.. list-table:: Chains through the level channel's ready, slow corner
   :header-rows: 1

   * - Chain after the share's ``lx_ready_o``
     - Before
     - After
   * - The uncross fill decision into ``pop_i`` of
       ``ame_match_uncross_heads``
     - -95.5 ps
     - at least +169.8 ps
   * - The sweep back to ``walk_ready_i`` of the level stream
     - -64.8 ps
     - at least +200.5 ps
   * - ``ame_match_unlink``, the share's grant and the front stage back to
       ``lx_push_i`` of ``ame_match_unlink``
     - -49.7 ps
     - at least +215.6 ps

The figures before are from that run. Each chain now starts at the share's
flip-flops, so it loses the driver's clock-to-output, two wires of 100 ps, the
entry's 307.5 ps or more and the share's pass of 75.8 ps, and gains the
share's 318.0 ps, at least 265.3 ps in all. The units after the share were not
synthesized again, because their RTL did not change.

The flushed flag still comes from the entry's ready, but it only reaches the
order path's start of the sweep and the rest, its accepted report and the
replace engine's run. The longest of these measured ends in the share's
output register: 307.9 ps in the entry, 119.4 ps in the share, 201.7 ps in
the order path to ``emit_o`` and 406.5 ps in the share to its register, with
three wires, 1,335.5 ps after the entry's input. The sweep's start from the
order path (142.4 ps) and from the replace engine's run (66.7 ps, then
129.9 ps in the order path) was not followed into the sweep.

Top-level timing from the units' models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block is laid out unit by unit, so no layout holds a path from one unit
to the next. We time those paths with ``make sta-top``, which reads the logic
that no unit holds (the glue of ``ame_top``, ``ame_book``, ``ame_match``,
``ame_match_uncross`` and ``ame_level_index``) together with a Liberty timing
model of every laid-out unit, and times the whole block in OpenSTA at the
slow (WC) and fast (BC) corners against ``syn/constraint.sdc``.

A unit's model is written from its routed database with the extracted
parasitics by OpenSTA's ``write_timing_model``. The flow's final step writes
it for every new layout (``syn/timing_model.tcl``, sourced from
``syn/pnr_corners.tcl``) as ``<unit>_WC.lib`` and ``<unit>_BC.lib`` in the
unit's results folder. The model has the clock-to-output delay of every
output, the setup and hold of every input against ``clk_i``, the arcs from
port to port, and the insertion delay of the unit's own clock tree in all of
these. The top times its clock as propagated with no tree of its own, so
every unit's ``clk_i`` sees the clock at the same time and each model keeps
its own insertion delay. An ideal clock would not do, because OpenSTA then
backs each model's insertion delay out of its arcs.

The glue's own flip-flops are leaves of the top-level tree, balanced with
the units' flip-flops, so each of their clock pins gets a latency at each
corner rather than the clock at the root. The two flip-flops of the reset
synchronizer get the latest clock tree path of the units on its output,
which is every unit, as the requirement above asks. Every other glue
flip-flop (the early start of ``ame_match_orders`` is the only one) gets the
middle of the clock tree paths of the units that drive it or that it
drives, as ``io_clock`` does for the ports. The recovery and removal
checks on every load of the synchronizer (each unit's ``rst_ni`` and the
asynchronous reset of the glue flip-flop) are timed from that clock at both
corners.

The block's ports are timed from ``io_clock``, whose latency ``make sta-top``
sets at each corner to the units' clock insertion delay, the integration
requirement of the port budgets above. A model gives its unit's earliest and
latest clock tree path from ``clk_i`` to a flip-flop
(``min_clock_tree_path`` and ``max_clock_tree_path`` arcs), and the latency
is the middle between the earliest and the latest of those of the units on
the nets of the block's data ports (``ame_ingress``, ``ame_regs``,
``ame_sequencer``, ``ame_egress`` and ``ame_journal``), so that it is as near
as one figure can be to the reference flip-flop of each. Each corner is timed
in turn with its own latency.

A unit laid out before the final step wrote models gets them with
``make timing-model AME_UNIT=<unit>``, which reads ``6_final.odb``,
``6_final.sdc`` and ``6_final.spef`` and gives the same models as the final
step. ``PNR_WORK`` lists the flow work folders to take layouts from (default
``$(BUILD)/orfs``), and the first that holds the unit is used. Models are
always written to this build's own results folder of the unit, so a work
folder of another clone is only read. The path of the database they were
written from goes beside them (``source``), and ``make sta-top`` takes them
only for that layout, because a unit laid out in two clones can have models
from one that are newer than the other's database.

A build machine keeps no work folder from one day to the next, and the 31
layouts take more than a day, so the models of every signed-off layout are
committed. ``make model-commit AME_UNIT=<unit>`` copies them from the layout
in ``PNR_WORK``, compressed with a fixed header time, into ``syn/models`` as
``<unit>_WC.lib.gz`` and ``<unit>_BC.lib.gz``, together with the stamp
``<unit>.stamp``. OpenSTA reads the compressed models directly. The stamp
names what the layout was made from. It is a SHA-256 over the hashes of
these inputs, each of which it lists with its own hash:

- every source and header that slang reads when it elaborates the unit alone
  as the flow does, which takes in the package, the RAM wrapper and the
  macro models,
- the unit's parameters (``AME_PARAMS_<unit>``) and the flow's defines,
- ``syn/config.mk``, every script of ``syn/`` that the flow's variables name
  for the unit or that those scripts source, and ``syn/constraint.sdc`` as
  it reaches the unit, which is the file without its comments and with each
  table keyed by unit name (``registered_inputs``, ``path_ports``) cut down
  to the unit's own entry, so that a port constraint of one unit leaves the
  other units' stamps alone,
- the flow's ``Makefile``, scripts and ASAP7 platform by content, and the
  versions of OpenROAD and Yosys.

``make pnr`` records the stamp of the tree in the unit's results folder
before the flow starts (``syn/model_stamp.py``), and ``make model-commit``
commits that one::

  make timing-model AME_UNIT=ame_order_map PNR_WORK=../layout/build/orfs
  make model-commit AME_UNIT=ame_order_map PNR_WORK=../layout/build/orfs
  make sta-top PNR_WORK="build/orfs ../layout/build/orfs"

A layout made before stamps were recorded has none, so ``MODEL_TREE`` must
name the tree it was made from, and the stamp is computed for that tree.

For each unit ``make sta-top`` takes, in this order, a layout in
``PNR_WORK`` with models written from it whose recorded stamp is that of the
tree, and the committed models whose stamp is that of the tree. A layout
whose recorded stamp differs, or that has none, is never taken, because it
may be of another tree.
A unit with none of these fails the run, which names the first input whose
hash differs from the committed stamp, or from the layout's when none is
committed. For example, a comment added to ``rtl/ame_level_best.sv`` gives::

  ame_level_best           no layout, committed models of a tree that differs in rtl/ame_level_best.sv

The glue netlist comes from ``make synth-glue AME_UNIT=ame_top``, which
synthesizes ``ame_top`` with every unit of ``AME_PNR_UNITS`` as a black box.
Its unit instances keep their plain module names, which match the cell names
of the models, but they carry parameter overrides, and OpenSTA's Verilog
reader stops on those (STA-0171). ``syn/sta_top.py`` removes them before the
run, because each model already holds the timing of its own parameters.

Every top-level net that touches a unit pin gets a wire margin of 100 ps
(``STA_WIRE_MARGIN``) from its driver to each load, the figure that the port
budgets use. A path from one unit through glue gates to another therefore
has two margins, one on each side of the glue. The margin applies to setup
only, because a longer wire helps hold. The glue cells are as synthesized,
with no wire beyond the margin.

The sta-top report
~~~~~~~~~~~~~~~~~~

The run prints the layout or the committed models that each unit was taken
from, the units timed from committed models, how many of the
block's data ports are timed from ``io_clock``, the ``io_clock`` latency at
each corner with the units it was taken from, the worst hold slack from the
block's inputs and to its outputs at each corner, the synchronizer's clock
latency with the worst recovery and removal slack of its loads and how many
of them were timed, the clock latency of every other glue flip-flop, the
worst setup and hold slack at each corner, three named paths and the ten
worst setup paths that start or end in a unit, each with the units it
passes. The report is written
to ``$(BUILD)/sta_top/sta_top.rpt`` and the OpenSTA log beside it. The
port delays are read back from the SDC as OpenSTA writes it
(``$(BUILD)/sta_top/top_ports.sdc``).

.. list-table::
   :header-rows: 1

   * - Name
     - Path
   * - ``level_walk``
     - From the level stream's request register through the sweep's pop
       (``walk_ready_o``) and the share back to the stream's
       ``walk_ready_i``, which reaches the walk limit (``limit_q``)
   * - ``port_enabled``
     - The worst path through the sequencer's ``port_enabled_o``, which
       carries the ingress heads on to the register file
   * - ``link_loop``
     - From the order store's clock through the share's capture select
       (``store_rsp_o``) and the sweep's next read (``store_req_o``) to the
       share's request register (``path_store_req_i``)

The target fails on negative slack at either corner, on a named path that
could not be timed, on a unit without models taken as above, on a pin of
the glue that a model lacks or a model input that the glue leaves open
(both a layout of other RTL), on a report line it cannot read, and on the block's ports: a
data port whose minimum or maximum delay is not from ``io_clock``, a unit
on the ports without a model or clock tree to take the latency from, and
hold from the block's inputs or to its outputs that could not be timed. It
also fails when no synchronizer is found on ``rst_ni``, when a load of the
synchronizer has no recovery or no removal check timed at either corner,
and when a unit on the reset or next to another glue flip-flop has no model
or clock tree to take the latency from. A
unit without a model is linked as a black box, whose pins OpenSTA cannot
time, so every path into or out of it is missing from the figures until its
model exists.

Status of sta-top
~~~~~~~~~~~~~~~~~

``make sta-top`` still fails, because not every unit has a layout or
committed models of this tree. The figures below come from its script run by
hand, outside the target, on the tree before the order path's start and the
level channel's skid register above, on the 17 units laid out on that tree,
with their models: ``ame_regs``, ``ame_ingress``, ``ame_session``, ``ame_egress``,
``ame_journal``, ``ame_level_pool``, ``ame_level_summary``,
``ame_level_best``, ``ame_level_entry``, ``ame_level_pipeline``,
``ame_match_front``, ``ame_match_cmd``, ``ame_match_ctrl``,
``ame_match_order``, ``ame_match_replace``, ``ame_match_rest`` and
``ame_match_snapshot``. The
other 14 units are black boxes, so none of the named paths could be timed.
``ame_match_unlink`` is among them, because its layout on this tree stopped
in detailed routing. All 1,502 data ports of ``ame_top`` are timed from
``io_clock``, and 7,216 net arcs got the wire margin.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Worst setup slack
     - -379.5 ps
     - +46.3 ps
   * - Worst hold slack
     - -108.1 ps
     - -56.2 ps
   * - Synchronizer clock latency (``ame_level_pool``)
     - 629.5 ps
     - 565.0 ps
   * - Worst removal slack (``rst_ni`` of ``ame_level_pool``)
     - +487.3 ps
     - +422.8 ps
   * - Worst recovery slack (``rst_ni`` of ``ame_regs``)
     - +1,059.4 ps
     - +1,512.6 ps

Every load of the reset synchronizer that has a model (32 of its 46) meets
recovery and removal, which leaves the synchronizer's clock about 1,000 ps
of room beyond the pool's latest flip-flop.

One chain missed setup in that run. It ran from the front stage's ``done_o``
through the control unit's start of the order, the order unit, the replace
unit and the order unit again to ``order_done_i`` of ``ame_match_ctrl``, which
then needs 772.2 ps (WC) of its own logic before its flip-flops. That path no
longer exists (see the order path's start above). The layouts of
``ame_match_front``, ``ame_match_order``, ``ame_match_replace`` and
``ame_match_cmd`` in the run are of their RTL before that change and the
level channel's skid register, so the figures of this section are of the
earlier RTL.

.. list-table::
   :header-rows: 1

   * - Step
     - WC
     - BC
   * - ``ame_match_front`` clock to ``done_o``
     - 637.6 ps
     - 723.1 ps
   * - ``ame_match_ctrl`` ``front_done_i`` to ``order_start_o``
     - 291.8 ps
     - 222.6 ps
   * - ``ame_match_order`` ``start_i`` to ``replace_start_o``
     - 230.6 ps
     - 258.1 ps
   * - ``ame_match_replace`` ``start_i`` to ``released_o``
     - 209.9 ps
     - 217.9 ps
   * - ``ame_match_order`` ``replace_released_i`` to ``done_o``
     - 237.5 ps
     - 187.1 ps
   * - Wire margin, four boundaries
     - 400.0 ps
     - 400.0 ps
   * - Setup of ``ame_match_ctrl`` at ``order_done_i``
     - 772.2 ps
     - 345.0 ps
   * - Slack
     - -379.5 ps
     - +46.3 ps

The same chain back to the front stage's ``last_valid_i`` meets setup with
+272.7 ps (WC), and the next worst path runs from ``ame_match_front``
through ``ame_level_summary`` back to the front's ``tob_slot_i`` with
+345.4 ps (WC).

Every hold miss is on a block input. Only four of the five units on the
block's ports have layouts (``ame_sequencer`` has none yet), so
``io_clock`` gets no latency and stays at the root, and inputs of
``ame_regs``, ``ame_ingress``, ``ame_egress`` and ``ame_journal`` miss hold
against those units' trees (``pwdata_i[27]`` of ``ame_regs`` by 108.1 ps at
WC and 56.2 ps at BC). With the latency taken from those four units alone
(176.0 ps at WC, 103.0 ps at BC) every path of the run meets
hold, the worst being +33.3 ps (WC) from ``ame_level_pipeline`` through
``ame_level_entry`` to ``level_i`` of ``ame_level_pool``.

The pool's tree also sits 230 to 510 ps later than those of its
neighbours at the slow corner. With every unit's ``clk_i`` clocked at once,
that skew helps the paths into the pool and costs the paths out of it, and
both still meet setup with more than 600 ps to spare.

With models from the synthesized netlists of ``ame_match_share``,
``ame_match_sweep``, ``ame_level_stream``, ``ame_order_store``,
``ame_match_uncross_fill`` and ``ame_match_uncross_heads`` (no wires and no
clock tree in those six) added to the layouts, three chains missed setup at
the slow corner. All three pass the level channel's ready, which
``ame_level_entry`` forms from the requests of the level stream
(``stream_leaf_req_i``) and the level pipeline (``search_due_i``) and the
share passes on as ``lx_ready_o``. The entry unit takes 307.5 to 410.8 ps
from those inputs to ``req_ready_o``.

.. list-table::
   :header-rows: 1

   * - Chain after the share's ``lx_ready_o``
     - Slack (WC)
   * - The fill decision (``lx_ready_i`` to ``head_pop_o``, 358.3 ps) into
       the registers of ``ame_match_uncross_heads`` (``pop_i``, 856.4 ps of
       setup)
     - -95.5 ps
   * - The sweep (``lx_ready_i`` to ``walk_ready_o``, 353.8 ps) and the share
       back to ``walk_ready_i`` of the level stream, from the pipeline's
       request (from the stream's own request, the named path
       ``level_walk``, -62.9 ps)
     - -64.8 ps
   * - ``ame_match_unlink`` (``lx_ready_i`` to ``lx_push_o``), the share's
       grant, ``ame_match_front`` (``lx_grant_i`` to ``lx_push_o``) and the
       share again to ``lx_push_i`` of ``ame_match_unlink``
     - -49.7 ps

The share's skid register has since taken the entry's ready out of all three
(see the level channel's skid register above). In the same run ``link_loop``
met setup with +683.3 ps (WC) and +741.7 ps (BC). The reset net's slack in that run means nothing, because a
synthesized netlist has no buffer tree behind its ``rst_ni``.

In a trial run with models written from the synthesized netlists of the
level stream, sweep, share, order store, register file and sequencer (no
wires and no clock tree, so their slacks mean nothing), all three named
paths were found. ``level_walk`` passed the stream, the sweep and the share,
``link_loop`` the order store, the share, the sweep and the share again,
and ``port_enabled`` the sequencer and the register file.

The sweep's end decision
~~~~~~~~~~~~~~~~~~~~~~~~

The sweep's response to the order unit was once formed from the same store
answer as its next request. From the share's capture register through the
sweep, the order unit's end decision and into the registers of
``ame_match_ctrl`` that took 2,668.7 ps before any wire, and the same
``done_o`` stopped the level stream's walk, so no split of the period could
meet it. The sweep now decides its end from registered state: the remaining
quantity, a level emptied by the last record, and the lookahead's news that no
level follows. It forms ``rsp_o`` from registers and the record going out,
and gives the order unit a separate done for an order filled whole
(``done_filled_o``), which depends only on its state and the readiness of the
channels. The order unit's ``done_o``, ``kick_o`` and the last outcome flags
follow that signal alone, and the sweep's other ends move only the order
unit's registers. The remaining quantity and last fill price of the answer
are therefore registered inputs of ``ame_match_order``. No cycle figure
changed.

Summed with ``syn/port_delays.tcl`` on the netlists of ``make synth-unit``
and 100 ps per wire, the chain into the control unit's registers is now
1,158.2 ps (1,644.2 ps with the control unit's delay from its earlier
layout), and the walk-stop branch 1,209.3 ps. The longest new chain ends in
the order unit's registers, 1,561.0 ps from the share's capture register.

The top-of-book read
~~~~~~~~~~~~~~~~~~~~

The top-of-book read of ``ame_level_summary`` (``tob_instr_i`` and
``tob_side_i`` to ``tob_valid_o`` and ``tob_slot_o``) is a
128-way selection from port to port, because the match engine gives the
instrument and side in the cycle in which it uses the answer. The match engine
drives both from its held messages through the opposite-side inversion and the
front's select, so they have the 15 % budget of registered inputs. A select
registered in the summary unit would need the match engine to give the
instrument side one cycle ahead.

The per-pair arrays of the level index (summary bits, top of book and window
start) are read inside ``ame_level_summary``, so that they need no ports of
``ame_level_pipeline``. The reads for the request in the RAM-data stage are
registered there as the results that the decide stage uses, and the summaries
of the walked sides are read through copies of the stream's pair registers, so
these reads start from a register.

The best-level search
~~~~~~~~~~~~~~~~~~~~~

A remove takes away the best level of its side when the summary marks no
better word and its own leaf word holds no better slot. ``ame_level_summary``
works out the first half, and the best worse word, for the request in the
RAM-data stage and registers both, and ``ame_level_pipeline`` the second half
in the decide stage from its registered leaf word. The search in
``ame_level_best`` loads its first stage from these, reads the leaf RAM from
that stage's registers and encodes the word in a stage of its own, so the top
of book is written from registers. The entry must keep the leaf RAM free for
the search's read, and ``ame_level_pipeline`` tells it a cycle ahead from
registers alone (``search_due_o``), so ``ame_level_entry`` reads no top of
book. Its request input comes from the head register of the match engine's
level channel and has the 15 % budget.

The level stream's hold
~~~~~~~~~~~~~~~~~~~~~~~

A walk of ``ame_level_stream`` holds ``walk_valid_o`` low while a create or
remove of a level ahead of its resume point is on its way: in either of the
two stages after the level index's entry or among the 16 queued removes, 18
keys in all. Compared at the ports, those keys took 787.2 ps to
``walk_valid_o`` against the 500 ps between the two port budgets, so the hold
is a flip-flop worked out a cycle ahead. The requests pending in the next
cycle are those pending now, less the one in the decide stage, and the request
the index takes now (``accept_i``, ``accept_op_i`` and ``accept_key_i``), so
each walk compares those keys against both resume points that the next cycle
can have, the one it keeps and the level popped now, and the consumer's pop
only selects one. A walk that starts has nothing queued in the next cycle, so
its hold counts from the cycle after. ``walk_valid_o`` then comes from
flip-flops, and the pending keys end at the hold register. An assertion checks
the hold against the pending keys in every simulation.

The sequencer's port view
~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer's ``port_enabled_o`` is a combinational path from
``head_valid_i``, because a port's death and a ``PORT_ENABLE`` write in the
same cycle must show in the view at once. A ``keep`` attribute makes
``head_valid_i`` pick the view in the last gate. Without it synthesis folds the
head into earlier gates, and the path missed by up to 77 ps.

The uncross units
~~~~~~~~~~~~~~~~~

The uncross execution is laid out as two units. ``ame_match_uncross_heads``
holds the head units of both sides and the store port that their reads share
with the fill's requests. ``ame_match_uncross_fill`` holds the rest: the
uncross state, the levels of both sides, the fill decision and the issue
unit. The issue unit stays with the registers of the decided fill, because
its subtracts miss the budget from port to port on their own, while from
those registers to the head units' inputs they have most of the period.

Nearly every signal between the two units starts at a register. The head
units show each head from their entry registers, and the fill unit passes
the levels of both sides from its level registers, so these inputs have the
15 % budget of registered inputs (``registered_inputs`` in
``syn/constraint.sdc``). The head units need them early, because the read
that their store port sends in a cycle is chosen from the levels. Four
details keep the crossings short:

* The write-back flag (``flush_q``) is a register of the fill unit, worked
  out a cycle ahead from the next state of the uncross and of the issue
  unit. Decoded from the issue unit's registers, it reached the store port
  of the head units too late.
* The fill unit gives the head units the working tail of each current level,
  with a posted refresh to the tail already in it, so the head units see one
  select after a register rather than the select's inputs.
* The head units compare the walk's price with the uncross price themselves,
  so the walk goes to both units directly. The fill unit keeps its own
  compare for its level registers.
* The fill unit tells the head units whether a level moves on when its head
  leaves (``moves_on_o``), and each head unit combines that with its pop.
  The channel readies reach the fill decision late in the cycle, and a
  combined move would have passed the wide select of the fill unit's level
  registers on its way out.

The decision still reaches the head units' registers through the channel
readies (``store_ready_i``, ``map_ready_i``, ``lx_ready_i`` and
``out_free_i``), so that chain runs from ``ame_match_share`` through both
uncross units with a wire at each boundary. Each unit meets its own budget
for it, and ``make sta-top`` times the whole chain.

.. list-table:: The uncross units after ``make synth-unit``
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack
   * - ``ame_match_uncross_fill``
     - 15,460
     - +145.5 ps
   * - ``ame_match_uncross_heads``
     - 36,601
     - +191.7 ps

Gate-level checks
-----------------

Both checks run on the default netlist of ``make synth`` with the ASAP7 RVT
cell models of the platform and the fakeram models in ``rtl/fakeram``. Icarus
ignores the cells' path delays, so both runs are zero-delay and say nothing of
timing.

The reset check (``make netlist-reset``) starts every flip-flop and every RAM
word unknown, holds the inputs at zero, resets for 8 cycles and then reads
``STATUS`` over APB every 64 cycles until ``init_done`` is set, and 200 cycles
more. From the second cycle of reset it checks ``in*_tready_o``, every
``tvalid`` and ``tlast``, ``apb_pready_o`` and ``apb_pslverr_o`` for unknown
values, and in reset and the first cycle after it that ``tready``, ``tvalid``
and ``tlast`` are low. It leaves ``tdata``, ``tkeep`` and ``prdata``
unchecked.

The random test (``make netlist-test``) runs ``RandomTest`` with 20 messages
per port against the model, and starts the way the RTL tests do. The macro
models start from random contents (``AME_RAM_RANDOM_INIT``), and
``dv/netlist/random_start.py`` writes a module that forces a random value,
drawn from the test's seed, onto the output of every flip-flop without an
asynchronous reset for the first 6 ns of reset and then releases it. A
flip-flop that holds its value takes the forced value in through its own
feedback, so it keeps it after the release.

Started with those flip-flops unknown (``NETLIST_START=unknown``), the random
test stops on an unknown ``tvalid``. The first control state to go unknown is
the sweep's remaining quantity, which has no reset and has not been written
when the first aggressor starts. Each unknown bit comes out of an ``AO21x1``
or ``AO22x1`` whose two product inputs carry the same register bit in opposite
senses, which is 0 for either value of the bit while the cell model gives X.
Evaluated with random values for their 114 unknown register bits 300 times,
all seven bits came out 0 every time. This is the usual pessimism of
gate-level unknowns over reconvergent logic, not a dependence of the design on
an unwritten value, so ``make netlist-test`` starts those flip-flops from
random values.

The monitors of the output streams stamp their frames in simulator steps,
which the testbench converts to cycles. A step is 1 ps in Verilator and 10 ps
in the Icarus build.

Register arrays of 256 bits or more
-----------------------------------

Every array of 256 bits or more that stays in flip-flops, with its reason.
Arrays under the RAM wrapper's threshold of 4,096 bits would be built from
flip-flops by the wrapper anyway, so moving them saves no area. The instrument
settings (64 x 173 bits) are in one ``fakeram7_64x256``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Bits
     - Why in flip-flops
   * - ame_trading_ctrl
     - last trade price, 64 x 32
     - 2,048
     - written by trades while commands use the RAM port
   * - ame_trading_ctrl
     - interruption marks, 64 x 9
     - 576
     - every counted tick compares all of them
   * - ame_trading_ctrl
     - interruption lengths, 64 x 8
     - 512
     - read at a band breach in the cycle the state is written
   * - ame_sequencer
     - join stamps, 8 x 64
     - 512
     - each ingress port compares its own with every message
   * - ame_seq_event_queue
     - event FIFO, 16 x 144
     - 2,304
     - its head is compared every cycle
   * - ame_session
     - windows, configuration and expected numbers
     - 1,280
     - read at two stages in one cycle
   * - ame_regs
     - session configuration and counters, command FIFO 8 x 88
     - 768 and 704
     - read by every port at once, counters move in parallel
   * - ame_order_store
     - ownership summary, 8 x 256
     - 2,048
     - a whole word is searched in one cycle
   * - ame_order_map
     - stash keys, 8 x 35
     - 280
     - searched in parallel
   * - ame_level_index
     - top of book, 128 x 10
     - 1,280
     - read by two engines and written in one cycle
   * - ame_level_index
     - leaf summaries
     - 1,024
     - two entries read at once
   * - ame_level_index
     - directory stash, stream queues, remove queue
     - 480, 1,296 and 448
     - searched or read in parallel
   * - ame_report
     - release queue positions and market data queue
     - under 4,096
     - every entry compared every cycle

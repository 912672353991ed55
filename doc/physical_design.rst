Physical design
===============

Top-level timing from the units' models
---------------------------------------

The block is laid out unit by unit, so no layout holds a path from one unit
to the next. We time those paths with ``make sta-top``, which reads the logic
that no unit holds (the glue of ``ame_top``, ``ame_book``, ``ame_match`` and
``ame_level_index``) together with a Liberty timing model of every laid-out
unit, and times the whole block in OpenSTA at the slow (WC) and fast (BC)
corners against ``syn/constraint.sdc``.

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
backs each model's insertion delay out of its arcs. The few flip-flops of
the glue (the reset synchronizer among them) sit at the clock root, about
one unit tree earlier than the units' flops, which is pessimistic for hold
from them and optimistic for setup from them.

A unit laid out before the final step wrote models gets them with
``make timing-model AME_UNIT=<unit>``, which reads ``6_final.odb``,
``6_final.sdc`` and ``6_final.spef`` and gives the same models as the final
step. ``PNR_WORK`` lists the flow work folders to take layouts from (default
``$(BUILD)/orfs``), and the first that holds the unit is used. Models are
always written to this build's own results folder of the unit, so a work
folder of another clone is only read::

  make timing-model AME_UNIT=ame_order_map PNR_WORK=../layout/build/orfs
  make sta-top PNR_WORK="build/orfs ../layout/build/orfs"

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

Report
------

The run prints the layout that each unit was taken from, the worst setup
and hold slack at each corner, three named paths and the ten worst setup
paths that start or end in a unit, each with the units it passes. The
report is written to ``$(BUILD)/sta_top/sta_top.rpt`` and the OpenSTA log
beside it.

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
could not be timed, on a unit without a layout, on a layout without models
as new as its database, on a pin of the glue that a model lacks (a layout
of other RTL), and on a report line it cannot read. A unit without
a model is linked as a black box, whose pins OpenSTA cannot time, so every
path into or out of it is missing from the figures until its model exists.

Status
------

``make sta-top`` was brought up on four small units laid out for it, whose
boundaries with each other are timed. The other 26 units of
``AME_PNR_UNITS`` had no layout with models, so the run fails on them and
none of the named paths has been timed on layouts yet.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Worst setup slack
     - +1,255.9 ps
     - +1,444.5 ps
   * - Worst hold slack
     - +16.9 ps
     - -14.2 ps
   * - Worst setup path across units
     - ``ame_level_pipeline`` to ``ame_level_leaf`` ``write_i``
     - ``ame_level_leaf`` to ``ame_level_best`` ``leaf_rdata_i``

The units were ``ame_level_best``, ``ame_level_leaf``,
``ame_level_pipeline`` and ``ame_match_snapshot``, and 407 net arcs got the
wire margin. The hold miss at the fast corner is the reset synchronizer,
which launches from the clock root, against ``ame_level_leaf``'s
``rst_ni``, whose hold check carries that unit's clock tree (73.1 ps
required against 58.9 ps of arrival). Each unit's own layout assumed that
its neighbours share its clock tree, so the top must place the
synchronizer's flip-flops on the tree at the units' insertion delay, or pad
the reset net.

In a trial run with models written from the synthesized netlists of the
level stream, sweep, share, order store, register file and sequencer (no
wires and no clock tree, so their slacks mean nothing), all three named
paths were found. ``level_walk`` passed the stream, the sweep and the share,
``link_loop`` the order store, the share, the sweep and the share again,
and ``port_enabled`` the sequencer and the register file.

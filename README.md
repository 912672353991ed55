# Arberth-ME

Arberth-ME is an exchange matching engine IP block in SystemVerilog. Eight
gateways send order messages stamped at the wire, a fair sequencer merges them
into one timestamp order, and a single time-multiplexed book engine matches
them for 64 instruments in price-time priority, with 16,384 resting orders in
shared SRAM. Execution reports, market data and a journal leave on their own
AXI4-Stream ports, each stream sequenced. The block runs on one 400 MHz clock
and targets ASAP7 with SRAM macros.

```
                 +-----------+     +---------+     +--------------------------+     +--------+    +--> egress x8 (reports)
 ingress x8 ---->| ingress   |---->|sequencer|---->| session | book engine    |---->| report |----+--> market data
 (AXI4-Stream)   | x8        |     | merge,  |     | checks  | map, store,    |     |        |    +--> journal
                 +-----------+     | seq no. |     |         | index, match,  |     +--------+
 APB4 --> regs --- commands ------>|         |     |         | trading ctrl   |
 time_i ---------------------------+---------+     +--------------------------+
```

The interface, message layouts, registers and rules are specified in
`doc/interface.rst`. The design review findings and the tests that cover them
are in `doc/design_review.rst`. Software sees the block through
`sw/ame_regs.h`.

## Features in this release

- Eight order-entry ports with framing checks, a 64-message buffer each and
  message-granular credit.
- Fair sequencing on wire timestamps with watermarks, heartbeats, rotating
  tie priority, port join, leave and death, timer ticks (at least 1,024 ns
  apart) and a gap-free 64-bit global sequence number.
- Session checks: enable, kill switch, sequence numbers, throttle, static
  fields.
- 64 instruments with states (closed, pre-open, continuous, halted,
  volatility interruption), tick size, static and dynamic bands, maximum
  quantity, windows and recentering, halts that remember the phase they
  interrupted, the instrument kill switch, and a global halt on a journal
  stall.
- Limit, market, IOC, FOK and post-only orders, cancel-replace, icebergs with
  refresh to the tail, self-trade prevention with its three actions, cancels
  and mass cancels, cancel on disconnect, and an unconditional mass cancel
  when a session is shut as a slow consumer.
- A dynamic band breach starts a volatility interruption that ends on a timer
  tick count.
- Depth snapshots on timer ticks, one instrument per tick in round robin,
  with the depth carried in the sequenced tick.
- Order-ID map (cuckoo hash with stash), order store with free list and
  ownership bitmaps, price-level index with two-level bitmaps, level
  directory, level pool and a two-walk level stream that keeps prepared
  levels ahead of the sweep, all at full size.
- A book engine front stage that runs the lookups and entry checks of a new
  order while the order ahead of it sweeps or rests, on the same instrument
  too, and keeps its results exact by watching the level changes, last trade
  price and interruption of the order ahead.
- The auction uncross: the price search (`ame_auction`) and the execution
  (`ame_match_uncross`), which fills the best bid head against the best ask
  head at the uncross price, with a prefetched next order per side. An
  uncross publishes its level messages and one auction message, and no trade
  message per fill.
- A sweep lookahead that keeps two orders read ahead on each capture slot,
  with iceberg extensions read behind their main records and refreshed
  icebergs kept in registers.
- Level removes taken back to back through a queue in the level index.
- Bulk cancels (mass cancel, session kill, instrument kill) in their own
  engine, which reads the owned handles back to back and cancels one order
  every 4 cycles.
- Instrument settings in RAM, and volatility interruptions that end on a
  stored tick number.
- Execution reports, market data (levels, trades, states, snapshots) and the
  journal, with per-port 256-entry egress queues and high-water disconnect.
  A report or market data message leaves only after the journal port has
  taken the record of its outcome, so no client or subscriber ever holds an
  outcome that the journal lacks, also across a reset.
- A trade record of the journal carries the cancel of the aggressor's
  remainder that follows it, so a limit order with one fill needs 14 journal
  beats.
- APB4 register file with counters and a sequenced command queue.
- Build options for the auction, icebergs, self-trade prevention and
  snapshots, each removing its hardware by generate blocks. The build with
  all four removed answers every message, command and setting that needs
  them by the rules of the interface specification (Build options).

Every message type and command of the specification is built, and no message
is rejected with `NOT_SUPPORTED`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with SymbiYosys, cocotb 2.1,
pyuvm, cocotbext-axi and cocotbext-apb. `make venv` installs the Python
packages into `.venv`. The test command, which CI runs through `.ci/run`, is:

```
make lint elab test formal coverage mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default build (`rtl/ame_default.f`) and on the build with all four options removed (`rtl/ame_reduced.f`), each with the behavioural and the macro branch of the RAM wrapper |
| `elab` | Yosys reads both builds and fails on any latch, loop, undriven or multiply driven net |
| `test` | the unit testbenches in `dv/unit`, the reference model's own tests in `dv/model` and the top-level suite in `dv/top`, on fixed seeds, with assertions on and random initial state |
| `formal` | bounded proofs in SymbiYosys of the sequencer's release order, the free list, the level lists under a harness that replays the engines' requests, and the level lists under the rest, unlink and sweep engines themselves (`formal/`) |
| `coverage` | the same suite with line, branch and cover-point coverage, gated at 90 % (`dv/coverage_report.py`, waivers with reasons in `dv/coverage_waivers.txt`) |
| `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test |
| `synth` | synthesis of both builds in the OpenROAD flow on ASAP7 (`syn/config.mk`), their cells and storage, the cells of each unit, and setup timing of the default netlist |
| `synth-unit` | the flow's synthesis step on one layout unit (`AME_UNIT=`), in the variant that `make pnr` continues from, its cells and its setup timing at the unit's ports, outside CI |
| `synth-glue` | the synthesis of the logic placed directly in `ame_level_index` or `ame_match` (`AME_UNIT=`), with their laid-out parts as black boxes, and its cells, outside CI |
| `pnr` | the stock OpenROAD flow to layout, unit by unit (`AME_UNIT=` one unit), outside CI |
| `pnr-report` | one table of every laid-out unit from the flow's reports (`syn/pnr_report.py`), failing on a missing report or unit |
| `netlist-reset` | the synthesized default netlist in Icarus from unknown values, checking that every control output is known through reset and the initialisation pass, outside CI |
| `netlist-test` | a short `RandomTest` on the synthesized default netlist with the cell models, in Icarus, with the flip-flops without a reset started from random values (`NETLIST_START=unknown` to leave them unknown, `NETLIST_SIM=verilator` for Verilator), outside CI |

The test plan is in `doc/test_plan.rst`.

## Measured results

Every figure below names the target that measured it. The cycle figures come
from the rate tests in `dv/top` (`PerfTest`, `OneLevelRateTest`,
`RefreshFillTest`, `IcebergLevelRateTest`, `LongIcebergLevelRateTest`,
`IocRateTest`, `MessageRateTest`, `BulkCancelRateTest`,
`FullSessionBulkRateTest`), which `make test` runs with every output port
always ready. `PerfTest` also writes its figures to `build/PerfTest/perf.txt`.
The FOK, snapshot and report figures are read from the logs of their tests
(`build/sim/top_default_tb_top_spec` and `build/sim/top_default_tb_top_spec2`),
which check the bounds of the specification. Synthesis
figures are from `make synth` (the flow's synthesis step on ASAP7 with the
fakeram macros as black boxes) and the storage report that it runs.

| Figure | Target | Measured | Target met | Measured by |
|---|---|---|---|---|
| Cycles per message at the sequencer output, limit orders with at most one fill, spread over instruments | at most 16 | 12.18 | yes | `make test` (`PerfTest`) |
| Cycles per message, limit orders with at most one fill, every port on one instrument and one price | at most 16 | 11.99 | yes | `make test` (`OneLevelRateTest`) |
| Cycles per message, limit IOC orders with one fill that empties its level and a remainder, spread over instruments | at most 16 | 16.00 | yes | `make test` (`IocRateTest`) |
| Cycles per message, limit IOC orders filled whole on one level | at most 16 | 14.00 | yes | `make test` (`IocRateTest`) |
| Cycles per message, post-only orders, spread and on one level | at most 16 | 10.00 and 10.00 | yes | `make test` (`MessageRateTest`) |
| Cycles per message, cancels and cancel-replaces | none | 15.00 and 38.00 | | `make test` (`MessageRateTest`) |
| Cycles between further fills, one order per level across the whole 512-tick window | at most 4 | 4 (mean 4.00) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, 16 levels of 4 orders | at most 4 | 4 (mean 3.94 at the book, 4.00 at the journal) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, levels with gaps in every leaf word | at most 4 | 4 (mean 4.00) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, an iceberg refreshing in the middle of a sweep | at most 4 | 4 (mean 3.82 at the book) | yes | `make test` (`RefreshFillTest`, `dv/unit/book` `iceberg_refresh`) |
| Cycles between further fills, a level alternating plain orders and refreshing icebergs | at most 4 | 5 on six pairs (mean 4.43 at the book, 4.39 at the journal), 7 on twenty pairs | no | `make test` (`IcebergLevelRateTest`, `LongIcebergLevelRateTest`, `dv/unit/book` `alternating_refresh`, known failing) |
| Cycles from sequencer release to the first report beat, one level crossed | at most 48 | 28 | yes | `make test` (`PerfTest`) |
| Cycles that a killed FOK holds the sequence beyond a limit IOC that does not cross, 40 levels, no STP group | at most 176 (16 and 4 a level) | 54 | yes | `make test` (`FokPassTimeTest`) |
| The same, one level of 24 orders with 6 icebergs, with an STP group | at most 124 (16, 4 an order and 2 an iceberg) | 90 | yes | `make test` (`FokPassTimeTest`) |
| Cycles that a snapshot of depth 32 holds the sequence beyond an empty snapshot | at most 256 (8 per level of depth) | 82 | yes | `make test` (`SnapshotTimeTest`) |
| Cycles from the journal port taking a record to the first beat of its report, 575 reports under load | the release bound (6 cycles for the oldest entry, then 1 for each behind it) | 5 for every report | yes | `make test` (`ReportLatencyTest`) |
| Cycles between uncross fills in the engine, by book shape (below) | at most 4 | 3 to 9 | no | `make test` (`dv/unit/book` `test_uncross_fill_rate`, known failing) |
| Uncross of a book crossed on all 512 ticks on both sides, command to first fill | at most 1,744 (the specification's search bound of 1,724 and 20 cycles to the first fill) | 1,718 | yes | `make test` (`dv/unit/book` `whole_window`) |
| Bulk cancels, cycles per cancelled order (mass cancel, filtered mass cancel, session kill, instrument kill) | at most 4 | 4.00 for each, worst gap 4 | yes | `make test` (`BulkCancelRateTest`) |
| Bulk cancels on sessions of more than 1,000 orders in a dense run of handles, cycles per cancelled order | at most 4 | 4.00 for each, worst gap 4 (both mass cancels, instrument kill) and 6 (session kill) | yes | `make test` (`FullSessionBulkRateTest`) |
| Bulk cancels, cycles per order skipped by a filtered mass cancel | at most 2 | 1.75, and 2.40 with one order in each ownership word | yes, no with one order a word | `make test` (`BulkCancelRateTest`, and `dv/unit/book` `test_bulk_pace` for one order a word) |
| Storage of the state that sizes a partition | at most 3 Mbit | 3,075,081 bits (2.933 Mbit) | yes | `make synth` |
| Message buffers (ingress, egress, output FIFOs) | | 573,670 bits (0.547 Mbit) | | `make synth` |
| All memory bits | | 3,648,848 bits (3.480 Mbit) | | `make synth` |
| Flip-flops, cells, macros and area, default build | | 64,877 flip-flops, 415,415 cells with 112 macros, 311,268 um2 | | `make synth` |
| Worst setup slack of the synthesized default netlist, slow corner | 0 or more | +408.4 ps | yes | `make synth` |
| Line and branch coverage, cover points | at least 90 % | 99.5 % of lines, 97.6 % of branches, 53 of 53 cover points | yes | `make coverage` |
| Planted mutants, every row of `dv/mutants/mutants.tsv` (54, rows 66 to 78 drawn in this release) | every row killed or waived with a reason | 54 of 54 killed, none waived | yes | `make mutants` |

The uncross figures were measured by `make test`, which runs
`dv/unit/book/test_uncross.py`, and are read from its log
(`build/sim/uncross_units`), in cycles between two fills in the engine.

| Book shape | Worst | Mean | Target met |
|---|---:|---:|---|
| Every fill empties a level on both sides, 10 fills | 5 | 4.78 | no |
| Deep levels | 4 | 3.34 | yes |
| Bid icebergs refreshing | 8 | 3.85 | no |
| Ask icebergs, and icebergs on both sides | 9 and 8 | 4.05 and 3.68 | no |
| Self-fills | 3 | 2.50 | yes |
| Whole window, 256 fills | 9 | 7.81 | no |
| End of a volatility interruption | 3 | 3.00 | yes |

The bulk cancel figures of the book engine alone were measured by `make test`
in `dv/unit/book/test_bulk.py` (log in `build/sim/bulk_units`), against the
bound that the specification states for a bulk cancel (24 cycles per item, 2
per skipped order, 4 per cancelled order, 2 more per iceberg and per level of
a kill, and 2 per ownership word of the session where the order store sets the
rate). The last column leaves the word term out.

| Case | Orders | Cycles | Bound | Bound without words |
|---|---|---:|---:|---:|
| Mass cancel filtered by an instrument the session has no orders on | 1,200 skipped in 35 words | 2,152 | 2,494 | 2,424 |
| Filtered by instrument and side | 1,194 skipped, 6 cancelled | 2,172 | 2,506 | 2,436 |
| Filtered by instrument | 1,024 skipped, 170 cancelled (19 icebergs) | 2,589 | 2,860 | 2,790 |
| Instrument kill | 298 cancelled (18 icebergs) over 24 levels | 1,253 | 1,300 | 1,300 |
| Session kill | 854 cancelled (96 icebergs) | 3,432 | 3,702 | 3,632 |
| Mass cancel without a filter | 387 cancelled, 4 cycles apart | 1,563 | 1,632 | 1,572 |
| Filtered, one order in each ownership word | 85 skipped in 85 words | 228 | 364 | 194 |
| Without a filter, one order in each ownership word | 85 cancelled in 85 words | 356 | 534 | 364 |

Every case but the filtered one with one order in each ownership word meets
the bound without the word term. A session with one order in a word needs a
find for every order, and when every order is skipped the finds set the rate.

The synthesis rows come from `make synth` on the RTL of this release. The
reduced build has 370,839 cells with 112 macros and 57,972 flip-flops
(304,969 um2) and 3,074,979 bits of partition state. The per-unit table
below is from the same run (`build/synth/ame_default-units.md`).

| Unit | Cells | Flip-flops | Macros |
|---|---:|---:|---:|
| ame_match | 91,743 | 14,460 | 0 |
| ame_level_index | 82,723 | 9,282 | 42 |
| ame_ingress (8) | 53,168 | 10,792 | 8 |
| ame_sequencer | 35,137 | 5,164 | 0 |
| ame_egress (8) | 32,010 | 6,112 | 8 |
| ame_trading_ctrl | 27,801 | 4,220 | 1 |
| ame_report | 22,231 | 3,868 | 1 |
| ame_order_store | 20,041 | 2,505 | 34 |
| ame_session | 14,553 | 2,906 | 0 |
| ame_order_map | 14,217 | 1,520 | 17 |
| ame_journal | 11,176 | 2,088 | 1 |
| ame_regs | 10,609 | 1,958 | 0 |

`ame_match` and `ame_level_index` are laid out as their parts (see the
layout units below). The ten worst setup paths all start at the level
stream's request register, run through the sweep's pop of the walk output
and end at the stream's walk limit (`limit_q`), with 408.4 to 433.1 ps of
slack. The run has
no wires, no clock tree, and paths from the synchronized reset are left out
until the reset tree exists. Hold and the fast corner are checked only by
layout.

### Unit timing after synthesis

`make synth-unit AME_UNIT=<module>` synthesizes one module flat, as
`make pnr` does, and times it at the slow corner with `syn/synth_timing.tcl`
against the port budget of `syn/constraint.sdc`. Like the top-level run it
has no wires and no clock tree. The table gives the units timed so far on
the RTL of this release.

| Unit | Worst setup slack | Worst path |
|---|---:|---|
| ame_match_front | +170.5 ps | a level-index key (`lx_held_key_i`) through the own-level compare to `done_o` |
| ame_match_rest | +253.2 ps | the store's ready (`store_ready_i`) through the issue test of the body write to `store_req_o` |
| ame_match_uncross | +228.0 ps | `out_free_i` through the request of the level write at the end of the uncross to `lx_req_o` |
| ame_match_uncross_issue | -105.5 ps | the fill (`fill_i`) through the new head quantities to `store_req_o`, from port to port |
| ame_seq_tick | +835.9 ps | `time_i` through the step subtract to `step_high_q` |

The uncross issue unit is not a layout unit. It forms the new display,
hidden and open quantities of both heads, and its first store request, from
the uncross registers in the cycle after the fill's decision, so its ports
are not unit boundaries and the port budget does not apply to them. Timed
within `ame_match_uncross`, which has no negative path, these subtracts fit.
Inside `ame_match_uncross` the issue unit's first store request leaves the
head and fill registers with 470.3 ps of slack, a capture slot's answer
(`store_got_i`) reaches `store_capture_o` and `store_push_o` with 264.3 ps,
and `walk_ready_o` has 330.9 ps.

### Layout

The top has about 400,000 cells after `make synth`, so it is laid out unit
by unit with the stock OpenROAD flow on ASAP7. `make pnr AME_UNIT=ame_regs` lays out
one unit and `make pnr` every unit in `AME_PNR_UNITS` of `syn/config.mk`, one
after the other, each synthesized flat from the same sources and defines as
the top with the parameters the default build gives it. `ame_level_index` and
`ame_match` are laid out as their parts, and the logic placed directly in
them is not laid out (see the known issues). Unit ports are timed in
`syn/constraint.sdc` against the 2,500 ps clock, with 40 % of the period left
to the neighbouring unit and the wire as the maximum delay and the
neighbour's clock-to-output as the minimum, both taken from the clock pin of
one of the unit's flops so that they follow the clock tree at each corner.
An input that the neighbour drives from a flop through a few gates has 15 %
of the period instead (`registered_inputs`, with each port's source).
`make pnr-report` prints one row per unit (cells, area, utilisation, worst
setup and hold slack at the slow and fast corners, router DRC count and
unrouted nets) and fails on a unit that did not finish. Hold is repaired with
a margin of 30 ps (`HOLD_SLACK_MARGIN`), which was added after the first
layouts of `ame_ingress` and `ame_egress` missed hold at the fast corner.
Units with more than 1,000 port bits place a pin on every track of M4 to M7
(`AME_DENSE_PIN_UNITS`), because a unit cut out of the block has far more
ports for its area than a chip has pins. The hold repair of a unit may add
buffers up to 50 % of its instances rather than the resizer's 20 %, and
that of `ame_level_leaf`, whose ports drive the data pins of its eight
macros, up to 60 %. No unit that passed with the lower limits reached them,
so their layouts stand.

The order store's answer reaches the store channel's request register in
`ame_match_share` with no register on the way. It passes the channel's
capture select, and the sweep compares its handles and chooses the next read
from it. With 40 % of the period at each port the sweep had 500 ps for this,
and its first layout took 1,297.7 ps from `store_rsp_i` to `store_req_o` and
missed slow-corner setup by 797.7 ps. The ports of this path therefore get
their share of the period from measured delays (`path_arrival` in
`syn/constraint.sdc`). Every boundary has an arrival time, which is the
driver's worst delay to the port plus 100 ps for the wire. The consumer uses
it as its input delay and the driver has the rest of the period as its
output delay. The order store, share and level stream delays were measured
with `syn/port_delays.tcl` on the netlists of `make synth-unit`. The sweep's
were measured on its routed layout, where they came out 60 to 172 ps longer
than in its netlist. The sweep's self-trade groups come straight from the
control unit's `stp_group_q`, so they have the 15 % budget. The whole path
then leaves 543.0 ps at the share's request register, so it fits the period.

| Boundary (driver to consumer) | Driver's delay (ps) | Input delay (ps) | Output delay (ps) |
|---|---:|---:|---:|
| `ame_order_store` `rsp_o` to share `store_rsp_i` | 103.7 | 203.7 | 2,296.3 |
| `ame_order_store` `rsp_valid_o` to share `store_rsp_valid_i` | 89.1 | 189.1 | 2,310.9 |
| share `store_rsp_o` to sweep `store_rsp_i` | 278.7, from its capture valid flag | 378.7 | 2,121.3 |
| share `store_got_o` to sweep `store_got_i` | 377.9, from its read pointer | 477.9 | 2,022.1 |
| share `store_pending_o` to sweep `store_pending_i` | 92.2 | 192.2 | 2,307.8 |
| `ame_level_stream` `walk_o` to sweep `walk_i` | 570.2 | 670.2 | 1,829.8 |
| sweep `store_req_o`, `store_push_o` and `store_capture_o` to the share's engine 0 request, push and capture | 1,771.3, of which 1,101.1 from `walk_i` | 1,871.3 | 628.7 |
| share `store_push_o` to `ame_match_unlink` `store_push_i` | 1,946.7, of which 75.4 in the share | 2,046.7 | 453.3 |

The setup slack of each unit's netlist (`make synth-unit`) before and after
the change is given below. A driver that was measured on its own netlist
meets its output delay by exactly the 100 ps wire margin. The sweep's worst
path is now its response to the order unit, which keeps the 40 % budget
(see the known issues). It has not been laid out with these budgets.

| Unit | With 40 % | With the measured budgets | Worst path now |
|---|---:|---:|---|
| ame_order_store | +213.8 ps | +100.0 ps | clock to `rsp_o` |
| ame_match_share | +254.6 ps | +100.0 ps | clock to `store_rsp_o`, `store_got_o` and `store_pending_o`, and `path_store_push_i` to `store_push_o` |
| ame_match_sweep | -728.0 ps | -101.5 ps | `store_got_i` to `rsp_o`, while `store_req_o` has +241.0 ps (was -728.0 ps) |
| ame_match_unlink | -272.5 ps | -272.5 ps | its own `store_req_o`, unchanged, while `store_push_i` has +230.7 ps |
| ame_level_stream | -303.3 ps | -303.3 ps | `known_level_o`, unchanged, while `walk_o` has +100.0 ps |

Nineteen of the 30 units in `AME_PNR_UNITS` have passed layout so far, each
on RTL and constraints that have not changed since (`make pnr-report
AME_UNIT="ame_regs ame_ingress ame_egress ame_session ame_journal
ame_auction ame_level_best ame_level_leaf ame_level_entry
ame_level_pipeline ame_level_summary ame_level_dir ame_match_front ame_match_order
ame_match_replace ame_match_cmd ame_match_ctrl ame_match_snapshot
ame_match_rest ame_match_sweep"`, slack in ps). `ame_match_sweep` has a
finished layout that misses setup, made before its ports had the measured
budgets above. The other ten units have no finished layout (see the
known issues).

| Unit | Cells | Area (um2) | Util. | WC setup | WC hold | BC setup | BC hold | Router DRC | Unrouted nets | Status |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| ame_regs | 12,206 | 1,669 | 44 % | +529.2 | +30.5 | +999.3 | +22.7 | 0 | 0 | ok |
| ame_ingress | 7,533 | 2,672 | 42 % | +567.9 | +53.2 | +1047.0 | +15.7 | 0 | 0 | ok |
| ame_egress | 4,453 | 3,442 | 41 % | +507.2 | +57.4 | +1006.3 | +23.0 | 0 | 0 | ok |
| ame_session | 15,991 | 2,339 | 43 % | +481.8 | +48.1 | +1034.4 | +31.5 | 0 | 0 | ok |
| ame_journal | 11,095 | 3,201 | 41 % | +795.2 | +31.5 | +1156.2 | +12.4 | 0 | 0 | ok |
| ame_auction | 7,630 | 1,186 | 43 % | +1012.3 | +32.1 | +1284.9 | +28.2 | 0 | 0 | ok |
| ame_level_best | 1,134 | 128 | 47 % | +89.3 | +41.7 | +309.4 | +30.5 | 0 | 0 | ok |
| ame_level_leaf | 2,384 | 3,140 | 42 % | +689.1 | +46.1 | +1082.1 | +29.8 | 0 | 0 | ok |
| ame_level_entry | 7,490 | 801 | 50 % | +37.8 | +43.4 | +287.2 | +31.1 | 0 | 0 | ok |
| ame_level_pipeline | 4,398 | 569 | 50 % | +314.0 | +36.6 | +413.4 | +28.5 | 0 | 0 | ok |
| ame_level_summary | 40,423 | 4,952 | 43 % | +188.0 | +39.7 | +637.8 | +37.0 | 0 | 0 | ok |
| ame_level_dir | 8,202 | 9,580 | 41 % | +252.0 | +29.5 | +944.4 | +27.5 | 0 | 0 | ok |
| ame_match_front | 5,152 | 683 | 45 % | +29.9 | +37.5 | +284.7 | +28.9 | 0 | 0 | ok |
| ame_match_order | 7,083 | 777 | 43 % | +14.1 | +42.5 | +270.1 | +30.3 | 0 | 0 | ok |
| ame_match_replace | 2,231 | 240 | 48 % | +32.2 | +47.2 | +281.6 | +32.9 | 0 | 0 | ok |
| ame_match_cmd | 6,810 | 704 | 57 % | +155.7 | +40.8 | +321.2 | +29.9 | 0 | 0 | ok |
| ame_match_ctrl | 6,423 | 764 | 44 % | +130.0 | +44.2 | +332.5 | +30.1 | 0 | 0 | ok |
| ame_match_snapshot | 1,642 | 152 | 43 % | +211.3 | +48.6 | +367.3 | +33.4 | 0 | 0 | ok |
| ame_match_rest | 3,726 | 401 | 48 % | +108.7 | +39.5 | +319.6 | +28.9 | 0 | 0 | ok |
| ame_match_sweep | 23,396 | 3,061 | 43 % | -797.7 | +39.1 | -103.6 | +29.8 | 0 | 0 | fails WC setup slack, BC setup slack |

The cells of the units below were measured on this release's RTL with
`make synth-unit` (the glue rows with `make synth-glue`, where each black box
counts as one cell). Setup slack is that of the synthesized netlist against
the unit's port budget, with no wires and no clock tree. The other units of
`AME_PNR_UNITS` were not synthesized alone on this RTL.

| Unit | Cells | Flip-flops | Macros | Worst setup slack |
|---|---:|---:|---:|---:|
| ame_sequencer | 35,423 | 5,164 | 0 | +190.3 ps |
| ame_trading_ctrl | 27,531 | 4,220 | 1 | +485.3 ps |
| ame_level_summary | 36,680 | 4,059 | 0 | +653.8 ps |
| ame_journal | 11,127 | 2,088 | 1 | +986.8 ps |
| ame_level_leaf | 1,356 | 79 | 8 | +934.6 ps |
| ame_match_share | 17,977 | 1,587 | 0 | +100.0 ps |
| ame_level_entry | 5,595 | 478 | 0 | +78.7 ps |
| ame_level_best | 946 | 92 | 0 | +178.6 ps |
| ame_level_pipeline | 3,224 | 647 | 0 | +348.4 ps |
| glue of ame_level_index, 8 black boxes | 9 | 0 | 0 | not timed |
| glue of ame_match, 12 black boxes | 731 | 1 | 0 | not timed |

### Gate-level checks

Both checks were run on the default netlist of the `make synth` run above,
on the RTL of this release (415,415 cells with 112 macros and 64,877
flip-flops, of which 45,869 have no asynchronous reset), with the ASAP7 RVT
cell models of the platform and the fakeram models in `rtl/fakeram`. Icarus
ignores the cells' path delays, so both runs are zero-delay.

The reset check starts every flip-flop and every RAM word unknown, so it
shows that reset alone brings the control to known values. The random test
starts the way the RTL tests do. The macro models start from random contents
(`AME_RAM_RANDOM_INIT`), and `dv/netlist/random_start.py` reads the netlist
and writes a module that forces a random value, drawn from the test's seed,
onto the output of every flip-flop without an asynchronous reset for the
first 6 ns of reset and then releases it. Icarus loads that module as a
second root. A flip-flop that holds its value takes the forced value in
through its own feedback at the clock edges under the force, so it keeps it
after the release. The other flip-flops load their values from those, from
the inputs and from reset.

| Check | What was run | Result | Measured by |
|---|---|---|---|
| Reset | Inputs held at zero, reset for 8 cycles, then `STATUS` read over APB every 64 cycles until `init_done` is set and 200 cycles more. Every cycle from the second cycle of reset checks `in*_tready_o`, every `tvalid` and `tlast`, `apb_pready_o` and `apb_pslverr_o` for unknown values, and reset and the first cycle after it also check that `tready`, `tvalid` and `tlast` are low. | pass, `init_done` seen by the poll 2,147 cycles after reset | `make netlist-reset` |
| Random traffic | `RandomTest` with seed 20240611 and 20 messages per port, against the model, flip-flops without a reset started from random values | pass, the run ended at 11,906 ns with 105 items and 61 fills, and the model-free checks, the comparison with the model and the check that reports and market data leave after their journal records all passed | `make netlist-test` |

The monitors of the output streams stamp their frames in simulator steps,
which the testbench converts to cycles. A step is 1 ps in Verilator and
10 ps in the Icarus build. Read as picoseconds, as the testbench read them
before, the steps gave every frame of a netlist run a cycle ten times too
small, so a report that left a few cycles after the journal took its record
was counted in the record's own cycle. On the netlist of the earlier
`make synth` run (414,502 cells, RTL before the order store's relinking free
and the level index pipeline's own module) `RandomTest` with the random
start failed on that check alone. Port 0's first report left at cycle 2,226 and
the journal took its record at cycle 2,221, which came out as cycle 222 for
both. With the conversion the same run passed, at 11,826 ns.

We dumped the handshakes of the journal, market data and report ports of
that run from 5,500 to 5,600 ns (`run_netlist.py --dump`) and compared them
with the frames the monitors recorded. Each of the 8 frames that started in
the window was stamped at the edge whose settled values before it show the
first handshake, the journal's record 2 at cycles 2,218 to 2,221 and port
0's report at 2,226, for example. The monitors therefore sample the
netlist's outputs before they change after the edge, and there was no race
between them. The check that reports and market data
leave after their journal records is unchanged, and in Verilator, whose step
is 1 ps, the conversion gives the same cycles as before.

Iverilog took 4.5 GiB to compile the top and vvp 1.7 GiB to run it. On this
netlist the random test took 16 minutes (48 s of it the build) and the reset
check 8 minutes, on a machine shared with layout runs. Verilator needed 396 MiB for the 10,832 cells of the
`ame_regs` netlist and 1,138 MiB for the 40,837 cells of `ame_sequencer`
(1,949 MiB at `-O0`), which puts the whole top at about 10 GiB, so
`netlist-test` runs in Icarus by default. The script refuses to start either
build when its estimate is more than the free memory.

### Register arrays of 256 bits or more

Every array of 256 bits or more that stays in flip-flops, with its reason.
Arrays under the RAM wrapper's threshold of 4,096 bits would be built from
flip-flops by the wrapper anyway, so moving them saves no area.

| Unit | Array | Bits | Why in flip-flops |
|---|---|---:|---|
| ame_trading_ctrl | last trade price, 64 x 32 | 2,048 | written by trades while commands use the RAM port |
| ame_trading_ctrl | interruption marks, 64 x 9 | 576 | every counted tick compares all of them |
| ame_trading_ctrl | interruption lengths, 64 x 8 | 512 | read at a band breach in the cycle the state is written |
| ame_sequencer | join stamps, 8 x 64 | 512 | each ingress port compares its own with every message |
| ame_seq_event_queue | event FIFO, 16 x 144 | 2,304 | its head is compared every cycle |
| ame_session | windows, configuration and expected numbers, 8 x 64 and 3 of 8 x 32 | 1,280 | read at two stages in one cycle |
| ame_regs | session configuration and counters, 3 of 8 x 32, command FIFO 8 x 88 | 768 and 704 | read by every port at once, counters move in parallel |
| ame_order_store | ownership summary, 8 x 256 | 2,048 | a whole word is searched in one cycle |
| ame_order_map | stash keys, 8 x 35 | 280 | searched in parallel |
| ame_level_index | top of book, 128 x 22 | 2,816 | read by two engines and written in one cycle |
| ame_level_index | leaf summaries | 1,024 | two entries read at once |
| ame_level_index | directory stash, 8 x 60, stream queues, remove queue 16 x 28 | 480, 1,296 and 448 | searched or read in parallel |
| ame_report | release queue positions and market data queue | under 4,096 | every entry compared every cycle |

The instrument settings (64 x 173 bits) moved into one `fakeram7_64x256`.

## Known issues

Each line is a known weakness or a missed target of this release, with its
reason. The top-level tests that fail on them are listed in
`dv/top/test_top.py`, and the unit tests in their own test files, and all of
them run in CI as expected failures.

- A level that alternates plain orders and refreshing icebergs is filled on
  its first pass at up to 5 cycles between fills on six pairs and up to 7 on
  twenty (target 4, missed after two designs), and at up to 6 with self-trade
  prevention cancelling refreshed slices. Each plain order and iceberg pair needs three store reads that each
  wait for the one before (plain order, iceberg main record, its extension),
  9 cycles for two fills, and the two orders read ahead cover only the first
  pair or two of a level, so a long level of that shape falls further behind.
  Linking a main record directly to the next order, with the extension's
  handle derived from the main record, would meet it and was not built.
  `IcebergLevelRateTest`, `LongIcebergLevelRateTest` and the `dv/unit/book`
  cases `alternating_refresh` and `alternating_stp` fail in `make test`.
- The uncross misses 4 cycles between fills in three book shapes (after two
  designs): 9 on the whole window (mean 7.82), 8 to 9 with icebergs
  refreshing and 5 when every fill empties a level on each side. The level
  index drains its remove queue one remove every 3 cycles, and two removes
  per fill fill the queue after about 23 fills. A remove reads its bucket in
  both directory tables and its leaf word when it enters the pipeline and
  writes one bucket and the leaf word back in the decide stage, all in
  single-port macros without a write mask, and the next remove enters after
  those writes. Overlapping the directory write alone gains nothing, because
  the leaf word is read and written in the same cycles. Draining one remove
  every 2 cycles would need a one-word write buffer with read forwarding on
  each directory table and on the leaf RAM, and an entry rule that holds a
  remove behind one that starts the best-level search. Requests other than
  removes wait for the queue to empty, because answers go out in request
  order. An iceberg's extension is read behind its main record. `test_uncross_fill_rate`,
  `UncrossEmptyLevelsRateTest` (gaps of 5 to 8 cycles on the journal port)
  and `WindowUncrossTest` (256 fills in 1,997 cycles on the market data
  port) fail in `make test`. Choosing the store request from registers and
  taking the walk's next entry a cycle after a level move cost each of these
  three runs one cycle in total, where every fill empties a level on each
  side (mean 7.81 on the whole window, 1,996 cycles, and one gap of 7 that is
  now 8). The other book shapes are unchanged. We have not traced where the
  cycle is lost.
- The uncross search of a book crossed over the whole window is bounded by the
  specification at 9 * NA / 4 + NB + 60 cycles (1,724 on the whole window) and
  measures 1,718 in `make test` (`dv/unit/book` `whole_window`). This is a
  change of the design's own estimate, which was 1,064 cycles. The
  requirements set no search time, and the 512-entry total RAM that the faster
  search would need costs area, which is the block's first goal.
  `whole_window` checks the cycles from the command to the first fill against
  the search bound and the first fill's 20 cycles behind the price.
- A level read or write enters the level index right behind a remove of a
  level that is not the best of its side, and `ame_level_entry` checks this
  against the top of book as the remove enters, reading the registers of
  every pair from `ame_level_summary`. Its request input comes from the head
  register of the match engine's level channel and the top of book from the
  summary unit's registers, so these inputs have the 15 % budget of
  registered inputs in the layout. That lookup, a 128-way select
  keyed by the entering request, takes the unit from 3,130 to 5,595 cells
  and its worst setup slack at `make synth-unit` from +212.7 ps to +78.7 ps.
  The worst path runs from the request's key through the buffers of the
  select to `dir_cmd_key_o`, with 40 % of the period on the request. Laid
  out with the 15 % budget on those inputs, the unit meets setup by 37.8 ps
  at the slow corner, where it had 114.3 ps before the change.
- The bound of a bulk cancel keeps 2 cycles per ownership word for a session
  spread thinly over the handles. A session with one order in each ownership
  word takes 2.40 cycles per skipped order, against the target of 2, because
  every order needs a find. Unfiltered, the same session is cancelled at 4.01
  cycles an order, within the bound without the word term. An iceberg in a
  kill costs 6 cycles. These figures are from `dv/unit/book` `test_bulk_pace`
  in `make test`, which passes, because it checks the specification's bound
  with the word term. No test fails on the missed target.
- A filtered mass cancel reads every order of the session and never walks the
  instrument's own levels, even when they hold far fewer orders. The engine
  keeps no count of resting orders per instrument to choose the walk with.
  Such a count needs 64 counters and the instrument of every order that ends
  in the sweep, uncross, cancel, replace and bulk engines, which the order
  store's free does not carry, so it is not built.
- A slow-consumer request of a connection whose port has been enabled again
  before the request reached the event queue is dropped. The old connection
  then ends without a disconnected report, and its orders are left to the
  port-down's `cancel_on_disconnect` setting. The 6-bit connection count is
  held wide enough by the argument in the interface specification (slow
  consumers), not by a check in simulation.
- Only new orders overlap in the book engine. Cancels, replaces, mass
  cancels, events and commands wait for the order ahead, and a replace also
  waits for the level index to go idle.
- A level change on the next order's own key or opposite side, pushed in the
  last cycle of the order ahead, delays that order's hand-over by one cycle,
  unless it removes the level already found. An instrument command takes at
  least 2 cycles from offer to evaluation, because the settings are written
  through a one-entry buffer into their RAM.
- The FOK pass with an STP group takes 4 cycles per order it visits and 2
  more per iceberg, because it reads an iceberg's extension as well.
- After a `TICK_INTERVAL` write, or a step of `time_i` across two or more
  multiples, the timer takes up to 140 cycles to work out its next multiple.
  Port messages and internal events stamped after the write or the step still
  enter on time, but are released only once it is done.
- The order store tests the iceberg option as a constant in its extension
  requests rather than by a generate block. The interruption marks of the
  trading controller stay in the build without the auction, because there an
  interruption still takes cancels only and ends on a tick.
- Without blank and comment lines every RTL file is under 600 lines, the
  longest being `ame_report.sv` (594 of 717 lines) and `ame_match.sv` (565
  of 617, mostly port connections). The sweep is cut into its state machine
  and its datapath (`ame_match_sweep_fill.sv`), and because the state machine
  reads most of the working registers, the instance of the datapath takes
  about 70 lines of `ame_match_sweep.sv`. The sweep, unlink and replace
  engines free an order through one unit (`ame_match_free`), but the bulk
  engine and the uncross issue unit still form their own free requests.
- The level-list proofs are bounded. `formal/level_list.sby` drives the real
  order store and level pool with the engines' request sequences (8 handles
  and 2 lists to depth 23, 4 handles with icebergs to depth 28).
  `formal/book_list.sby` runs the rest, unlink (with the bulk engine) and
  sweep engines on the real store (8 handles) and a 2-id level pool from an
  empty book to depth 21, which covers one plain rest and the start of the
  next operation. From a preloaded book no solver got past the first
  completed operation in several minutes, so head, middle and tail unlinks
  and both iceberg refreshes are only shown reachable there (task `cover`).
  They are checked in simulation by `formal/ame_book_list_check.sv`, which is
  bound into the book engine in every top-level test and walks the levels
  written since the engine was last quiet. In the engine proof the level
  index, the order-ID map and the level stream are stand-ins, every operation
  starts with the channels idle, quantities are below 256, and cancel-replace
  and the uncross are not driven.
- Planted fault S3 of `formal/faults.tsv` (the sweep's working level head set
  to the filled order instead of the one behind it) is stopped in
  `IcebergRefreshStressTest` by the sweep's own `OrderIsHead_A` at 6.5 us,
  before any level-list assertion fires. `formal/faults.sh` counts only the
  level-list assertions, so it reports no verdict for S3.
- The engines leave a level's head previous link and tail next link stale, so
  the earlier proof task that asked for null end links was removed. Every
  14-bit value names a handle, and a list is bounded by its level record's
  head, tail and record count, which the other properties check.
- The proofs of the sequencer (depth 16, two ports, 8-bit stamps) and the free
  list (depth 40, 8 handles) are bounded, and the sequencer's cover task takes
  more than five minutes.
- The path from the level stream's request register through the level
  index, the sweep's pop of the walk output and back into the stream's walk
  limit crosses three layout units, so no unit layout times it whole. It
  has 408.4 ps of setup slack after synthesis without wires (`make synth`).
- The release has not passed layout. Nineteen of the 30 units of
  `AME_PNR_UNITS` have layouts that meet every check (see the layout table).
  `ame_match_sweep` misses setup on its first layout by 797.7 ps at the
  slow corner and 103.6 ps at the fast one, from `store_rsp_i` through
  1,297.7 ps of its own logic to `store_req_o`, where the 40 % budgets at
  both ports left it 500 ps. With the measured budgets of the store answer
  path (layout section) its netlist has -101.5 ps (`make synth-unit`), now
  on its answer to the order unit (`rsp_o`). That answer runs on through the
  order unit's end decision (`sweep_rsp_i` to `done_o`, 287.6 ps) into the
  control unit's registers (821.3 ps in its layout), 2,668.7 ps from the
  share's capture register without any wire, so it cannot fit the period
  whatever the split, and the order unit's `done_o` also stops the level
  stream's walk on a branch 33.8 ps over with wire margins. A register
  between the sweep's answer and the order unit's end decision would take
  both off this path, at a cycle at the end of every sweep, and was not
  built. The sweep was not laid out again. `ame_match_share` stopped its
  first layout in global routing with 23 overflows on the pin layers at
  54 % utilisation after repair, and `ame_level_pool` its first in clock
  tree synthesis, where two clock buffers found no place between its 16
  macros. Both were started again at 30 % utilisation. The share's second
  layout had not finished for this release, and the pool's was stopped
  during routing, when three routes at once left the machine too little
  memory. `ame_order_map`, `ame_order_store`, `ame_trading_ctrl`,
  `ame_sequencer`, `ame_report`, `ame_match_uncross`, `ame_match_unlink`
  and `ame_level_stream` have not been laid out, because a unit takes 10 to
  80 minutes on a build machine shared with the other checks and at most
  three fit in its memory at once. The layout of `ame_report` was stopped
  twice, once for a landing run and once by the memory limit during
  routing, and that of `ame_order_map` once by the memory limit at 11 GB
  during routing beside another layout. `ame_match_unlink` (-272.5 ps on its
  own `store_req_o`) and `ame_level_stream` (-303.3 ps on `known_level_o`)
  already miss setup with `make synth-unit`. `ame_match_rest`,
  `ame_level_pipeline` and `ame_level_entry` were laid out again on this
  release's RTL and pass. `ame_match_rest` had missed slow-corner setup by
  194.4 ps on its second layout, from `remaining_i` through the level
  total's adder to `lx_req_o`, and now registers the level answer and
  judges it a cycle later, which moved the `PerfTest` sequencer rate from
  12.12 to 12.18 cycles per message and the cancel-replaces of
  `MessageRateTest` from 37.00 to 38.00. `ame_level_pipeline` had missed by
  40.4 ps on its top-of-book read, which moved into `ame_level_summary`
  with the 15 % budget of registered inputs. The first layouts of
  `ame_ingress` and `ame_egress`, without a hold margin, missed hold at the
  fast corner by 10.4 and 2.1 ps, and their second layouts, with the 30 ps
  margin, pass. The first layout of `ame_match_snapshot` stopped in pin
  placement (1,128 port bits around a die of 141 um2 of cells), the first
  of `ame_level_leaf` in hold repair at the resizer's buffer limit and the
  first of `ame_match_rest` at the same limit, padding its output ports to
  the hold margin. All three pass with the pin and buffer settings of the
  layout section. The SDC first took the unit's reference clock pin from whichever
  register came first, which in `ame_order_map` was a macro at the end of a
  long clock branch, and charged its 1,048 ps of insertion delay to every
  port. It now takes a standard-cell flop.
- The logic placed directly in `ame_level_index` and `ame_match`, around the
  parts that are laid out, is not laid out (9 and 731 cells with
  `make synth-glue`, black boxes included). In the level index this is one
  AND gate, which grants the level stream its leaf read. The request
  pipeline after the entry is its own layout unit, `ame_level_pipeline`,
  and the reads of the per-pair arrays are made in `ame_level_summary`. In the book
  engine the glue is the muxes of `ame_match`, `ame_match_orders` and
  `ame_match_command` that combine their parts' outputs, and the early start
  of a new order's walk in `ame_match_orders` with its one flip-flop. The
  flow synthesizes the glue with the parts as black boxes, but its database
  step stops on the parameterised black boxes (STA-0171), and a layout of
  the glue would also need a LEF and Liberty view of every part.
- The worst port-to-port path of `ame_match_share` after synthesis is
  `cmd_walks_i` to `walk_req_o` (+254.6 ps with `make synth-unit`). Such a
  path has only 500 ps between the two port budgets.
- The sweep's response to the order unit (`rsp_o`) is formed from the same
  store answer as its next request, and it keeps the 40 % budget, which it
  misses by 101.5 ps after synthesis (`store_got_i` to `rsp_o`). No split of
  the period can meet this branch. From the share's capture register it takes
  278.7 ps to `store_rsp_o`, 1,281.1 ps through the sweep to `rsp_o`, 287.6 ps
  through `ame_match_order` from `sweep_rsp_i` to `done_o`, and 821.3 ps from
  `order_done_i` to the registers of `ame_match_ctrl` (335.3 ps in its
  netlist). The sweep, order unit and control unit figures are from their
  routed layouts and the share's from its netlist. That is 2,668.7 ps before
  any wire, 168.7 ps over the period, and 468.7 ps over with 100 ps for each
  of the three wires. The same `done_o` also stops the walk through the
  share (106.2 ps to `walk_stop_o`) and the level stream (180.2 ps to its
  registers, both in their netlists), which is 33.8 ps over with four wire
  margins. A register between the sweep's response and the order unit's end
  decision, at the cost of a cycle at the end of every sweep, would take both
  branches off this path.
- The 100 ps wire margin at the outputs of `ame_order_store`,
  `ame_match_share` and `ame_level_stream` must also cover what their
  delays grow by from the netlist to the layout, because they were measured
  on their netlists and have not been laid out with these budgets.
- The level index reads its per-pair arrays (summary bits, top of book and
  window start) inside `ame_level_summary`, which took 4,135 port bits off
  `ame_level_pipeline` (5,644 to 1,509) and 3,864 off `ame_level_summary`
  (4,167 to 303). The top of book of every pair then went back out of it to
  `ame_level_entry` (1,280 bits), so it keeps its pins on every track. The reads
  for the request in the RAM-data stage are registered there as the results
  the decide stage uses, and the summaries of the searched and walked sides
  are read through copies of the search's and the stream's pair registers,
  so these reads start from a register and keep their cycles. The level
  index before and after this change gave the same values on every output
  port in each of the 152,649 cycles of `dv/unit/level_index`, compared by a
  one-off trace that is not in the repository. No formal equivalence check
  was run. In `ame_level_summary` the recenter check, which was its worst
  path at +99.3 ps from port to port, now runs from the RAM-data stage into
  a register of the unit (789.9 ps of slack on the worst of these results),
  and the summaries of the searched and walked sides leave it with 942.2 ps.
  The worst path of `ame_level_pipeline` after synthesis is now `issue_i` to
  `issue_write_o`, with 348.4 ps of slack. The top-of-book read
  (`tob_instr_i` and `tob_side_i` to `tob_valid_o`, `tob_slot_o` and
  `tob_level_o`) is still a 128-way selection from port to port, because the
  match engine gives the instrument side in the cycle in which it uses the
  answer. With 40 % of the period on its inputs it had 28.8 ps of slack
  after synthesis, less than the 80 to 230 ps that units have lost between
  `make synth-unit` and their routed layouts so far. The match engine drives
  the instrument and side from its held messages through the opposite-side
  inversion and the front's select, so these two inputs now have 15 % of the
  period as their budget (`registered_inputs` in `syn/constraint.sdc`), and
  the read has 653.8 ps of slack on the same netlist. A read that decodes the
  select to one line per pair and ORs the selected words gave -45.6 ps with
  the old budget. A select registered in the summary unit would need the
  match engine to give the instrument side one cycle ahead.
- The sequencer's `port_enabled_o` is a combinational path from
  `head_valid_i`, because a port's death and a `PORT_ENABLE` write in the same
  cycle must show in the view at once. With 40 % of the period on each side of
  the unit it has +190.3 ps of setup slack (`make synth-unit
  AME_UNIT=ame_sequencer`), and only because a `keep` attribute makes
  `head_valid_i` pick the view in the last gate. Without it synthesis folded
  the head into earlier gates, and the path missed by up to 77 ps.
- `ame_match_uncross` has not been laid out. After synthesis it meets setup
  by 228.0 ps (`make synth-unit AME_UNIT=ame_match_uncross`). The store
  request is chosen from registers, and a capture slot's answer only gates
  the push. A read is offered the port in the cycle its answer is due, 3
  cycles after its push, so an answer that comes later leaves the port unused
  for a cycle, and one that comes earlier makes the read wait a cycle. The
  worst path is now the level write at the end of the uncross, whose request
  is still selected with `lx_ready_i` and `out_free_i` although only its push
  needs them.
- Started with its flip-flops unknown (`make netlist-test
  NETLIST_START=unknown`), the gate-level random test stops at cycle 2,412 on
  an unknown `tvalid` of an output port. This was traced on the netlist of
  the earlier `make synth` run with the RAM models started from random
  contents. The first control state to go unknown is the sweep's remaining
  quantity (`remaining_q` of `ame_match_sweep_fill`), which takes seven
  unknown bits when the first aggressor starts its sweep at cycle 2,394.
  That register and the fill size (`fill_q`) have no reset and had not been
  written yet. Each of the seven bits comes out of an `AO21x1` or `AO22x1`
  whose two product inputs are both unknown and carry the same register bit
  in opposite senses. Bit 28, for example, comes out of an `AO21x1` with
  `A1 = !remaining_q[28]`, `A2 = remaining_q[28] | ...` and `B = 0`, which
  is 0 for either value of the bit while the cell model gives X. We
  evaluated the cones of all seven bits with random values for their 114
  unknown register bits 300 times, and every bit came out 0 every time. This
  is the usual pessimism of gate-level unknowns over reconvergent logic, not
  a dependence of the design on an unwritten value, and no single cell in
  the traced cones gives X for inputs that decide its output. The unknown
  quantity then spreads through the take's compare to the match's state
  machines and reaches `jnl_tvalid_o` and `md_tvalid_o` at cycle 2,411. This
  is why `make netlist-test` starts those flip-flops from random values, as
  the RTL tests do. The run from unknowns was not repeated on the netlist of
  this release.
- The gate-level checks are zero-delay and cover one seed of `RandomTest`
  with 20 messages per port, so they compare the netlist's logic with the
  model and say nothing of its timing. The reset check covers only a reset
  from power-up with idle inputs, and leaves `tdata`, `tkeep` and `prdata`
  unchecked.
- A silent port is declared dead 5 to 13 cycles after its silence bound has
  passed, because the sequencer checks one port per cycle.
- `EGRESS_DROP` can lag a flush by up to 256 cycles, because drop pulses are
  paid out one per cycle, and a reset loses those not yet paid out.
- At the top level the order-ID map and the level directory are filled only
  in one corner, with keys chosen from their hashes (`MapFullTest`,
  `DirectoryFullTest`), and the order store and level pool are filled from
  the ports (`StoreFullTest`, `LevelPoolFullTest`). The map and directory
  full paths with ordinary keys are tested only in the book engine testbench.
- The suite runs on one seed of the random power-up values
  (`+verilator+seed+20240611`). On other seeds many top-level runs stop at
  0 ns, before any reset has taken effect, on an RTL assertion that reads
  unreset state. We ran `dv/top/soak.py --tests RandomTest --seeds 1-60`
  with the power-up seed equal to the run seed and `AME_MAX_CYCLES=20`, and
  24 of the 60 seeds stopped this way in both builds, the same seeds in
  each. The most common were `CountMatchesValid_A` of the level index's
  remove queue (26 of the 48 stops) and `NoExtension_A` of the rest engine
  without the iceberg option (15). Seed 3, for example, stops on
  `CountMatchesValid_A` in the default build and on `NoExtension_A` in the
  reduced one. A power-up state before the first reset is not a state of
  the design, so no design fault is shown, but on those seeds no test can
  run, because the assertions are not held off until the first reset. The
  seed sweeps of the random tests therefore keep the power-up seed at
  20240611 (`--sim-seed`). Driving the reset low before the clock starts
  does not cure it: seed 2 still stops on `NoCommandWhileBusy_A` of the
  level directory at the simulator's first evaluation, before the testbench
  has driven anything, because the assertions are disabled by the unit's
  synchronized reset, whose flops power up random too. The assertion macros
  would need to wait for a first reset.

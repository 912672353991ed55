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

The ports, message layouts, registers and rules are specified in
`doc/interface.rst`, and software sees the block through `sw/ame_regs.h`. The
design review findings and the tests that cover them are in
`doc/design_review.rst`, the test plan in `doc/test_plan.rst`, and the layout
units, port budgets and timing analysis in `doc/physical_design.rst`.

This tree is not yet release 1.0. Its layout is incomplete and some cycle
targets are missed (see the known issues).

## Features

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
  stall. A dynamic band breach starts a volatility interruption that ends on
  a timer tick count.
- Limit, market, IOC, FOK and post-only orders, cancel-replace, icebergs with
  refresh to the tail, self-trade prevention with its three actions, cancels
  and mass cancels, cancel on disconnect, and an unconditional mass cancel
  when a session is shut as a slow consumer.
- Depth snapshots on timer ticks, one instrument per tick in round robin.
- Order-ID map (cuckoo hash with stash), order store with free list and
  ownership bitmaps, price-level index with two-level bitmaps, level
  directory, level pool and a two-walk level stream, all at full size.
- Icebergs take two handles. The main record sits in the level list and names
  its extension, which holds the hidden and peak quantities and the level id
  and is in no list, so the order behind an iceberg and its extension are
  each one store read behind the main record.
- A sweep lookahead that keeps two orders read ahead on each capture slot,
  with two store reads out per slot, refreshed icebergs kept in registers and
  a refresh written as one pair write. The end of a sweep is decided from
  registered state.
- A book engine front stage that runs the lookups and entry checks of a new
  order while the order ahead of it sweeps or rests.
- The auction uncross: the price search (`ame_auction`) and the execution
  (`ame_match_uncross`), which fills the best bid head against the best ask
  head at the uncross price, with the two orders behind each head read
  ahead on two store reads per side, and a keep of refreshed icebergs per
  side.
- Level removes drained at one every two cycles, also while walks look up
  levels, through one-word write buffers with read forwarding on the
  directory tables and the leaf RAM, and a remove of a level that a walk has
  passed carries the place the walk found.
- Bulk cancels (mass cancel, session kill, instrument kill) in their own
  engine, which reads the owned handles back to back in eight read slots and
  cancels one order every 4 cycles.
- Execution reports, market data (levels, trades, states, snapshots) and the
  journal, with per-port 256-entry egress queues and high-water disconnect.
  A report or market data message leaves only after the journal port has
  taken the record of its outcome.
- APB4 register file with counters and a sequenced command queue.
- Build options for the auction, icebergs, self-trade prevention and
  snapshots, each removing its hardware by generate blocks. The build with
  all four removed answers every message, command and setting that needs
  them by the rules of the interface specification (Build options).

Every message type and command of the specification is built.

## Build and test

The tools are Verilator 5.052, slang, Yosys with SymbiYosys, ccache, cocotb
2.1, pyuvm, cocotbext-axi and cocotbext-apb. `make venv` installs the Python
packages into `.venv`. The test command, which CI runs through `.ci/run`, is:

```
make lint elab test formal coverage mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the default build (`rtl/ame_default.f`) and on the build with all four options removed (`rtl/ame_reduced.f`), each with the behavioural and the macro branch of the RAM wrapper |
| `elab` | Yosys reads both builds and fails on any latch, loop, undriven or multiply driven net, after `unit-params` |
| `unit-params` | slang elaborates every layout unit alone with its defaults and `AME_PARAMS_<unit>` of `syn/config.mk`, as the flow builds it, and fails on any parameter that differs from an instance of the unit in the default build (`syn/unit_params.py`); `synth-unit`, `pnr` and `sta-top` run it first |
| `test` | the unit testbenches in `dv/unit`, the reference model's own tests in `dv/model` and the top-level suite in `dv/top`, once, on coverage builds, on fixed seeds, with assertions on and random initial state, and the random top-level tests also on power-up seeds 2 and 3 (`COVERAGE=0` for plain builds) |
| `formal` | bounded proofs in SymbiYosys of the sequencer's release order, the free list, the level lists under a harness that replays the engines' requests, and the level lists under the rest, unlink and sweep engines (`formal/`) |
| `coverage` | the line, branch and cover-point report of the data that `make test` wrote, gated at 90 % (`dv/coverage_report.py`, waivers with reasons in `dv/coverage_waivers.txt`), failing on missing, partial or stale data |
| `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test, one row per core, with a shared compiler cache |
| `synth` | synthesis of both builds in the OpenROAD flow on ASAP7 (`syn/config.mk`), their cells and storage, and setup timing of the default netlist, outside CI |
| `synth-unit` | the flow's synthesis step on one layout unit (`AME_UNIT=`), its cells and its setup timing at the unit's ports, outside CI |
| `synth-glue` | the synthesis of the logic outside the layout units, with the units as black boxes, outside CI |
| `pnr` | the stock OpenROAD flow to layout, unit by unit (`AME_UNIT=` one unit), recording the stamp of each unit's inputs at the start and writing its timing models at the end, outside CI |
| `pnr-report` | one table of the laid-out units from the flow's reports (`syn/pnr_report.py`), failing on a missing report or unit |
| `timing-model` | the timing models of a unit already laid out (`AME_UNIT=`, `PNR_WORK=` for the flow folder), outside CI |
| `model-commit` | the timing models of a signed-off layout (`AME_UNIT=`, `PNR_WORK=`), compressed, and the stamp of its inputs into `syn/models` (`syn/model_stamp.py`), outside CI |
| `sta-top` | the whole block timed in OpenSTA from the glue netlist and every unit's timing model, from a layout on this machine or else from the models in `syn/models` whose stamp is that of the tree, at both corners with 100 ps per boundary wire, the block's ports timed from the units' clock insertion delay and the reset synchronizer clocked at the latest unit's, failing on negative slack, a unit with neither (naming the first input that changed) or a block port timed from another clock, outside CI |
| `netlist-reset` | the synthesized default netlist in Icarus from unknown values, checking that every control output is known through reset and initialisation, outside CI |
| `netlist-test` | a short `RandomTest` on the synthesized default netlist with the cell models, outside CI |

`dv/top/soak.py` runs the random top-level tests over many seeds in both
builds, with the power-up seed equal to the run seed, outside CI. On an
earlier tree, before the uncross was split into two units, the unlink unit's
outcome select changed and the last sweep change (an STP aggressor keeps its
lookahead reads first), all 326 runs passed: `RandomTest`, `SessionMixRandomTest`,
`FeatureRandomTest`, `SnapshotRandomTest` and `StateRandomTest` of both builds
and `CallRandomTest` and `DeepUncrossRandomTest` of the default build on
seeds 1 to 20, and longer runs of `RandomTest`, `SessionMixRandomTest` and
`DeepUncrossRandomTest` on seeds 21 to 29. No design fault was found.
Of 46 runs on this tree, 45 passed: `RandomTest`, `SessionMixRandomTest`,
`FeatureRandomTest`, `ShortLevelSweepTest` and `ShortBookPaceRandomTest` of
the default build on seeds 1 to 5, `CallRandomTest`, `DeepUncrossRandomTest`,
`ShortLevelCallTest`, `StateRandomTest` and `SnapshotRandomTest` of the
default build on seeds 1 to 3, and `RandomTest` and `SessionMixRandomTest`
of the reduced build on seeds 1 to 3. Seed 5 of
`ShortBookPaceRandomTest` passed its functional checks and missed its
figure (known issues).

On this tree `.ci/run` was run once on a clean clone with an empty `HOME`
on this 8-core machine, with nothing else running, and passed in 80 minutes:
`lint`, `elab`, `test` (494 passed and the 12 listed expected failures, 50
minutes), `formal`, `coverage` and `mutants` (84 of 84 rows killed). The
commits after the run drop the waiver of mutant row 89, which that run
killed, and change the documents.

## Measured results

Every figure names the target that measured it. The cycle figures come from
the rate tests in `dv/top`, which `make test` runs with every output port
always ready, and which write their figures to `build/PerfTest/perf.txt` and
`build/PerfTest/rates.txt`. Gaps between fills are counted at the book
engine's output and on the journal port, and the worse of the two is given,
except in the rows of tests that set their target on the journal port alone
(`tb_top_pace.py` and `tb_top_move_pace.py`). Their gaps at the book output
above 4 cycles are listed in the known issues.

| Figure | Target | Measured | Met | Measured by |
|---|---|---|---|---|
| Cycles per message at the sequencer output, limit orders with at most one fill, spread over instruments | at most 16 | 11.99 | yes | `make test` (`PerfTest`) |
| The same, every port on one instrument and one price | at most 16 | 11.99 | yes | `make test` (`OneLevelRateTest`) |
| The same, limit IOC orders with one fill that empties its level and a remainder, and filled whole on one level | at most 16 | 15.99 and 14.00 | yes | `make test` (`IocRateTest`) |
| The same, post-only orders, spread and on one level | at most 16 | 10.00 and 10.00 | yes | `make test` (`MessageRateTest`) |
| Cycles per message, cancels and cancel-replaces | none | 15.00 and 38.00 | | `make test` (`MessageRateTest`) |
| Cycles between further fills, one order per level over the whole window, 16 levels of 4 orders, levels with gaps in every leaf word | at most 4 | 4 in each | yes | `make test` (`PerfTest`) |
| The same on the journal port, the last fill before a self-trade stop of the aggressor, the stopping order heading the next level and behind the last order filled in the same level | at most 4 | 4 and 4 | yes | `make test` (`StpStopLastFillTest`) |
| The same, an iceberg refreshing in the middle of a sweep | at most 4 | 4 | yes | `make test` (`RefreshFillTest`) |
| The same, a level alternating plain orders and refreshing icebergs, six and twenty pairs | at most 4 | 4 and 4 | yes | `make test` (`IcebergLevelRateTest`, `LongIcebergLevelRateTest`) |
| The same, a level of icebergs only, each refreshed | at most 4 | 4 | yes | `make test` (`IcebergOnlyLevelRateTest`) |
| The same, the last fill of a sweep that leaves a remainder: market IOC, limit day that rests, limit IOC and limit day stopped at their limit, over 32 levels, seven spread levels and two levels | at most 4 | 4 in each | yes | `make test` (`RemainderSweepRateTest`, `SweepLastFillTest`) |
| The same, the last fill before a self-trade stop, the stopping order behind it in its level and at the next level's head: cancel aggressor, cancel both | at most 4 | 4 in each | yes | `make test` (`SweepStpStopTest`) |
| The same at the book output, every last fill before a self-trade stop marked, also a level of three bids with a bid of the aggressor's group behind them, reached by a level move | at most 4 | 4 | yes | `make test` (`dv/unit/book` `stp_stop_marks`) |
| The same at the book output, cancel-resting self-trade cancels of plain orders and icebergs at the head of a new level and right after another such cancel, in five books (4 cycles more for each cancel between two fills, and at most 4 from the outcome before each cancel), and no fill left open | at most 4 | 4 for each cancel, fills within their allowance, none open | yes | `make test` (`dv/unit/book` `stp_resting_pace`) |
| The same on the journal port, self-trade stops at an iceberg of the aggressor's group, at the head of a level after levels of two and three orders, and on the ask side | at most 4 | 4 in each | yes | `make test` (`StpIcebergStopTest`, `StpDeepLevelStopTest`, `StpAskStopTest`) |
| The same, cancel-resting self-trade stops right after a level move and more fills after them, on bids, on asks and between icebergs (4 cycles more for each cancel between two fills) | at most 4 | 4, 4 and 4 | yes | `make test` (`StpRestingMoveTest`) |
| The same, a long level mixing plain orders, icebergs and self-trade cancels | at most 4 | 5 (1 of 63 further fills late at the book output, none on the journal port) | no | `make test` (`MixedLevelRateTest`, known failing) |
| The same, a sweep that moves on after two fills of a short level of plain orders, bids and asks | at most 4 | 4 | yes | `make test` (`SweepLevelMoveTest`, `dv/unit/book` `level_moves`) |
| The same, a sweep that leaves a level of one plain order for a level headed by an iceberg: market buy, limit buy, and with two plain orders before the iceberg | at most 4 | 4, 4 and 4 | yes | `make test` (`SweepIcebergMoveTest`, `dv/unit/book` `iceberg_moves`) |
| The same, a sweep that moves from a level of one plain order onto an iceberg head after a level of two plain orders, after a level that ends with an iceberg's last slice, and a bid book of 1 and 2, 1, then 1, an iceberg and 1 | at most 4 | 4, 4 and 4, also on the journal port on both sides | yes | `make test` (`IcebergAfterShortLevelTest`, `dv/unit/book` `short_level_moves`) |
| The same at the book output, 64 random books of two to six levels of one to three plain orders and icebergs, no STP group, each swept whole by a market order | at most 4 | 5 (25 of 948 further fills late) | no | `make test` (`dv/unit/book` `short_level_books`, known failing) |
| The same on the journal port, moves onto an iceberg head after one, two and three plain orders on both sides, also onto an iceberg refreshed earlier, and chains of one-order levels alternating plain orders and icebergs | at most 4 | 4 in each | yes | `make test` (`IcebergMoveTest`, `RefreshedIcebergMoveTest`, `ShortLevelChainTest`) |
| The same, limit sweeps whose last fill empties a level in front of empty price slots, and levels of one to three plain orders | at most 4 | 4 in each | yes | `make test` (`GapLastFillTest`, `PlainLevelMoveTest`) |
| The same on the journal port, a fill that empties its level in front of an unread iceberg of the aggressor's group that self-trade prevention cancels, on both sides | at most 4 | 4 and 4 | yes | `make test` (`FillBeforeRestingCancelTest`) |
| The same, resting self-trade cancels at the head of a new level and right after another such cancel, two books on both sides (4 cycles more for each cancel between two fills) | at most 4 | 4 in each | yes | `make test` (`RestingCancelMoveTest`) |
| The same, 48 random books of two to six short levels mixing plain orders and icebergs, with and without orders of the aggressor's STP group under each action, on the suite's seed and power-up seeds 2 and 3 | at most 4 | 4 (none of 283 further fills late) | yes | `make test` (`ShortBookPaceRandomTest`) |
| The same on the journal port, random books on three fixed seeds, swept by limit, market, IOC and FOK orders and uncrossed from pre-open, with icebergs and self-trade cancels (4 cycles more for each cancel between two fills) | at most 4 | 5 in sweeps (1 of 316 fills late) and 6 in uncrosses (2 of 148 late) | no | `make test` (`RandomShapeRateTest`, known failing) |
| Cycles between uncross fills, by book shape (table below) | at most 4 | 2 to 5 | no, where one fill ends an iceberg on each side | `make test` (`dv/unit/book` `test_uncross_fill_rate`, `UncrossEmptyLevelsRateTest` and `WindowUncrossTest`, known failing, and `UncrossIcebergRateTest`, `UncrossSecondFillTest`, `UncrossKilledBookTest`) |
| The same, every fill emptying a level on each side: 30 fills, and the whole window of 256 | at most 4 | 4 and 4 (1,024 cycles for 256 fills) | yes | `make test` (`UncrossEmptyLevelsRateTest`, `WindowUncrossTest`) |
| The same on the journal port, fills that end one-lot icebergs: bid icebergs and ask icebergs against plain orders, on both sides over four levels, last slices in turn, mixed with plain orders, and ahead of a plain order filled in part | at most 4 | 7 and 6, 9, 8, 8, and 9 | no | `make test` (`UncrossOneSideEndsTest`, `UncrossEndsLevelsTest`, `UncrossLastSliceTest`, `UncrossMixedEndsTest`, `UncrossPartialEndTest`, known failing) |
| Cycles between level removes leaving the level index's queue while two walks look up levels | at most 2 | 2.00 | yes | `make test` (`dv/unit/level_index` `removes_beside_walks`) |
| Cycles from sequencer release to the first report beat, one level crossed | at most 48 | 28 | yes | `make test` (`PerfTest`) |
| Cycles that a killed FOK holds the sequence beyond a limit IOC that does not cross, 40 levels, no STP group | at most 176 (the specification's bound) | 54 | yes | `make test` (`FokPassTimeTest`) |
| The same, one level of 24 orders with 6 icebergs, with an STP group | at most 124 | 90 | yes | `make test` (`FokPassTimeTest`) |
| Bulk cancels, cycles per cancelled order (mass cancel, filtered mass cancel, session kill, instrument kill), also on sessions of more than 1,000 orders | at most 4 | 4.00 for each, worst gap 4 | yes | `make test` (`BulkCancelRateTest`, `FullSessionBulkRateTest`) |
| Bulk cancels whose every cancel removes its side's best level, cycles from the input record to the mass-cancel-done: 100 bids, 150 bids and 150 asks, the same 300 by a session kill | at most 428, 1,236 and 1,234 (the specification's bound) | 413, 1,213 and 1,214, every cancel 4 cycles after the one before | yes | `make test` (`BulkCancelPaceTest`) |
| The same in the book engine, cycles from taking the item to its last outcome | at most 430, 1,234 and 1,236 | 415, 1,215 and 1,216 | yes | `make test` (`dv/unit/book` `test_bulk_best_levels`) |
| Bulk cancels, cycles per order skipped by a filtered mass cancel | at most 2 (the specification's bound) | 1.03, and 2.40 with one order in each ownership word | yes, no with one order a word | `make test` (`BulkCancelRateTest`, `dv/unit/book` `test_bulk_pace`) |
| Uncross of a book crossed on all 512 ticks, command to first fill | at most 1,744 (the specification's search bound and 20 cycles) | 1,721 | yes | `make test` (`dv/unit/book` `whole_window`) |
| Total storage at full size, every memory bit | at most 3 Mbit | 3,652,788 bits (3.484 Mbit) | no | `make synth` (its storage step, `syn/storage_report.py`) |
| Of that, the state that sizes a partition | | 3,075,337 bits (2.933 Mbit) | | the same |
| Of that, message buffers (ingress, egress, output FIFOs) | | 573,670 bits (0.547 Mbit) | | the same |
| Line and branch coverage, cover points | at least 90 % | 99.6 % of lines (7,422 of 7,455), 97.9 % of branches (2,823 of 2,884), 76 of 76 cover points | yes | `make coverage` |
| Planted mutants, every row of `dv/mutants/mutants.tsv` | every row killed or waived with a reason, at most two waived | 84 of 84 killed | yes | `make mutants` |

The reduced build holds 3,649,842 memory bits.

Uncross fills, cycles between two fills in the engine, from
`dv/unit/book/test_uncross.py` in `make test` (`test_uncross_fill_rate`):

| Book shape | Worst | Target met |
|---|---:|---|
| Every fill empties a level on both sides, 10 fills | 4 | yes |
| Whole window, 256 fills | 4 | yes |
| Deep levels | 4 | yes |
| Bid icebergs refreshing, ask icebergs refreshing | 4 and 4 | yes |
| A level of icebergs taking turns at the head, first pass, and eight of them, so that the keep of four fills, also with a plain order among them | 4 and 4 | yes |
| The first fill empties the best bid level and an unread iceberg heads the next, six and three levels a side, also after earlier books were killed | 4 | yes |
| A bid and an ask iceberg, each alone on its level, ended by one fill | 5 | no |
| Self-fills | 2 | yes |
| End of a volatility interruption | 2 | yes |

`UncrossIcebergRateTest` (icebergs heading four levels on each side) gives a
worst gap of 4 on the journal port, and `UncrossSecondFillTest` and
`UncrossKilledBookTest` (a level move onto an unread iceberg head right after
the first fill, on a fresh book and after an earlier book on the instrument
was killed) 4 between every two fills.
`UncrossIcebergEndsTest` (one-lot icebergs showing their whole quantity at the
head of both sides) gives 9 between fills and 7 between the first two.

## Synthesis and layout

The block is laid out unit by unit, because the top has about 400,000 cells
after synthesis. `make pnr` lays out every unit in `AME_PNR_UNITS` of
`syn/config.mk` with the stock OpenROAD flow on ASAP7, each synthesized flat
from the same sources as the top, from one configuration and one SDC
(`syn/constraint.sdc`). The units are `ame_regs`, `ame_ingress`,
`ame_sequencer`, `ame_session`, `ame_order_map`, `ame_order_store`,
`ame_egress`, `ame_report`, `ame_journal`, `ame_trading_ctrl`, and the parts
of the level index (`ame_level_dir`, `ame_level_pool`, `ame_level_stream`,
`ame_level_summary`, `ame_level_best`, `ame_level_leaf`, `ame_level_entry`,
`ame_level_pipeline`) and of the book engine (`ame_match_front`,
`ame_match_sweep`, `ame_match_unlink`, `ame_match_uncross_fill`,
`ame_match_uncross_heads`, `ame_match_cmd`, `ame_match_order`,
`ame_match_replace`, `ame_match_rest`, `ame_match_ctrl`,
`ame_match_snapshot`, `ame_auction`, `ame_match_share`). Each port has a
maximum delay of 40 % of the 2,500 ps period for the neighbour and the wire,
15 % for an input driven from a register, and measured arrivals on the order
store answer path and the walked summary word, with the neighbour's clock-to-output as the minimum delay
(`doc/physical_design.rst`). Every unit is built with the parameters that the
default build gives it, which `make unit-params` checks. The flip-flops that
drive the block's inputs and take its outputs must be clocked at the units'
clock insertion delay, from which the block's ports are timed.

A build machine keeps no work folder from one day to the next, and all 31
layouts take more than a day, so the timing models of every signed-off
layout are committed in `syn/models` (`make model-commit AME_UNIT=<unit>`).
Each unit's models carry a stamp of what its layout was made from, a
SHA-256 over every RTL file that elaborating the unit alone reads, its
parameters and defines, `syn/config.mk`, the unit's own part of
`syn/constraint.sdc`, the scripts of `syn/` that its layout runs and the
flow's scripts, platform and tool versions (`syn/model_stamp.py`). The stamp lists each input with its own
hash. `make sta-top` takes the committed models of a unit without a layout
on the machine only while their stamp is that of the tree, so a change to
any of these inputs calls for a new layout of every unit that reads it.
The models of `ame_level_best`, `ame_level_leaf`, `ame_match_snapshot`,
`ame_auction`, `ame_match_rest`, `ame_egress`, `ame_ingress` and
`ame_sequencer` are committed so far, from layouts of this tree. The other
units in the table below were laid out before models were committed, and
their work folders are gone, so they need a layout again before
`make sta-top` can time them.

The table gives every unit with a finished layout whose RTL, constraints and
flow settings have not changed since, from `make pnr-report` (slack in ps, WC
the slow and BC the fast corner). Every such unit meets every check. The
first seventeen rows were laid out on this tree as it stands, with the 30 ps
hold margin of `syn/config.mk`. `ame_order_map`, `ame_level_leaf`,
`ame_trading_ctrl`, `ame_order_store`, `ame_match_uncross_fill` and
`ame_level_stream` were laid out earlier in this tree's history and
`ame_sequencer` on an earlier tree, each after the last change that touches
it, and their work folders are not kept.

| Unit | Cells | Area (um2) | Util. | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|
| ame_regs | 12,221 | 1,670 | 44 % | +544.5 | +51.7 | +1011.6 | +29.3 | 0 | 0 |
| ame_ingress | 7,533 | 2,672 | 42 % | +567.9 | +53.2 | +1047.0 | +15.7 | 0 | 0 |
| ame_egress | 4,453 | 3,442 | 41 % | +507.2 | +57.4 | +1006.3 | +23.0 | 0 | 0 |
| ame_session | 15,991 | 2,339 | 43 % | +481.8 | +48.1 | +1034.4 | +31.5 | 0 | 0 |
| ame_journal | 11,095 | 3,201 | 41 % | +795.2 | +31.5 | +1156.2 | +12.4 | 0 | 0 |
| ame_auction | 7,630 | 1,186 | 43 % | +1012.3 | +32.1 | +1284.9 | +28.2 | 0 | 0 |
| ame_level_pool | 5,121 | 34,604 | 31 % | +199.9 | +68.8 | +859.7 | +36.4 | 0 | 0 |
| ame_level_dir | 10,519 | 12,623 | 41 % | +296.3 | +41.7 | +975.0 | +29.9 | 0 | 0 |
| ame_level_summary | 27,094 | 3,304 | 42 % | +66.4 | +48.7 | +433.6 | +37.1 | 0 | 0 |
| ame_level_best | 1,417 | 202 | 45 % | +1098.0 | +49.6 | +1320.4 | +31.0 | 0 | 0 |
| ame_level_entry | 4,536 | 553 | 47 % | +53.2 | +54.5 | +295.7 | +33.8 | 0 | 0 |
| ame_level_pipeline | 7,417 | 1,037 | 46 % | +152.2 | +41.3 | +341.3 | +30.3 | 0 | 0 |
| ame_match_snapshot | 1,646 | 152 | 44 % | +214.9 | +46.9 | +368.7 | +31.6 | 0 | 0 |
| ame_match_rest | 3,569 | 388 | 49 % | +110.5 | +39.6 | +315.1 | +30.1 | 0 | 0 |
| ame_match_ctrl | 6,808 | 836 | 44 % | +94.7 | +50.0 | +316.5 | +32.9 | 0 | 0 |
| ame_match_unlink | 31,853 | 4,418 | 41 % | +10.6 | +45.0 | +269.5 | +29.9 | 0 | 0 |
| ame_report | 22,702 | 4,803 | 42 % | +463.4 | +50.0 | +1020.1 | +14.6 | 0 | 0 |
| ame_order_map | 18,494 | 60,165 | 40 % | +87.1 | +82.8 | +863.4 | +28.9 | 0 | 0 |
| ame_level_leaf | 3,102 | 3,261 | 41 % | +180.9 | +54.8 | +356.7 | +33.5 | 0 | 0 |
| ame_trading_ctrl | 30,334 | 5,667 | 42 % | +91.6 | +36.2 | +805.8 | +19.2 | 0 | 0 |
| ame_order_store | 23,913 | 118,764 | 72 % | +39.1 | +80.4 | +127.6 | +32.0 | 0 | 0 |
| ame_match_uncross_fill | 17,012 | 2,278 | 44 % | +20.8 | +39.8 | +240.7 | +29.9 | 0 | 0 |
| ame_level_stream | 27,416 | 3,655 | 41 % | +49.3 | +32.6 | +344.6 | +26.8 | 0 | 0 |
| ame_sequencer | 39,696 | 5,138 | 44 % | +14.4 | +36.5 | +315.1 | +25.8 | 0 | 0 |

So 24 of the 31 units have a valid layout. The other seven have none:
`ame_match_sweep`, `ame_match_share` and `ame_match_uncross_heads`, and
`ame_match_front`, `ame_match_order`, `ame_match_replace` and `ame_match_cmd`,
whose RTL changed after their layouts on this tree (the order path's start and
the level channel's skid register in `doc/physical_design.rst`). A unit takes 10 to 90 minutes on a quiet machine,
and the largest need up to 12 GB while routing, so only two fit on a build
machine at once, and none beside a full test run.

Layouts that did not pass, and what was changed after them:

| Unit | Result | Cause and change |
|---|---|---|
| ame_match_unlink | WC setup -39.1 ps | `lx_ready_i` reached every outcome bit through the outcome select, 539 ps from port to port. The select now follows the busy register |
| ame_match_unlink | WC setup -12.5 ps | `msg_i` reached `tc_read_instr_o` through the mass cancel's filter compare, and `store_ready_i` reached `store_req_o` and `lx_req_o`, because the single engine set its requests only when the channels were ready and chose the free's request by the free's push. The requests now come from the state alone, and the filter verdict is held with each bulk slot (`make synth-unit`: +74.6 ps, was +26.9) |
| ame_match_unlink | WC setup -27.6 ps | The third layout, on the RTL above, missed from `store_rsp_raw_i` through the bulk engine's extension read on arrival to `store_req_o`. That port takes the order store's answer straight from the store's response register, so it now has the store's measured arrival, like the share's input. Its routed database timed again with that constraint gives +7.4 ps |

The fourth layout of `ame_match_unlink`, on the new constraint, passes
(table above).

Setup slack after `make synth-unit` of the units without a valid layout,
against their port budgets, with no wires and no clock tree:

| Unit | Cells | Worst setup slack |
|---|---:|---:|
| ame_match_sweep | 23,879 | +31.6 ps |
| ame_match_uncross_heads | 36,601 | +191.7 ps |
| ame_match_share | 16,156 | +33.5 ps |
| ame_match_front | 4,501 | +165.7 ps |
| ame_match_order | 6,463 | +39.0 ps |
| ame_match_replace | 1,794 | +97.9 ps |
| ame_match_cmd | 4,135 | +262.1 ps |

The sweep's worst path runs from `store_got_i` to `map_push_o`. Its walk's
ready used to wait on `store_ready_i` through the level move and missed by
2.0 ps, and it is now decided from the lookahead's registers. The sweep has
not been laid out on this tree. `make synth` was not run on this tree, so the
cells, area and setup slack of the whole top are not given here.

## Known issues

Each line is a missed target, a failing test or a known weakness, with its
reason. The tests of a missed figure stay in `make test`, listed in
`dv/top/test_top.py` and in their unit test files, as expected failures of
that figure alone: they raise `FigureMiss` after all their functional checks
have passed, and any other failure of them fails.

- The total storage at full size is 3,652,788 bits (3.484 Mbit), above the
  3 Mbit target (`make synth`, storage step). The state that sizes a
  partition takes 2.933 Mbit of it. The ingress buffers (8 x 64 messages) and
  the egress queues (8 x 256 reports) that the requirements size take
  557,056 bits, so meeting the target needs a smaller order-ID map (it keeps
  whole keys, 964,608 bits) or level pool, or reports queued in fewer bits,
  and none of these has been designed.
- Further fills of a long level that mixes plain orders, icebergs and
  self-trade cancels come up to 5 cycles apart at the book output (1 of 63
  further fills late, `MixedLevelRateTest`), and 4 on the journal port. The
  late fill is of an iceberg right behind a plain order. A chase unit holds
  two orders ahead, so such an iceberg is read a cycle late. A deeper chase
  was tried and not landed, because it broke a level list in a random
  uncross test and the sweep's timing.
- Random books of short levels with no STP group give further fills up to 5
  cycles apart at the book output, 25 of 948 late (`short_level_books` in
  `dv/unit/book`). The late books take two shapes. A first level of one plain
  order is filled at once, and the iceberg heading the next level is filled
  5 cycles later, because the first fill does not wait for that head. An
  iceberg that is the third order of a level is read a cycle late, because a
  chase unit holds two orders ahead, as in `MixedLevelRateTest`.
- The second fill of a sweep can come up to 8 cycles after the first at the
  book output, where the first levels hold one order each and an iceberg
  follows: 8 in the sparse ask chain of `ShortLevelChainTest`, 6 in
  `IcebergMoveTest`, `RefreshedIcebergMoveTest` and `ShortBookPaceRandomTest`.
  The first fill of a message is always left open, so the report stage holds
  its trade record until the second fill, and the journal port keeps 4 in all
  of these. Sending the first fill at once would show these gaps on the
  journal port. These tests set their target on the journal port alone.
- `ShortBookPaceRandomTest` keeps 4 on the journal port on the suite's
  seeds, but `dv/top/soak.py` on run seeds 1 to 5 gave 5 on seed 5 (single
  books with gaps of 5 and 6). The late books were not traced.
- Random book shapes give further fills up to 5 cycles apart on the journal
  port, 1 of 316 late in sweeps, and up to 6 with 2 of 148 late in uncrosses
  (`RandomShapeRateTest`, with `COVERAGE=0`). The late fills take the shapes
  above: a long level mixing icebergs and cancels, and uncross fills that end
  icebergs.
- Random call books give single uncross gaps of 5 to 7 cycles. A run of 160
  books on the book engine testbench with every output ready (8 to 48 orders
  over 9 ticks, half of them icebergs, about 7,000 fills), made by hand
  outside `make test`, gave 66 such gaps, 54 of them 5. A fill can need up to
  4 store requests on each side while 4 cycles leave room for 4 in all. For
  example, a bid and an ask iceberg that each end alone on their levels in
  the same fill take four frees (main records and extensions), and with one
  read for the fill after, the next fill comes 5 cycles later
  (`icebergs_done`, known failing). Deferring the extension frees to the end
  of the uncross could avoid this and has not been designed.
- Uncross fills that end an iceberg on both sides, with an unread iceberg
  behind each head, come up to 9 cycles apart, and the second 7 cycles after
  the first (`UncrossIcebergEndsTest`). Each such fill needs four frees (main
  record and extension on each side) and four reads (main record and
  extension of the iceberg each head takes on) on the order store, which
  takes one request a cycle, so no read-ahead brings it to 4 cycles. It would
  need both records of an iceberg freed in one request and read in one, or a
  second store port. A design that frees both records in one request and
  reads the next extension in the same request as a free has been built
  twice. The second build forms the merged request from registers, so
  `ame_match_uncross_heads` met its port budget (+37.6 ps in
  `make synth-unit`, with the carried read's hold-off timed as a registered
  input), and it brought `icebergs_done` to 4 and these top-level shapes to
  5, 5 and 5, 5, 4 and 7, 6, and 5 and 5 in the order below, with one gap of
  5 left where the last pair free of a fill goes out in the next decision
  cycle. It has not been taken into this tree, because the free-list proof
  with the pair free in its harness did not get past step 28 of 40 in 42
  minutes with bitwuzla, nor past step 25 in 6 minutes with yices, and the
  random uncross tests were not run on it. The same cause gives
  further shapes. One-lot icebergs ending on one side against plain orders on
  the other give gaps up to 7 (`UncrossOneSideEndsTest`), icebergs ending on
  both sides at four levels up to 9 (`UncrossEndsLevelsTest`), last slices of
  two-slice icebergs ending in turn before a move to a level of unread
  icebergs up to 8 (`UncrossLastSliceTest`), ending icebergs mixed with plain
  orders up to 8 (`UncrossMixedEndsTest`), and ending icebergs ahead of a
  plain order filled in part up to 9 (`UncrossPartialEndTest`).
- The bound of a bulk cancel keeps 2 cycles per ownership word for a session
  spread thinly over the handles. A session with one order in each ownership
  word takes 2.40 cycles per skipped order, because every order needs a find.
  A session of icebergs only is cancelled at a mean of 5 cycles an iceberg
  with gaps up to 10, within the specification's 4 and 2 more per iceberg.
- No test moves a directory entry by a cuckoo kick while a walk lookup is in
  flight or while a remove that carries the place a walk found waits in the
  queue. Two mutants aimed at that case survived and are not in the table.
- A remainder that the book refuses to rest after a fill keeps its own
  cancel record. At the top level only `MapRefusalTest` and
  `DirectoryRefusalTest` reach that case (`MAP_FULL` and `LEVEL_FULL`), and
  the random tests on seeds 1 to 20 of every random test reach none.
- The uncross issue unit forms its own store frees rather than going
  through `ame_match_free`, because it needs up to four frees in a fill,
  interleaved with its link writes, which the free unit does not take.
- A filtered mass cancel reads every order of the session and never walks the
  instrument's own levels, because the engine keeps no count of resting
  orders per instrument.
- A slow-consumer request of a connection whose port has been enabled again
  before the request reached the event queue is dropped, and the old
  connection ends without a disconnected report.
- Only new orders overlap in the book engine. Cancels, replaces, mass
  cancels, events and commands wait for the order ahead.
- After a `TICK_INTERVAL` write, or a step of `time_i` across two or more
  multiples, the timer takes up to 140 cycles to work out its next multiple,
  and holds back releases stamped past it until then.
- The level-list proofs are bounded (`formal/level_list.sby` to depth 23, and
  28 with icebergs; `formal/book_list.sby` from an empty book to depth 21).
  Head, middle and tail unlinks and the refreshes are only shown reachable
  from a preloaded book, and are checked in simulation by the list check
  bound into every top-level test. The sequencer and free-list proofs are
  bounded at depths 16 and 40, and the free-list proof leaves out the pair
  write of the order store.
- The gate-level checks are zero-delay and cover one seed of `RandomTest`
  with 20 messages per port. Started with its flip-flops unknown, the
  gate-level random test stops on unknowns spread by reconvergent logic
  (`doc/physical_design.rst`), so it starts them from random values.
- `EGRESS_DROP` can lag a flush by up to 256 cycles, because the egress
  queue counts its flushed and dropped reports one a cycle.
- At the top level the order-ID map and the level directory are filled only
  in one corner, with keys chosen from their hashes. The full paths with
  ordinary keys are tested only in the book engine testbench.
- `make pnr` has passed 24 of the 31 units on this tree or an unchanged
  earlier one (see Synthesis and layout). `ame_match_sweep` meets its port
  budgets in `make synth-unit` and has not been laid out.
  `ame_match_share` and `ame_match_uncross_heads` have no finished layout,
  and `ame_match_front`, `ame_match_order`, `ame_match_replace` and
  `ame_match_cmd` have none of their current RTL.
  `ame_match_unlink` passes with 10.6 ps of slow-corner setup slack, in its
  fourth layout. `ame_order_store`
  passes with 39.1 ps of slow-corner setup slack, nearly all of it on
  `rsp_o`, which moved by tens of picoseconds with the clock tree's
  clustering settings.
- `make sta-top` fails until every unit has a layout or committed models
  of this tree. Its script was last
  run by hand on 17 units laid out on this tree, four of them
  (`ame_match_front`, `ame_match_order`, `ame_match_replace` and
  `ame_match_cmd`) before their RTL changed, and gives the rest of this line.
  Every reset load with a model meets recovery and
  removal at both corners, with the reset synchronizer clocked at the latest
  unit's insertion delay (629.5 ps at WC, from `ame_level_pool`). Block
  inputs of `ame_regs`, `ame_ingress`, `ame_egress` and `ame_journal` miss
  hold by up to 108.1 ps (WC) and 56.2 ps (BC), because `io_clock` stays at
  the root until all five units on the ports have models. The two chains
  that missed setup in that run, from the front stage's `done_o` through the
  order and replace units into `ame_match_ctrl` (by 379.5 ps) and through the
  level channel's ready (by up to 95.5 ps, with netlist models of six more
  units), are gone from the RTL by the sums of the `make synth-unit`
  netlists with 100 ps per boundary. The script has not been run since
  (`doc/physical_design.rst`).
- `ame_match_uncross_issue` misses its port budget alone from port to port,
  and is not a layout unit. Timed inside `ame_match_uncross_fill` it meets
  setup.

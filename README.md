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
  order while the order ahead of it sweeps or rests, with hazards found by
  instrument and map key.
- The auction uncross: the price search (`ame_auction`) and the execution
  (`ame_match_uncross`), which fills the best bid head against the best ask
  head at the uncross price.
- Execution reports, market data (levels, trades, states, snapshots) and the
  journal, with per-port 256-entry egress queues and high-water disconnect.
- APB4 register file with counters and a sequenced command queue.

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
| `formal` | bounded proofs in SymbiYosys of the sequencer's release order, the free list and the level lists under insert, unlink and iceberg refresh (`formal/`) |
| `coverage` | the same suite with line, branch and cover-point coverage, gated at 90 % (`dv/coverage_report.py`, waivers with reasons in `dv/coverage_waivers.txt`) |
| `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test |
| `synth` | synthesis of both builds in the OpenROAD flow on ASAP7 (`syn/config.mk`), their cells and storage, the cells of each unit, and setup timing of the default netlist |
| `pnr` | the stock OpenROAD flow to layout, outside CI |

The test plan is in `doc/test_plan.rst`.

## Measured results

Every figure below names the target that measured it. The cycle figures come
from `PerfTest` in `dv/top`, which `make test` runs and which writes them to
`build/PerfTest/perf.txt`. Synthesis figures are from `make synth` (the flow's
synthesis step on ASAP7 with the fakeram macros as black boxes) and the
storage report that it runs.

| Figure | Target | Measured | Target met | Measured by |
|---|---|---|---|---|
| Cycles per message at the sequencer output, limit orders with at most one fill, spread over instruments | at most 16 | 11.92 | yes | `make test` (`PerfTest`) |
| Cycles per message at the sequencer output, limit orders with at most one fill, every port on one instrument and one price | at most 16 | 19.37 | no | `make test` (`OneLevelRateTest`, known failing) |
| Cycles between further fills, one order per level across the whole 512-tick window | at most 4 | 4 (mean 4.00) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, 16 levels of 4 orders | at most 4 | 4 (mean 2.86 at the book, 4.00 at the journal) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, levels with gaps in every leaf word | at most 4 | 4 (mean 4.00) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, an iceberg refreshing in the middle of a sweep | at most 4 | 8 (mean 4.36) | no | `make test` (`RefreshFillTest`, known failing) |
| Cycles from sequencer release to the first report beat, one level crossed | at most 48 | 14 | yes | `make test` (`PerfTest`) |
| Cycles between uncross fills in the engine | at most 4 | 4 to 11 by book shape (below) | no | `make test` (`dv/unit/book`, `test_uncross_fill_rate`, known failing) |
| Uncross of a book crossed on all 512 ticks on both sides, command to first fill | at most 1,064 for the search | 1,714 | no | `make test` (`dv/unit/book`, `whole_window`) |
| Storage of the state that sizes a partition | at most 3 Mbit | 3,073,936 bits (2.932 Mbit) | yes | `make synth` |
| Message buffers (ingress, egress, output FIFOs) | | 578,354 bits (0.552 Mbit) | | `make synth` |
| All memory bits | | 3,638,566 bits (3.470 Mbit) | | `make synth` |
| Flip-flops outside memories | | 62,305 | | `make synth` |
| Cells, macros, area | | 489,288 cells with 113 macros, 322,162 um2 | | `make synth` |
| Worst setup slack of the synthesized netlist, slow corner | 0 or more | not measured on this RTL (+398.5 ps on the RTL before this release's new engines) | unknown | `make synth` |
| Line and branch coverage | at least 90 % | 99.5 % of lines, 96.9 % of branches, 37 of 37 cover points | yes | `make coverage` |

The uncross figures come from the logs of `dv/unit/book/test_uncross.py`
(`build/sim/uncross_units`). Between two fills the engine takes 7 cycles
when every fill empties a level on both sides (8 on the whole window), 5 with
several orders per level, 10 to 11 with icebergs refreshing and 4 on a
self-fill. On the whole window the engine takes 1,714 cycles from the command
to the first fill and 1,794 more to the auction message.

The storage and cell rows come from the synthesis step of `make synth` on
the default build of this release's RTL as it stood before the last change
to the internal event queue (which only took logic out), with the units kept
as hierarchy (the per-unit cell table is written to
`build/synth/ame_default-units.txt`; the trading controller is the largest
unit at 113,615 cells). The timing step and the synthesis of the reduced
build had not finished when this release was cut, so the setup slack is not
known on this RTL and the removal of the reduced build's hardware is not
shown by a figure. The instrument table's constant iceberg field is still
counted in the storage report, which makes the partition state 320 bits
higher than the netlist holds.

The setup slack comes from `syn/synth_timing.tcl` on the synthesized netlist
after the flow's design repair, at the slow corner with a 2,500 ps clock. It
has no wires, no clock tree, and paths from the synchronized reset are left
out until the reset tree exists. Hold and the fast corner are not checked
there, and layout (`make pnr`) has not been run.

## Known issues

Each line is a known weakness or a missed target of this release, with its
reason. The top-level tests that fail on them are listed in `dv/top/test_top.py`
and run in CI as expected failures.

- New orders overlap in the book engine, but an order on the instrument of
  the order ahead waits until that one is done and the level index is idle,
  so the mix on one instrument and one price runs at 19.37 cycles a message
  (`OneLevelRateTest` fails; it was 15.93 before the overlap). Cancels,
  replaces, mass cancels, events and commands do not overlap.
- The first fill of an iceberg reached through the link of a plain order
  comes 8 cycles after the fill before it, because the main record and then
  its extension are read one after the other (`RefreshFillTest` and
  `dv/unit/book` `iceberg_refresh` fail). A level move onto an iceberg head
  takes 5 cycles.
- The uncross execution misses 4 cycles per fill: a fill that empties a
  level on each side waits for two level removes, and a new iceberg head is
  read with its extension one after the other (`test_uncross_fill_rate`
  fails). The uncross of a book crossed over the whole window takes 1,714
  cycles to its first fill against the 1,064 cycles the specification states
  for the search, and the difference was not analysed.
- The FOK pass with an STP group takes 4 cycles per order it visits and 2
  more per iceberg, because it reads an iceberg's extension as well.
- After a `TICK_INTERVAL` write, or a step of `time_i` across two or more
  multiples, the timer takes up to 140 cycles to work out its next multiple.
  Port messages and internal events stamped after the write or the step still
  enter on time, but are released only once it is done.
- A slow-consumer request raised after a port-up of the same port has
  entered the internal event queue is sequenced after it, so software must
  wait for the slow-consumer event before it enables the port again.
- The build options remove the auction and snapshot engines, the iceberg
  shifts, the worst-first walks, the auction and snapshot formatting and the
  STP configuration by generate blocks. In the match engines (`ame_match_sweep`,
  `ame_match_order`, `ame_match_entry`, `ame_match_rest`, `ame_match_unlink`,
  `ame_match_cmd`) the iceberg, STP, auction and snapshot registers are still
  only gated by their parameter, which synthesis removes but the RTL does not
  show.
- The interruption counts of the trading controller stay in the build
  without the auction, because there an interruption still takes cancels
  only and ends on a tick.
- `ame_match.sv`, `ame_match_sweep.sv` and `ame_match_uncross.sv` hold more
  than 600 lines of logic and should be split.
- The level-list proof is bounded (8 handles and 2 lists to depth 26, 4
  handles with icebergs to depth 32) and drives the store and pool with the
  engines' request sequences from a harness, not the engines themselves. The
  end links of a list are never null, because every 14-bit value is a handle,
  and the proof task that asks for null ends (`ends` in
  `formal/level_list.sby`) fails and is not run by `make formal`.
- The proofs of the sequencer (depth 16, two ports, 8-bit stamps) and the free
  list (depth 44, 8 handles) are bounded.
- The setup slack of this release's netlist was not measured, because the
  timing step of `make synth` runs after both builds and had not finished.
  The new engines (front stage, uncross, FOK pass, lookahead) add paths from
  store responses through compares, so the +398.5 ps of the earlier RTL does
  not carry over.
- Layout (`make pnr`) has not been run, and the synthesized top has about
  490,000 cells, so it will have to be laid out unit by unit.
- A silent port is declared dead 5 to 13 cycles after its silence bound has
  passed, because the sequencer checks one port per cycle.
- `EGRESS_DROP` can lag a flush by up to 256 cycles, because drop pulses are
  paid out one per cycle, and a reset loses those not yet paid out.
- A limit IOC with one fill needs 18 journal beats, so IOC traffic with one
  fill runs at 18 cycles a message when the journal is the limit.
- At the top level the order-ID map and the level directory are filled only
  in one corner, with keys chosen from their hashes (`MapFullTest`,
  `DirectoryFullTest`), and the order store and level pool are filled from
  the ports (`StoreFullTest`, `LevelPoolFullTest`). The map and directory
  full paths with ordinary keys are tested only in the book engine testbench.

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
  head at the uncross price.
- Execution reports, market data (levels, trades, states, snapshots) and the
  journal, with per-port 256-entry egress queues and high-water disconnect.
- APB4 register file with counters and a sequenced command queue.
- Build options for the auction, icebergs, self-trade prevention and
  snapshots, each removing its hardware by generate blocks. The build with
  all four removed rejects every message and command that needs them.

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
| Cycles per message at the sequencer output, limit orders with at most one fill, spread over instruments | at most 16 | 11.93 | yes | `make test` (`PerfTest`) |
| Cycles per message at the sequencer output, limit orders with at most one fill, every port on one instrument and one price | at most 16 | 11.81 | yes | `make test` (`OneLevelRateTest`) |
| Cycles between further fills, one order per level across the whole 512-tick window | at most 4 | 4 (mean 4.00) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, 16 levels of 4 orders | at most 4 | 4 (mean 2.86 at the book, 4.00 at the journal) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, levels with gaps in every leaf word | at most 4 | 4 (mean 4.00) | yes | `make test` (`PerfTest`) |
| Cycles between further fills, an iceberg refreshing in the middle of a sweep | at most 4 | 8 (mean 4.36) | no | `make test` (`RefreshFillTest`, known failing) |
| Cycles from sequencer release to the first report beat, one level crossed | at most 48 | 14 | yes | `make test` (`PerfTest`) |
| Cycles between uncross fills in the engine | at most 4 | 4 to 11 by book shape (below) | no | `make test` (`dv/unit/book`, `test_uncross_fill_rate`, known failing) |
| Uncross of a book crossed on all 512 ticks on both sides, command to first fill | at most 1,064 for the search | 1,714 | no | `make test` (`dv/unit/book`, `whole_window`; `WindowUncrossTest`, known failing) |
| Storage of the state that sizes a partition | at most 3 Mbit | 3,073,592 bits (2.931 Mbit) | yes | `make synth` |
| Message buffers (ingress, egress, output FIFOs) | | 578,354 bits (0.552 Mbit) | | `make synth` |
| All memory bits | | 3,638,566 bits (3.470 Mbit) | | `make synth` |
| Flip-flops in the netlist, default and reduced build | | 75,046 and 70,652 | | `make synth` |
| Cells, macros, area, default build | | 494,234 cells with 113 macros, 322,482 um2 | | `make synth` |
| Cells, macros, area, build with all four options removed | | 464,794 cells with 113 macros, 318,527 um2 | | `make synth` |
| Worst setup slack of the synthesized default netlist, slow corner | 0 or more | +436.2 ps (on the RTL before this release's last changes, below) | yes, not on the final RTL | `make synth` |
| Line and branch coverage | at least 90 % | 99.5 % of lines, 96.9 % of branches, 37 of 37 cover points | yes | `make coverage` |

The uncross figures come from the logs of `dv/unit/book/test_uncross.py`
(`build/sim/uncross_units`). Between two fills the engine takes 7 cycles
when every fill empties a level on both sides (8 on the whole window), 5 with
several orders per level, 9 to 11 with icebergs refreshing and 4 on a
self-fill. On the whole window the engine takes 1,714 cycles from the
command to the first fill: about 650 to total the asks and 1,029 for the
merge of both sides at one level read a cycle. The specification now states
the bound of that search as built (1,724 cycles on the whole window), and the
1,064 cycles the design set out to meet are listed as missed. The execution
then takes 1,794 cycles to the auction message, which is 255 fills at 7
cycles.

The synthesis rows come from `make synth` on the RTL as it stood before this
release's last changes (the merged front stage, the tick release slot, the
uncross and sweep splits, the generate blocks in the match engines and the
uncross flag fix). The per-unit tables below are written to
`build/synth/ame_default-units.md` and `build/synth/ame_reduced-units.md`.
The storage report counts what the netlist holds, after the same clean-up of
constant table fields that synthesis does.

| Unit | Cells, default | Cells, reduced | Flip-flops, default | Flip-flops, reduced | Macros |
|---|---:|---:|---:|---:|---:|
| ame_trading_ctrl | 113,636 | 109,918 | 14,712 | 14,387 | 0 |
| ame_level_index | 69,778 | 70,295 | 8,058 | 8,056 | 42 |
| ame_match | 61,587 | 34,724 | 9,399 | 5,469 | 0 |
| ame_journal | 55,145 | 55,145 | 8,862 | 8,862 | 4 |
| ame_ingress (8) | 52,510 | 52,512 | 10,792 | 10,792 | 8 |
| ame_sequencer | 39,704 | 39,771 | 5,900 | 5,900 | 0 |
| ame_egress (8) | 28,032 | 28,032 | 6,056 | 6,056 | 8 |
| ame_order_store | 19,846 | 19,777 | 2,505 | 2,505 | 34 |
| ame_report | 14,531 | 14,247 | 2,376 | 2,334 | 0 |
| ame_session | 14,522 | 14,144 | 2,906 | 2,819 | 0 |
| ame_order_map | 14,414 | 15,637 | 1,520 | 1,520 | 17 |
| ame_regs | 10,523 | 10,586 | 1,958 | 1,950 | 0 |

The setup slack comes from `syn/synth_timing.tcl` on the synthesized netlist
after the flow's design repair, at the slow corner with a 2,500 ps clock. It
has no wires, no clock tree, and paths from the synchronized reset are left
out until the reset tree exists. Hold and the fast corner are not checked
there, and layout (`make pnr`) has not been run.

## Known issues

Each line is a known weakness or a missed target of this release, with its
reason. The top-level tests that fail on them are listed in `dv/top/test_top.py`
and run in CI as expected failures.

- Only new orders overlap in the book engine. Cancels, replaces, mass
  cancels, events and commands wait for the order ahead, and a replace also
  waits for the level index to go idle.
- The first fill of an iceberg reached through the link of a plain order
  comes 8 cycles after the fill before it (target 4, missed after three
  designs). A store read takes 3 cycles from request to use and an iceberg is
  two linked records, so its extension is read 6 cycles after the plain
  order's record. A level that alternates plain orders and icebergs needs 9
  cycles of dependent reads per two fills, so one order of read-ahead cannot
  meet 4 cycles in every shape. A lookahead that also reads the head's
  successor and its extension would meet it in the tested shapes and was not
  built. A level move onto an iceberg head takes 5 cycles. `RefreshFillTest`
  and `dv/unit/book` `iceberg_refresh` fail.
- The uncross execution misses 4 cycles per fill (7 when every fill empties a
  level on both sides, 5 with deep levels, 9 to 11 with icebergs, after two
  designs). The level index takes a remove at most every 3 cycles, because it
  blocks behind any modifying request, and removes queued behind the fills
  lose the walk's quick answer for the new best level and were slower (16 to
  22 cycles). Back-to-back removes in the level index, a prefetched next head
  per side and a prefetched iceberg extension would be needed.
  `test_uncross_fill_rate` fails.
- The uncross search of a book crossed over the whole window takes 1,714
  cycles to the first fill against the 1,064 the design set out to meet,
  because a price with a level on both sides costs two level reads and the
  ask total reads 4 levels every 5 cycles. Keeping the ask totals in a
  512-entry RAM so the merge walks only the bids would meet it.
  `WindowUncrossTest` fails on this and on the fill spacing of the market
  data port (7.0 cycles against 6).
- The FOK pass with an STP group takes 4 cycles per order it visits and 2
  more per iceberg, because it reads an iceberg's extension as well.
- After a `TICK_INTERVAL` write, or a step of `time_i` across two or more
  multiples, the timer takes up to 140 cycles to work out its next multiple.
  Port messages and internal events stamped after the write or the step still
  enter on time, but are released only once it is done.
- A slow-consumer request raised after a port-up of the same port has
  entered the internal event queue is sequenced after it, so software must
  wait for the slow-consumer event before it enables the port again.
- The order store tests the iceberg option as a constant in its extension
  requests rather than by a generate block.
- A mass cancel filtered by instrument reads every order of the session,
  about 14 cycles for each order it skips, so a session with 1,170 orders on
  other instruments holds the engine for about 16,600 cycles. The
  specification bounds only the cancels it makes.
- The interruption counts of the trading controller stay in the build
  without the auction, because there an interruption still takes cancels
  only and ends on a tick.
- `ame_match.sv` (1,044 lines of code, mostly wiring), `ame_match_sweep.sv`
  (725) and `ame_level_index.sv` (628) are past the split guideline of about
  600. The sweep's iceberg refresh and STP states share its level and order
  registers, so moving them out is a larger change.
- The level-list proof is bounded (8 handles and 2 lists to depth 26, 4
  handles with icebergs to depth 32) and drives the store and pool with the
  engines' request sequences from a harness, not the engines themselves. The
  end links of a list are never null, because every 14-bit value is a handle,
  and the proof task that asks for null ends (`ends` in
  `formal/level_list.sby`) fails and is not run by `make formal`.
- The proofs of the sequencer (depth 16, two ports, 8-bit stamps) and the free
  list (depth 44, 8 handles) are bounded.
- The setup slack (+436.2 ps) was measured on the RTL before this release's
  last changes. The front stage now watches every level-index request of the
  back end, from the request mux through a 16-bit key compare into its next
  state in one cycle, the uncross issue unit sends its first store request
  after a 32-bit subtract, and the tick release slot adds compares; none of
  these paths has been timed. The ten worst paths of the measured netlist
  all run in the level stream, from walk 1's request into walk 0's leaf-word
  limit.
- Layout (`make pnr`) has not been run, and the synthesized top has about
  490,000 cells, so it will have to be laid out unit by unit.
- `ResetTest` fails since the merge of this release's front stage and
  engine changes, although it passes on each side of that merge. After a
  reset in mid-traffic the design has sent an execution report (an accept)
  whose journal record the testbench had not seen before the reset, so the
  model, which is built from the journal, does not expect it. The
  specification orders each item's journal record ahead of its outcomes in
  the engine but states no order between the journal and report ports at a
  reset, and the case was not analysed further.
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

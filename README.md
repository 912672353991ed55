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
- The auction uncross: the price search (`ame_auction`) and the execution
  (`ame_match_uncross`), which fills the best bid head against the best ask
  head at the uncross price.
- Execution reports, market data (levels, trades, states, snapshots) and the
  journal, with per-port 256-entry egress queues and high-water disconnect.
- APB4 register file with counters and a sequenced command queue.

An FOK order of a session with an STP group and a cancel-replace of an
iceberg are rejected with `NOT_SUPPORTED`. The specification states the full
rules of both.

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
| Cycles per message at the sequencer output, limit orders with at most one fill, spread over instruments | at most 16 | 15.75 | yes | `make test` |
| Cycles between further fills, one order per level across the whole 512-tick window | at most 4 | 4 (mean 4.00) | yes | `make test` |
| Cycles between further fills, 16 levels of 4 orders | at most 4 | 4 (mean 2.86 at the book, 4.00 at the journal) | yes | `make test` |
| Cycles between further fills, levels with gaps in every leaf word | at most 4 | 4 (mean 4.00) | yes | `make test` |
| Cycles from sequencer release to the first report beat, one level crossed | at most 48 | 14 | yes | `make test` |
| Storage of the state that sizes a partition | at most 3 Mbit | 3,073,616 bits (2.931 Mbit) | yes | `make synth` |
| Message buffers (ingress, egress, output FIFOs) | | 578,354 bits (0.552 Mbit) | | `make synth` |
| All memory bits | | 3,638,244 bits (3.470 Mbit) | | `make synth` |
| Flip-flops outside memories | | 56,181 | | `make synth` |
| Cells, macros, area | | 455,322 cells with 113 macros, 317,356 um2 | | `make synth` |
| Worst setup slack of the synthesized netlist, slow corner | 0 or more | +398.5 ps, no negative slack (worst path inside the level stream) | yes | `make synth` |
| Line and branch coverage | at least 90 % | 98.3 % of lines, 95.2 % of branches, 31 of 31 cover points | yes | `make coverage` |

The synthesis figures are from the synthesis step of `make synth` on this
release's default build, with the units kept as hierarchy (the per-unit cell
table is written to `build/synth/ame_default-units.txt`). The reduced build
was not synthesized for this release, so the removal of its hardware is not
shown. The largest unit is the trading controller (114,467 cells), whose
instrument table and interruption counts are kept in flip-flops. The
message-rate figure is measured on limit orders spread over
many instruments only, and the mix concentrated on one level, the iceberg
refresh inside a sweep and the FOK pass are not measured yet.

The setup slack comes from `syn/synth_timing.tcl` on the synthesized netlist
after the flow's design repair, at the slow corner with a 2,500 ps clock. It
has no wires, no clock tree, and paths from the synchronized reset are left
out until the reset tree exists. Hold and the fast corner are not checked
there, and layout (`make pnr`) has not been run.

## Known issues

Each line is a known weakness or a missed target of this release, with its
reason. The top-level tests that fail on them are listed in `dv/top/test_top.py`
and run in CI as expected failures.

- The FOK pass over the orders of an STP group is not built, so such an FOK is
  rejected with `NOT_SUPPORTED` (`FokTest`, `StpRefreshTest` fail).
- The build options remove the auction and snapshot engines by generate
  blocks, but the iceberg and STP logic is only gated by its parameter.
  `make synth` reports both builds, but was not run on this release.
- Book messages still run one at a time. The lookups of the next message do
  not overlap the sweep, rest or unlink of the one before it, so the message
  rate (15.75 cycles, `make test`) has almost no margin, and the mix
  concentrated on one instrument and level is not measured.
- An iceberg refresh inside a sweep reads the level's new head again instead
  of forwarding into the prefetched copy, so a refresh fill takes more than 4
  cycles. It is not measured.
- A tick raised in the few cycles after a command was queued takes that
  command's stamp instead of its multiple of the interval
  (`SnapshotRandomTest` in both builds and `SnapshotLimitTest` fail on the
  stamp check). The tick is still sequenced in order.
- Crossings that pass while a tick waits for room in the internal event queue
  give one tick. Other internal events raised into a full queue were not
  analysed.
- A resume-all written in the cycle in which a journal stall is detected
  raises the stall request in two cycles, and the journal's `StallOnce_A`
  assertion stops `ResumeStallRaceTest`.
- The level-list proof is bounded (8 handles and 2 lists to depth 26, 4
  handles with icebergs to depth 32) and drives the store and pool with the
  engines' request sequences from a harness, not the engines themselves. The
  end links of a list are never null, because every 14-bit value is a handle,
  and the proof task that asks for null ends (`ends` in
  `formal/level_list.sby`) fails and is not run by `make formal`.
- The proofs of the sequencer (depth 16, two ports, 8-bit stamps) and the free
  list (depth 44, 8 handles) are bounded.
- Layout (`make pnr`) has not been run, and the synthesized top has about
  400,000 cells, so it will have to be laid out unit by unit.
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

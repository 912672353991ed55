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
  tie priority, port join, leave and death, timer ticks and a gap-free 64-bit
  global sequence number.
- Session checks: enable, kill switch, sequence numbers, throttle, static
  fields.
- 64 instruments with states (closed, pre-open, continuous, halted), tick
  size, static and dynamic bands, maximum quantity, windows and recentering,
  and a global halt on a journal stall.
- Day limit orders that match in price-time priority and rest, cancels, and
  mass cancels by session with instrument and side filters. Cancel on
  disconnect, and an unconditional mass cancel when a session is shut as a
  slow consumer.
- Order-ID map (cuckoo hash with stash), order store with free list and
  ownership bitmaps, price-level index with two-level bitmaps, level
  directory and level pool, all at full size.
- Execution reports, market data (levels, trades, states) and the journal,
  with per-port 256-entry egress queues and high-water disconnect.
- APB4 register file with counters and a sequenced command queue.

Market, IOC, FOK and post-only orders, cancel-replace, icebergs, self-trade
prevention, auctions, instrument kill and snapshots are not built yet. The
engine rejects the messages that need them with the reason
`NOT_SUPPORTED`, and their rules are already fixed in the specification.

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
| `formal` | bounded proofs in SymbiYosys of the sequencer's release order and of the free list (`formal/`) |
| `coverage` | the same suite with line, branch and cover-point coverage, gated at 90 % (`dv/coverage_report.py`, waivers with reasons in `dv/coverage_waivers.txt`) |
| `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test |
| `synth` | synthesis in the OpenROAD flow on ASAP7 (`syn/config.mk`), the storage report and setup timing of the netlist |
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
| Cycles per message at the sequencer output, limit orders with at most one fill | at most 16 | 15.0 | yes | `make test` |
| Cycles between further fills of one sweep, one order per level | at most 4 | 13 | no | `make test` |
| Cycles from sequencer release to the first report beat, one level crossed | at most 48 | 14 | yes | `make test` |
| Storage of the state that sizes a partition | at most 3 Mbit | 3,070,642 bits (2.928 Mbit) | yes | `make synth` |
| Message buffers (ingress 131,072, egress 425,984, output FIFOs 21,292 bits) | | 578,348 bits (0.552 Mbit) | | `make synth` |
| All memory bits | | 3,636,489 bits (3.468 Mbit) | | `make synth` |
| Flip-flops outside memories | | 53,765 | | `make synth` |
| Cells, macros, area | | 395,060 cells with 113 macros, 310,137 um2 | | `make synth` |
| Worst setup slack of the synthesized netlist, slow corner | 0 or more | +546.8 ps, no negative slack | yes | `make synth` |
| Line and branch coverage | at least 90 % | 99.4 % of lines, 97.7 % of branches, 24 of 24 cover points | yes | `make coverage` |

The grand total of memory bits is above 3 Mbit, because the message buffers
alone take more than 0.5 Mbit. The 3 Mbit target applies to the per-order,
per-level, per-instrument and per-session state, as the specification's
storage section explains. Inside the book engine unit testbench
(`dv/unit/book`, part of `make test`) a fill inside a level takes 3 cycles and
a move to the next level 4 to 5 cycles when levels hold several orders. The
top-level sweep crosses one order per level, which is the worst case.

The setup slack comes from `syn/synth_timing.tcl`, which `make synth` runs on
the synthesized netlist after the same design repair that the flow makes
after floorplan, at the slow corner with a 2,500 ps clock. It has no wires,
no clock tree, and paths from the synchronized reset are left out until the
reset tree exists. Hold and the fast corner are not checked there, and layout
(`make pnr`) has not been run.

## Known issues

Each line is a known weakness or a missed target of this release, with its
reason.

- Market, IOC, FOK and post-only orders, cancel-replace, icebergs,
  self-trade prevention, the auction and volatility interruptions, the
  instrument kill switch and depth snapshots are not built. The messages and
  commands that need them are rejected (`NOT_SUPPORTED`, `BAD_COMMAND`), a
  dynamic band breach cancels the remainder instead of starting an
  interruption, and the four build options only change the `FEATURES`
  register and the iceberg check until these features exist.
- Further fills of one sweep take 13 cycles at the top level when every
  level holds one order, against a target of 4 (`make test`, `PerfTest`).
  Two designs were tried. The second prefetches the next level while the
  current one is consumed, which brings fills inside a level to 3 cycles and a
  move between levels of several orders to 4 or 5, but a level of one order
  is consumed faster than the next level's lookup (8 to 11 cycles) returns.
  A streaming next-level search would be needed.
- The proofs are bounded: the sequencer's release order to depth 16 with two
  ports and 8-bit timestamps, and the free list to depth 44 with 8 handles
  (`make formal`). Linked-list integrity under insert, unlink and refresh has
  no formal proof yet. It is checked only through the book engine's outcomes
  in simulation.
- Layout (`make pnr`) has not been run, and the synthesized top has about
  400,000 cells, so it will have to be laid out unit by unit. Timing was
  checked only on the synthesis netlist at the slow corner, without wires,
  clock tree or hold checks.
- Timer ticks fall behind `time_i` when `TICK_INTERVAL` is below about 13 ns.
  The timer then gives one tick at the largest multiple reached instead of
  one per crossing.
- A silent port is declared dead 5 to 13 cycles after its silence bound has
  passed, because the sequencer checks one port per cycle.
- `EGRESS_DROP` can lag a flush by up to 256 cycles, because drop pulses are
  paid out one per cycle, and a reset loses those not yet paid out.
- The full paths for the order store, the order-ID map and the level
  directory are tested only in the book engine testbench (`dv/unit/book`),
  with reduced capacities and at full size, and not at the top level.
- The reference model leaves out the resource-full paths, and the kick rule
  of the level directory is not modelled at the top level.
- A resume-all written in the cycle in which a new journal stall is detected
  wins over the stall, as the specification says, but no test drives that
  exact cycle yet.

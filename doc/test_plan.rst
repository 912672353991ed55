Test plan
=========

Arberth-ME is checked at three levels. The units with the most state of their
own (ingress, sequencer, session, order map, order store, level index, book
engine, report, journal and egress) each have a cocotb testbench with its own
model. The whole block runs in a top-level suite whose scoreboard replays the
journal through the reference model. Bounded proofs cover the sequencer, the
handle free list and the linked lists of the level FIFOs. Line, branch and
cover point coverage and a table of planted mutants tell us how much of the
RTL the tests really check.

Tests are named as ``folder::test`` under ``dv/``, and ``top::X`` is test class
``X`` of the top-level suite. Every simulation runs on Verilator with
assertions on, ``--x-initial unique`` and ``+verilator+rand+reset+2``, on a
fixed seed (``AME_SEED``) that also draws the random power-up values
(``+verilator+seed``). The top-level random tests (``RandomTest``,
``LongRandomTest``, ``CallRandomTest``, ``DeepUncrossRandomTest``,
``FeatureRandomTest``, ``SnapshotRandomTest``, ``OneInstrumentRandomTest``,
``StateRandomTest``, ``SessionMixRandomTest``, ``ShortLevelSweepTest`` and
``ShortLevelCallTest``) run on power-up seeds 2 and 3 as well, in every build
that has them.

Every assertion and cover point of ``rtl/ame_assert.svh`` stays off until its
clock has seen the unit's reset asserted, and so do the level-list checks in
``formal/``. The synchronized reset powers up random like every other flop,
so without this an assertion could fire at the first clock edge on state that
no reset has reached. The flag exists only in simulation, and under
``SYNTHESIS`` the macros are empty as before.

Verification flow
-----------------

Unit testbenches
~~~~~~~~~~~~~~~~

A unit testbench drives the unit at its own ports and compares every response
with a Python model of that unit, written from the specification. The random tests run long streams against random backpressure, and
the directed tests aim at edges such as a full buffer, a counter wrap or a
reset in the middle of a frame. The book engine testbench runs five times.
Behavioural stand-ins for the map, the store and the level index run it in
four builds, two with small capacities that reach the full paths quickly, one
at full size and one whose level index takes no request in 12 cycles of every
32, so that the engines' level writes queue up behind it. A fifth build with
the real units checks the same tests at full size.

Reference model and top-level suite
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model (``dv/model``) takes the sequenced stream, that is the
input records of the journal, and gives every report, market data message and
journal outcome the specification asks for. The top-level scoreboard checks a
run in five steps:

#. the invariants that need no model, checked after every sequenced item:
   gap-free numbers on the journal and market data, one response per message,
   quantity equal to filled plus resting plus cancelled for every order
   (counted from its last replace), exactly one terminal outcome per accepted
   order, strict price-time priority with iceberg refreshes at the tail, no
   crossed book in continuous trading, both sides of every trade in the
   journal, the market data and the two reports,
#. the internal events against what the testbench did (commands, port writes,
   deaths, ticks),
#. the release order against the release rule and the gateways' streams,
#. the journal outcomes, market data, reports and counters against the model,
#. the order of the output ports: no report and no market data message may
   leave before the journal port has taken the record of its outcome.

A trade record whose reason field is not zero also stands for the cancel of
the aggressor's remainder that follows the trade, because the journal writes
no record of its own for that cancel. Every parser of the journal in ``dv/``
(the model's journal checker, the scoreboard's invariants and the book tests'
record groups) writes that cancel back out after the trade, with the
aggressor's leaves as its quantity and the handle and price of the accept or
replace before it.

The last step matches every report with a journal record by content. A fill
is found by its match number, which is the count of trade records since
reset, a self-fill by its session, client order ID, resting handle and
quantity, and every other report by its session, type, reason, client order
ID, handle and quantity, in the session's own order. A disconnected report is
matched with the record of the slow-consumer session report it replaces. A
market data message is matched
by the model, which notes how many journal records it has written when the
message is made. Each report's first beat must come in a later cycle than the
last beat of its record, and a report or message whose record never came
fails, which is the check of what a client has seen at a reset.

Because the model starts from the journal, the sequencer is checked by the
release rule and everything after it by the model. The model has its own tests
under ``dv/model``. The scoreboard also rebuilds every book from the level
messages, checks each depth snapshot against it, and keeps a second copy of
the books that starts from the snapshots alone, as a market data consumer
would. The snapshot tests compare both copies with the model's books at the
end of the run, the second one down to the last level that the instrument's
last snapshot sent on each side (or the whole side, when the snapshot held
fewer levels than the depth). Every tick carries the snapshot depth in its
argument, so the model reads it from the journal.

Most book tests also check a few outcomes that we worked out by hand from the
specification (the records that follow a message and its list of fills), so
a test still says something when the model and the design agree on a wrong
answer. The uncross tests compute the auction price with an independent
search over the candidate prices.

The default build runs the whole suite. The reduced build runs the smoke,
random, register, iceberg build, call-phase, instrument-rule, build-option,
removed-option, random feature and random snapshot tests, the two-instrument
stress test, the reduced-state and random state tests and the plain-level
pace tests, with the model configured for the reduced build.

Formal
~~~~~~

``make formal`` runs four bounded proofs in SymbiYosys. ``formal/sequencer.sby``
checks the release rule, the rank permutation and release after
initialisation with two active ports and 8-bit timestamps to depth 16, with
commands limited to the codes and sessions that the register file accepts,
because the event queue keeps only the bits those need. Its
cover task reaches repeated port releases within 24 cycles, so the proof is
not vacuous. ``formal/free_list.sby`` checks the order store against a shadow
of live handles with 8 handles to depth 40, so no handle is handed out twice
and none is lost. The other two, on the level lists, follow.

Level lists
^^^^^^^^^^^

``formal/level_list.sby`` checks the order lists of the price levels. Its
harness (``formal/ame_level_list_formal.sv``) drives the real order store and
level pool with one list operation at a time, picked by free inputs. A pick
that is not legal in the current state is ignored, so the proof needs no
assumption. Each operation sends the store the requests that the engines send:

* insert at the tail, as the rest engine does it: allocate on the free head
  shown, write the new order's body and previous link, then the old tail's
  next link,
* unlink of a plain order at the head, in the middle, at the tail or as the
  only order, as the unlink engine does it: read the order, rewrite both
  neighbours' links when it is in the middle, then free it,
* insert of an iceberg, unlink of an iceberg with its extension, and refresh,
  which moves the main record and its extension to the tail.

The harness writes the iceberg sequences itself from the rules in the
specification (Icebergs), not from the engines: the main record's next link
names the extension, the extension's previous link and body hold random
display bits, and an unlink or refresh of an iceberg takes the previous link
of the main record and the next link of the extension. The refresh is allowed
from any position, not only the head. The level record is read from the pool
when an operation starts, must read back as last written, and is written when
the operation ends.

The harness keeps each list's head, tail and length and each handle's kind as
a shadow, and the properties (``formal/ame_level_list_props.sv``) read the
links and bodies straight from the store's RAMs. The free handles are those
above the bump pointer, in the prefetch FIFO and on the list threaded through
the free handles' next links. Whenever no operation is in flight, every list
must meet these rules (named as in the concurrent form):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``ListInRange_A``
     - Every link followed from the head names a handle.
   * - ``ListReachesTail_A``
     - Next links from the head reach the tail after exactly the list's
       length in records, and not earlier.
   * - ``ListPrevMirrors_A``
     - Every record but the head has a previous link to the record before it,
       except an extension, whose previous link is never compared.
   * - ``ListExtensionPlaced_A``
     - The record behind an iceberg main record is its extension, so an
       extension is never a head and a main record is never a tail.
   * - ``ListsDisjoint_A``
     - No handle is on two lists.
   * - ``ListApartFromFree_A``
     - No handle on a list is free in the store.
   * - ``ListAccounted_A``
     - Every handle is on a list or free.

The harness also checks that a held request stays put, that every allocation
returns the free head that was shown when it was taken, and that the level
record reads back as written. The reset and the ownership initialisation take
the first 9 cycles, and an operation takes 3 (insert) to 10 cycles (iceberg
unlink or refresh from the middle). The tasks are:

.. list-table::
   :header-rows: 1

   * - Task
     - Handles
     - Lists
     - Depth
     - Result
   * - ``bmc``
     - 8
     - 2
     - 23
     - pass
   * - ``iceberg``
     - 4
     - 1
     - 28
     - pass
   * - ``cover``
     - 4
     - 1
     - 32
     - all 9 cover points reached by step 30

The ``bmc`` task checks two lists and 8 handles. The ``iceberg`` task is
cheaper with one list and 4 handles, so it runs deeper. The ``cover`` task is
built like the ``iceberg`` task and shows in which step each case is first
reached: an unlink of the only order in step 15, of the head or tail in step
18, of the middle in step 23, an iceberg unlink at the head in step 22 and
from the middle in step 30, a refresh from the head in step 25 and from the
middle in step 30, and an insert on a handle that is allocated for the second
time in step 27. The iceberg unlink and the refresh from the middle therefore
lie past the ``iceberg`` task's depth of 28, and only the ``cover`` task and
the simulation below reach them.

The depths were cut so that the three tasks, which run in parallel, take
about four minutes on a loaded machine.

No rule asks for the head's previous link or the tail's next link to be
null. The engines leave both links stale, and no handle value is spare for a
null at full size (14 bits name all 16,384 handles), so a task that checked
null end links failed and was dropped. The engines never follow either link:
the unlink engine compares the order with the level's head and tail first,
and the sweep reads ahead only when the order is not the tail.

Outside this proof are the engines themselves (the rest and unlink engines
issue these requests, but their own control is not under proof here),
requests of two operations interleaved, the level index and the allocation
of level ids, and the ownership bitmaps. An iceberg's extension is allocated
and freed like any handle here, so it also takes an ownership bit, which the
specification does not give it.

The same properties run as concurrent assertions in
``unit/order_store::random_lists``. ``formal/ame_level_list_bind.sv``
binds them into the harness, which cocotb drives with random operations for
60,000 cycles with 8 handles and 2 lists and with 16 handles and 3 lists. The
test asks for every operation and position above at least five times after
every handle has been handed out once.

``formal/book_list.sby`` puts the engines themselves under proof. Its harness
(``formal/ame_book_list_formal.sv``) runs the rest engine, the unlink engine
with the bulk engine behind it and the sweep on the real order store (8
handles) and level pool (2 level ids) for one instrument, with stand-ins for
the order-ID map, the level index and the level stream. Every operation
starts with the channels idle, quantities stay below 256, and no
cancel-replace or uncross is driven. The properties
(``formal/ame_book_list_props.sv``) walk each level from the pool's record
through the store's links. The ``reset`` task is a bounded proof from an
empty book to depth 21, which covers one plain rest and the start of the
next operation. A cover run of the same harness reaches the end of the
first plain rest at step 16 and the start of the next operation at step 20. The ``cover`` task, to depth 16, starts from a preloaded book
that the properties accept and shows that the harness reaches every unlink
position, both refreshes and a whole instrument kill. The same level checks
run in simulation, where ``formal/ame_book_list_check.sv`` is bound into the
book engine of every top-level build.

Coverage
~~~~~~~~

``make test`` runs the whole suite on builds with line and user coverage, so
the suite runs once for its verdict and its coverage. ``make coverage`` then
only merges that data with ``dv/coverage_report.py`` and fails if the data is
missing, not from a whole run of ``make test``, or older than an RTL file.
``make test COVERAGE=0`` runs the plain builds and leaves no data. The gate
is 90 % of lines and of branch arms in ``rtl/``, and every ``AME_COVER`` point
must be hit at least once. Code that cannot run in simulation is waived by line range in
``dv/coverage_waivers.txt`` with a reason, and a waived line that is hit
fails the report.

Mutants
~~~~~~~

``dv/mutants/mutants.tsv`` holds one-line faults drawn across the units.
``make mutants`` applies each one to a copy of ``rtl/`` and runs the unit
test named in its row. A fault must be caught by a check, an assertion or the
cycle watchdog, and a build error or a time-out never counts as a catch.
Every row first needs a passing run of its test on the unmutated copy, and a
folder's run also serves the rows that name a file inside it. The copies
share one compiler cache (``ccache``), so a row compiles only the C++ that
its mutant changes. A build of a row's test that does not read the mutated
file would repeat the unmutated run, so it is not run again.

Features and rules
------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Feature or rule
     - Tests
   * - Framing and drop checks at ingress
     - ``unit/ingress::mixed_traffic``, ``unit/ingress::future_bound_edges``,
       ``unit/ingress::heartbeat_only``, ``top::IngressErrorTest``,
       ``top::StaleHeartbeatTest``
   * - Ingress credit, 64 messages a port, no bubble inside a message
     - ``unit/ingress::credit_and_backpressure``,
       ``unit/ingress::refill_at_full_rate``
   * - Reset, initialisation and ``init_done``
     - ``unit/ingress::init_done_gates_ready``,
       ``unit/ingress::reset_mid_message``,
       ``unit/sequencer::reset_mid_traffic``,
       ``unit/order_map::init_pass``, ``top::ResetTest``,
       ``top::ResetPortTest``, ``top::ResetHeldJournalTest``,
       ``top::UncrossResetTest``, ``top::MassCancelResetTest``,
       ``top::HeldSweepResetTest``, ``top::SessionKillResetTest``
   * - Port states (join, leave, death, rejoin)
     - ``unit/ingress::port_states``, ``unit/ingress::flush_counts_buffered``,
       ``unit/sequencer::port_leave``,
       ``unit/sequencer::silence_bound_written_while_live``,
       ``unit/sequencer::enable_view_follows_writes``,
       ``unit/sequencer::enable_write_in_death_cycle``, ``top::DeathTest``,
       ``top::RejoinTest``, ``top::LeavingPortTest``
   * - Release rule, ranks and equal timestamps
     - ``unit/sequencer::random_order_two_timings``,
       ``unit/sequencer::equal_stamps_rotate``, ``top::EqualStampTest``,
       ``formal/sequencer.sby``, ``model/test_sequencer.py``
   * - Internal events, their order and timer ticks
     - ``unit/sequencer::timer_ticks``,
       ``unit/sequencer::ticks_interleave_with_ports``,
       ``unit/sequencer::commands_and_requests``, ``top::TimerRulesTest``
   * - Global sequence numbers
     - the journal invariants in every ``top`` test,
       ``unit/sequencer::random_order_two_timings``
   * - Session checks and their order
     - ``unit/session::reject_reasons``, ``unit/session::sequence_numbers``,
       ``unit/session::throttle_windows``, ``unit/session::back_to_back``,
       ``unit/session::number_wrap``, ``unit/session::throttle_count_full``,
       ``unit/book::test_wide_instrument_fields``, ``top::SessionRulesTest``
   * - Session events, kill, cancel on disconnect
     - ``unit/session::session_events``, ``unit/book::test_mass_cancel``,
       ``top::SessionRulesTest``, ``top::SlowConsumerTest``,
       ``top::KillReconnectTest``
   * - Instrument states and commands
     - ``unit/book::test_states_and_rejects``,
       ``unit/book::test_wide_instrument_fields``, ``top::InstrumentRulesTest``,
       ``top::CallPhaseTest``
   * - Entry checks of a new order
     - ``unit/book::test_states_and_rejects``, ``top::InstrumentRulesTest``,
       ``top::CallPhaseTest``
   * - Price-time matching and resting
     - ``unit/book::test_limit_basics``, ``unit/book::test_sweep``,
       ``unit/book::test_random``, ``top::SmokeTest``, ``top::RandomTest``,
       ``top::LongRandomTest``, ``top::OneInstrumentRandomTest``
   * - Dynamic band with the reference latched per message
     - ``unit/book::test_dynamic_band``, ``top::InstrumentRulesTest``
   * - Remainder cancelled when a structure is full
     - ``unit/book::test_resource_full``, ``top::LevelTotalTest``,
       ``top::StoreFullTest``, ``top::LevelPoolFullTest``,
       ``top::FullRemainderTest``, ``top::MapFullTest``,
       ``top::DirectoryFullTest``, ``top::IcebergTest``,
       ``top::MapRefusalTest``, ``top::DirectoryRefusalTest``,
       ``top::StoreRefusalTest``, ``top::FreedLevelTest``
   * - Market, IOC, FOK and post-only orders and their remainders
     - ``top::OrderTypeTest``, ``top::FokTest``, ``top::FeatureRandomTest``
   * - Self-trade prevention
     - ``top::StpTest``, ``top::StpRefreshTest``, ``top::SliceStpTest``,
       ``top::FokStpSliceTest``, ``top::FokTest``, ``top::BuildOptionTest``,
       ``top::RemovedOptionTest``, ``top::FeatureRandomTest``
   * - Cancel-replace
     - ``unit/book::test_replace``, ``unit/book::test_iceberg_replace``,
       ``top::ReplaceTest``, ``top::ReplaceRaceTest``,
       ``top::UncrossTest``, ``top::FeatureRandomTest``
   * - Icebergs
     - ``unit/book::test_iceberg_rest``, ``unit/book::test_iceberg_replace``,
       ``top::IcebergTest``, ``top::StpRefreshTest``, ``top::FokTest``,
       ``top::StoreFullTest``, ``top::IcebergBuildTest``
   * - Auction uncross
     - ``top::UncrossTest``, ``top::CallRandomTest``, ``top::HaltCallTest``,
       ``top::DeepUncrossRandomTest``, ``top::UncrossEmptyLevelsRateTest``
   * - Volatility interruptions
     - ``top::VolatilityTest``, ``top::InstrumentRulesTest``,
       ``top::BuildOptionTest``
   * - Instrument kill
     - ``top::KillTest``, ``top::FeatureRandomTest``
   * - Depth snapshots
     - ``top::SnapshotRandomTest``, ``top::SnapshotLimitTest``,
       ``top::SnapshotHoldTest``, ``top::SnapshotTimeTest``,
       ``top::BuildOptionTest``
   * - Cancels, including a cancel after the fill that ended the order
     - ``unit/book::test_cancel_positions``, ``top::CancelFilledTest``
   * - Mass cancel with filters and on session events
     - ``unit/book::test_mass_cancel``,
       ``unit/book::test_wide_instrument_fields``, ``top::SessionRulesTest``
   * - Handles, bump then free FIFO
     - ``unit/order_store::alloc_until_full``,
       ``unit/order_store::reuse_order``,
       ``unit/order_store::random_mixed``, ``formal/free_list.sby``,
       ``top::HazardTest``, ``top::UncrossHandleOrderTest``,
       ``top::SweepHandleOrderTest``
   * - Level lists, iceberg extension placement and refresh
     - ``formal/level_list.sby``, ``unit/order_store::random_lists``
   * - Order-ID map, duplicates and hazards
     - ``unit/order_map::directed_duplicates``,
       ``unit/order_map::random_hazards``, ``unit/order_map::near_full``,
       ``top::MapFullTest``, ``top::HazardTest``
   * - Level directory, kicks, stash and ``LEVEL_FULL``
     - ``unit/level_index::directory_stress``,
       ``unit/level_index::same_bucket_and_word``, ``top::DirectoryFullTest``
   * - RAM buffers of the leaf words and directory tables, and removes at the
       place a walk found
     - ``unit/level_index::forwarding_paths``, which aims removes, finds,
       reads and writes back to back at one leaf word, at both sides of a
       pair, at one directory bucket and at a bucket refilled from the stash,
       and fails when one of its forwarding paths is never used;
       ``unit/level_index::places_after_kicks``, which removes levels that
       two walks popped after creates whose kicks moved directory entries;
       ``unit/level_index::back_to_back_removes``
   * - Level removes beside the walks, one every 2 cycles
     - ``unit/level_index::removes_beside_walks``, which pops the best bid and
       ask from two walks for each fill of an uncross across one-lot levels,
       removes both, and times the fills (at most 4 cycles apart) and the
       removes leaving the queue (2 cycles apart on average), first paced 4
       cycles a fill and then as fast as the queue takes them
   * - Level pool, 4,096 ids
     - ``unit/level_index::pool_fill``
   * - Leaf bitmaps, best price and recenter
     - ``unit/level_index::wrap_around``, ``unit/level_index::recenter_cases``,
       ``unit/book::test_recenter_edges``
   * - New best level after a removal of the best one, from a walk or from
       the search, with searches overlapping each other and the requests
       behind them
     - ``unit/level_index::best_removes_overlap``, which times removes of the
       best level with a read behind each, on one side, on both sides in
       turn and with every new best in another leaf word;
       ``unit/level_index::wrap_around``, which checks the best level that
       every removal leaves; ``unit/level_index::back_to_back_removes``,
       ``unit/level_index::random_mix``
   * - Outcomes, report layouts and match numbers
     - ``unit/report::directed_kinds``, ``unit/report::random_streams``, every
       ``top`` test
   * - Report numbering and reopen at port-up
     - ``unit/egress::random_traffic``, ``unit/egress::number_wrap``,
       ``unit/egress::reopen_on_last_beat``, ``top::RejoinTest``
   * - Slow consumer at the high-water mark
     - ``unit/egress::high_water_burst``, ``unit/egress::mark_zero``,
       ``unit/egress::notice_waits_for_event``, ``top::SlowConsumerTest``,
       ``top::SlowNoticeHeldJournalTest``, ``top::SlowConsumerResetTest``
   * - Slow-consumer request of an old connection
     - ``unit/sequencer::stale_slow_consumer``,
       ``unit/egress::notice_waits_for_event``, ``top::ReconnectInHoldTest``,
       ``top::ReconnectHeldJournalTest``
   * - Market data
     - ``unit/report::random_streams``, every ``top`` test
   * - Journal records and output backpressure
     - ``unit/journal::backpressure``, ``unit/journal::full_rate``,
       ``top::OutputBackpressureTest``, ``top::DeterminismTest``
   * - Journal stall and global halt
     - ``unit/journal::stall_bound``, ``unit/journal::bound_zero_never``,
       ``unit/journal::hold_until_drained``, ``top::GlobalHaltTest``,
       ``top::UncrossStallTest``, ``top::ResumeStallRaceTest``,
       ``top::MarketDataStallTest``
   * - Registers and the command queue
     - ``unit/regs::reset_values``, ``unit/regs::read_write``,
       ``unit/regs::bus_errors``, ``unit/regs::command_queue``,
       ``unit/regs::counters``, ``unit/regs::transfer_across_reset``,
       ``unit/regs::test_header_matches_rtl``, ``top::RegisterTest``
   * - Build options
     - ``unit/session::reject_reasons``,
       ``unit/book::test_states_and_rejects``,
       ``top::IcebergBuildTest``, ``top::BuildOptionTest``,
       ``top::RemovedOptionTest``, ``top::CallPhaseTest``, the reduced
       ``top`` build
   * - Rates and latency
     - ``unit/sequencer::throughput``, ``unit/report::throughput_and_latency``,
       ``unit/journal::full_rate``, ``unit/book::test_throughput``,
       ``top::PerfTest``, ``top::OneLevelRateTest``, ``top::IocRateTest``,
       ``top::MessageRateTest``, ``top::IcebergLevelRateTest``,
       ``top::LongIcebergLevelRateTest``, ``top::BulkCancelRateTest``,
       ``top::FullSessionBulkRateTest``, ``unit/book::test_bulk_pace``,
       ``unit/book::test_bulk_best_levels``,
       ``unit/level_index::best_removes_overlap``,
       ``unit/level_index::removes_beside_walks``,
       ``top::UncrossEmptyLevelsRateTest``,
       ``top::MixedLevelRateTest``, ``top::IcebergOnlyLevelRateTest``,
       ``top::UncrossIcebergRateTest``, ``top::RemainderSweepRateTest``,
       ``top::RandomShapeRateTest``,
       ``unit/report::last_fill_pace``, ``unit/book::test_last_fill_marks``,
       ``unit/book::stp_stop_marks``,
       ``top::FokPassTimeTest``, ``top::SnapshotTimeTest``,
       ``top::ReportLatencyTest``, ``top::BulkCancelPaceTest``,
       ``top::SweepLastFillTest``, ``top::SweepStpStopTest``,
       ``top::SweepLevelMoveTest``, ``top::SweepIcebergMoveTest``,
       ``top::UncrossSecondFillTest``,
       ``top::UncrossKilledBookTest``, ``top::StpStopLastFillTest``,
       ``top::UncrossIcebergEndsTest``, ``top::UncrossOneSideEndsTest``,
       ``top::UncrossEndsLevelsTest``, ``top::UncrossLastSliceTest``,
       ``top::UncrossMixedEndsTest``, ``top::UncrossPartialEndTest``,
       ``top::StpIcebergStopTest``,
       ``top::StpDeepLevelStopTest``, ``top::StpAskStopTest``,
       ``top::StpRestingMoveTest``, ``top::IcebergMoveTest``,
       ``top::RefreshedIcebergMoveTest``, ``top::ShortLevelChainTest``,
       ``top::GapLastFillTest``, ``top::PlainLevelMoveTest``
   * - Total storage at full size
     - ``top/test_storage.py::test_total_storage`` on both builds

Corner cases
------------

Each case below, where two rules meet or a structure reaches its limit, has a
directed top-level test. The second column says what the test drives and what
it checks beyond the model comparison that every top-level test makes.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Tests
   * - A port dies while another port holds messages with equal timestamps
     - ``unit/sequencer::death_releases_tied_port`` and ``top::DeathTest``,
       and seen by ``DeathWhileHeadWaits_C``.
   * - An FOK for exactly the available quantity over several levels, and one
       unit more
     - ``top::FokTest`` sends one unit more first, which must be killed with
       no fill and the book unchanged, and then exactly the quantity, over
       plain levels, over an iceberg, over an order of the aggressor's STP
       group for each action, and under a dynamic band that the last level
       would break if the reference followed the fills.
       ``top::FokStpSliceTest`` adds an iceberg and an order of the group on
       one path, and ``top::FullRemainderTest`` kills a limit and a market
       FOK with the level pool full.
   * - Self-trade prevention meets an iceberg's hidden refresh
     - ``top::StpRefreshTest`` has an iceberg of another group refresh to the
       tail behind an order of the aggressor's group within one sweep, and an
       iceberg of the group met with hidden quantity left, for each action.
       ``top::SliceStpTest`` puts the group's order on the next level, so
       the aggressor meets the refreshed slices before it under every action
       (limit, IOC and market aggressors). Both tests run the FOK pass over
       the same layouts, ``top::StpRefreshTest`` and ``top::FokStpSliceTest``,
       and the pass must give exactly the quantity that matching fills.
       ``top::MixedLevelRateTest`` meets refreshed slices and orders of the
       group, icebergs among them, in a random order on one long level.
   * - A cancel-replace races a fill of the same order
     - ``top::ReplaceRaceTest`` sends the replace and the aggressor from two
       ports one nanosecond apart, so they arrive within a cycle or two, in
       both orders, for a decrease, an increase and a price change, against
       a full and a partial fill.
   * - A market order sweeps the whole window on a thin book
     - ``top::SweepWindowTest`` lays one lot on each of the 512 ticks, sweeps
       it with a market buy, lays the bids and sweeps them with a market sell
       one lot larger than the book, then rebuilds the asks and trades
       against them.
   * - The remainder of each order type when a structure is full
     - ``top::StoreFullTest`` fills the order store from the ports and sends
       an iceberg, a plain, market, IOC, FOK and replace order against it.
       ``top::LevelPoolFullTest`` and ``top::FullRemainderTest`` fill the
       level pool and send new levels, icebergs on new and existing levels,
       replaces that keep their place, move to an existing level or to a new
       one, an IOC, a market remainder and killed FOKs.
       ``top::LevelTotalTest``, ``top::IcebergTest`` and
       ``top::FullRemainderTest`` bring a level total to 2^32 - 1 with plain
       orders, an iceberg and replaces. ``top::MapFullTest`` and
       ``top::DirectoryFullTest`` fill one corner of the order-ID map and
       of the level directory from the ports, with keys chosen from the
       hashes of the specification, and send plain orders, icebergs,
       replaces that keep their place or move, IOC, FOK and market orders
       against it, and a cancel that makes room again.
   * - The remainder of an order that has filled, when a structure is full
     - ``top::MapRefusalTest`` and ``top::DirectoryRefusalTest`` fill the same
       corners of the order-ID map and of the level directory as
       ``top::MapFullTest`` and ``top::DirectoryFullTest``. Orders with a
       refused client order ID or at a refused level then fill against orders
       placed for them: one fill, a sell through two levels, an iceberg and a
       replace that moves across the spread. Each remainder is cancelled with
       ``MAP_FULL`` or ``LEVEL_FULL`` in a record of its own, so an order with
       one fill journals 18 beats. In ``top::MapRefusalTest`` a buy is also
       stopped by the dynamic band after one fill. With the auction its
       remainder is refused in the volatility interruption, and its own cancel
       record comes before the state record (22 beats). Without the auction the
       band cancels it, and the trade record carries the cancel (18 beats).
       ``top::StoreRefusalTest`` fills the order store and sends orders
       accepted without a handle into one and two levels, and an iceberg with
       one handle free. Their fills free handles, but the remainder is still
       cancelled with ``STORE_FULL``, and the last trade record carries the
       cancel (14 beats for one fill). Each test checks every trade and cancel
       record field by field, the journal beats of each order and the reports
       of both sides, besides the model. ``top::MapRefusalTest`` ends with a
       sell through every corner bid of one instrument, whose remainder rests
       on a map entry that its own fills freed. All four tests run in both
       builds, the iceberg cases in the default build only. No test refuses a
       remainder after a fill with ``LEVEL_TOTAL`` or for want of a level id,
       because neither can happen. A limit order whose remainder is to rest has
       emptied every opposite level it filled against, and each emptied level
       gives back its id before the remainder asks for one, as
       ``top::FreedLevelTest`` shows with the level pool full. A level total at
       the order's own price would need a level of its own side at a price that
       crosses the first level it filled against, and a book in continuous
       trading is never crossed.
   * - Uncross results against the model
     - ``top::UncrossTest`` has one call book decided by each rule of the
       price choice (market pressure both ways), hidden quantity that changes
       the price, empty, one-sided and uncrossed calls and a crossed range
       over the whole window, and checks each price with an independent
       search. ``top::CallRandomTest`` builds random call books on 16
       instruments from eight ports and checks every auction against the
       books rebuilt from the journal. ``top::UncrossCaseTest`` plays the
       example of the specification.
   * - A volatility interruption started by a sweep, ended by a tick and
       uncrossed
     - ``top::VolatilityTest`` starts interruptions with market, limit, IOC
       and sell sweeps, checks that a limit remainder rests, that market and
       IOC remainders are cancelled with ``BAND_BREACH`` and that an FOK
       beyond the band is killed without an interruption, then ends them on
       a tick with an uncross whose price may lie outside the old band.
   * - A halt during a call phase, then a resume, and an instrument kill
     - ``top::HaltCallTest`` halts pre-open, ``top::VolatilityTest`` halts
       an interruption and checks that its tick count survives.
       ``top::KillTest`` kills a deep continuous book, a crossed call book
       and a book whose open is still uncrossing when the kill is written,
       and checks the cancel order.
   * - A journal stall during an uncross, and a resume-all in the cycle of a
       stall
     - ``top::UncrossStallTest`` holds the journal through a deep uncross and
       checks the global halt and resume-all. ``top::ResumeStallRaceTest``
       writes resume-all in each cycle from three before to three after the
       one in which a held journal is declared stalled.
   * - Depth snapshots under load
     - ``top::SnapshotRandomTest`` rebuilds every book from the snapshots and
       the level stream, as a consumer would, and compares it with the
       model's book down to the last level that the instrument's last
       snapshot sent.
       ``top::SnapshotHoldTest`` snapshots deep books at full depth on a
       1,024 ns tick, so the next tick is raised before a snapshot ends, and
       holds the market data port in the middle of one snapshot.
   * - The reduced build answers everything that needs a removed option
     - ``top::RemovedOptionTest`` (both builds) sends icebergs, an order of
       each STP action and an FOK against the group, crossing orders,
       post-only orders and replaces in pre-open, band breaches of a limit,
       a market and an IOC order, new orders, replaces and cancels in the
       interruption, and writes ``SNAPSHOT_DEPTH``, and checks every answer
       against the option's rule. ``top::BuildOptionTest``,
       ``top::IcebergBuildTest`` and ``top::CallPhaseTest`` add the field
       checks around ``FEATURE_ABSENT`` and pre-open after a halt.
   * - Long random runs over every order type
     - ``top::FeatureRandomTest`` runs 500 messages a port over 64
       instruments and all eight ports with every order type, STP action and
       command, and checks after every sequenced item the invariants of the
       scoreboard (no crossed book in continuous trading, quantity equal to
       filled plus resting plus cancelled, both sides of every trade, strict
       price-time priority, one terminal outcome per accepted order and
       gap-free numbers on every stream). ``top::LongRandomTest`` adds
       output backpressure on eight instruments.

Checks of figures that fail in this release run as expected failures of the
figure alone, each listed in the README's known issues and in
``dv/top/test_top.py`` or its unit test file with its reason. A test checks
its outcomes first (the model scoreboard, the stream invariants and its own
directed checks) and only then raises ``FigureMiss`` (``dv/common/ame_tb.py``)
for a figure over its target. ``ame_sim.run`` raises ``FigureMiss`` in pytest
only when every failure in the run's results file is one, and the expected
failure names that class (``xfail(raises=FigureMiss)``), so any other failure
of the same test, a hang or a build error fails ``make test``. The expected
failures are ``unit/book::test_uncross_fill_rate`` for ``icebergs_done``
(an uncross fill that ends an iceberg on each side; the whole-window search
bound of the specification, ``9 * NA / 4 + NB + 60`` cycles, stays a
functional check), ``top::MixedLevelRateTest`` (a level with icebergs
refreshing to the tail and self-trade cancels), ``top::UncrossIcebergEndsTest``
(uncross fills that end an iceberg on both sides),
``top::UncrossOneSideEndsTest``, ``top::UncrossEndsLevelsTest``,
``top::UncrossLastSliceTest``,
``top::UncrossMixedEndsTest`` and ``top::UncrossPartialEndTest`` (further
uncross shapes in which fills end icebergs), ``top::SweepIcebergMoveTest`` and ``unit/book::iceberg_moves`` (a
sweep that moves from a level of one plain order onto an iceberg head),
``top::RandomShapeRateTest`` (random book shapes), and
``top::StpIcebergStopTest``, ``top::StpDeepLevelStopTest``,
``top::StpAskStopTest``, ``top::StpRestingMoveTest``,
``top::IcebergMoveTest``, ``top::RefreshedIcebergMoveTest`` and
``top::ShortLevelChainTest`` (further shapes of the self-trade stop and the
move onto an iceberg head).

Every top-level test also checks that no execution report or market data
message leaves before the journal port has taken the record of its outcome,
and the list checks of ``formal/ame_book_list_check.sv`` are bound into the
book engine in every top-level build.

An iceberg whose total is exactly ``peak << shift`` and one above it, a shift
that would overflow 32 bits, and a peak above 2^19 with a total of 2^32 - 1
so that the split peak is read back whole, are covered by
``top::IcebergTest``.

Top-level book tests
--------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it drives
   * - ``OrderTypeTest``
     - market, IOC, FOK and post-only orders with and without a remainder,
       market IOC and market FOK, an unread market price, and the field
       rules of each type
   * - ``FokTest``
     - the FOK corner case above, on both sides
   * - ``StpTest``
     - each STP action against an order of another session of the group,
       action 3, the aggressor's own order, group 0 self-fills and two
       different groups
   * - ``StpRefreshTest``
     - the STP and iceberg corner case above
   * - ``ReplaceTest``
     - a decrease keeps priority, an increase, an equal quantity and a
       quantity above the open one after a partial fill lose it, a price
       change matches, replaces of filled and cancelled orders, every field
       and entry reject, icebergs and the peak rule, a halted instrument
   * - ``ReplaceRaceTest``
     - the replace race above
   * - ``IcebergTest``
     - rest, refresh behind a plain order with the displayed quantity on the
       level stream, the level total full of hidden quantity, the peak rule
       near 2^32 - 1, and two handles per iceberg
   * - ``SweepWindowTest``
     - the sweep corner case above
   * - ``HazardTest``
     - short runs of messages sequenced back to back, from one port and
       from several ports in one cycle: a cancel of the order just rested,
       two orders making one new level, new levels in one leaf word and in
       one directory bucket, an order on the level that a fill just emptied,
       accept handles in allocator order and from the free FIFO once every
       handle has been handed out, keys of one order-ID map bucket, orders
       right behind a mass cancel of their session, a replace of an order
       just filled and an order crossing the level made just before
   * - ``OneInstrumentRandomTest``
     - six ports at full rate on one instrument and mostly one side, with
       every order type of the default build, crossing orders and STP
       groups, once on the bids and once on the asks
   * - ``StoreFullTest``
     - 8,191 icebergs and one plain order leave one handle, then an iceberg,
       a plain order, market, IOC, FOK and replace orders meet the full
       store, and handles come back one and two at a time
   * - ``LevelPoolFullTest``
     - 4,096 levels over 64 instruments, then a new level, an iceberg, a
       replace to a new level and an IOC that frees a level id
   * - ``UncrossTest``
     - one call book for each rule of the price choice, hidden quantity that
       changes the price, empty, one-sided and uncrossed calls, a crossed
       range over the whole window, and a replace and a cancel in the call
   * - ``CallRandomTest``
     - random pre-open books on 16 instruments from eight ports, the open,
       then continuous trading, with the auction price checked against the
       books rebuilt from the journal
   * - ``DeepUncrossRandomTest``
     - deep random call books on three instruments (480 orders, about 30 %
       icebergs) from eight sessions that all sit in one of two STP groups,
       then the open. The auction price and volume are checked against our
       own search, at least 60 uncross fills are wanted, some of them
       between sessions of one group, and no uncross trade record may carry
       a reason or the aggressor bit
   * - ``UncrossEmptyLevelsRateTest``
     - a call book of one-lot bids at 100 to 129 and one-lot asks at 71 to
       100 on one instrument, then the open. The uncross must give 30 fills
       of one lot at 100, each emptying the best bid and the best ask, and
       with every output ready its trade records must be at most 4 cycles
       apart on the journal port
   * - ``VolatilityTest``
     - interruptions started by market, limit, IOC and sell sweeps, an FOK
       held back by the band, call-phase rules during the interruption, a
       halt and resume inside it, the end on a tick and the uncross
   * - ``HaltCallTest``
     - a halt in pre-open, rejects and cancels while halted, resume, open
   * - ``KillTest``
     - kills of a deep continuous book, a crossed call book, a book that is
       uncrossed by the command just before, a halted instrument and an
       instrument above 63, with the cancel order checked
   * - ``UncrossStallTest``
     - a journal held through a deep uncross, the global halt that follows
       and resume-all
   * - ``ResumeStallRaceTest``
     - the resume-all race above
   * - ``FeatureRandomTest``
     - 64 instruments and eight ports with every order type, replaces, mass
       cancels, field errors, every STP action, bands, and halts, kills,
       pre-open and open cycles and session kills while trading (in both
       builds)
   * - ``SnapshotRandomTest``
     - the same traffic with snapshots of depth 4 on a 1,024 ns tick, then
       70 more ticks so that every instrument is snapshot (in both builds)
   * - ``SnapshotLimitTest``
     - snapshots over limit orders, cancels and mass cancels only, with
       halts and resumes and no call phase, so that the snapshot path is
       checked on its own
   * - ``BuildOptionTest``
     - the behaviour of each build option in the build under test
   * - ``RemovedOptionTest``
     - every message and setting that needs an option, with the answer of
       the build under test (in both builds)
   * - ``SliceStpTest``
     - an iceberg of another group refreshes twice within the sweep before
       the aggressor reaches an order of its own group on the next level,
       for each action and for limit, IOC and market aggressors
   * - ``FokStpSliceTest``
     - the FOK pass over the same layout, one unit above and exactly the
       count, for each action and for a market FOK
   * - ``FullRemainderTest``
     - the level pool full with icebergs, FOKs, an IOC, replaces and a
       market remainder, and a level total of 2^32 - 1 met by an iceberg, a
       replace into the level and plain orders at and above the room left
   * - ``MapFullTest``
     - 2,312 client order IDs whose buckets in all three tables lie in sets of
       256 buckets take every way of those buckets and the stash (the map
       model of the testbench picks them and predicts every placement), then
       orders, an iceberg, two replaces and a cancel meet the full corner
   * - ``DirectoryFullTest``
     - 904 levels whose buckets in both tables lie in sets of 200 buckets,
       created from one port until the directory model refuses the next
       one, then orders of every type, a replace and a cancel against the
       refused keys
   * - ``SnapshotHoldTest``
     - snapshots of depth 255 on four books of 120 levels a side on a
       1,024 ns tick while a session trades at the top, with the market data
       port held for 1,500 cycles in the middle of one snapshot

   * - ``OneSideStressTest``
     - 4,000 messages released back to back on one instrument, mostly bids
       on three prices, with every order type, STP groups, runs that empty
       the top level and rest on it, two orders making one new level, an
       order right behind its session's mass cancel, an order followed by
       its own replaces and cancel, and a reused client order ID
   * - ``FullStoreStressTest``
     - the same traffic with the order store held at 12 free handles, so
       that orders take the handle the message before them freed
   * - ``TwoInstrumentStressTest``
     - messages alternating between two instruments, sweeps over several
       levels, FOK kills, and a dynamic band whose interruptions end by a
       close and an open (in both builds)
   * - ``IcebergRefreshStressTest``
     - icebergs with small peaks on one ask price refreshed by small buys
       while new orders, replaces, cancels and FOK orders arrive on that
       level
   * - ``ShortLevelSweepTest``
     - 3,000 messages a run on one instrument whose book has ten short levels
       a side (one to three orders, icebergs of peak 1 or 2 at the heads and
       behind plain orders), from seven sessions in three STP groups with
       every action. Limit, IOC, FOK and market orders sweep two to eight
       levels, and each is followed right behind by one to three cancels,
       replaces or new orders on the three levels behind the touch it
       started from. Small aggressors refresh icebergs, two sweeps of one
       side come back to back, and every burst fills the thin levels again.
       The input runs twice with a reset in between, first with random
       backpressure on every output port (each report port ready on 40 % to
       80 % of the cycles, the market data and journal ports on 30 % to
       80 %), then with every output ready. The ready run takes each step
       at the cycle of the backpressure run, so every input keeps its stamp
       relative to the start of the run. Both runs are checked against the
       model, and the two journals must be the same beat for beat once the
       stamps are moved by the distance between the two starts (in both
       builds)
   * - ``ShortLevelCallTest``
     - the same traffic with every third burst a call: a close and a
       pre-open, 90 orders, cancels and replaces over a crossed range of
       short levels with icebergs, then the open, whose uncross is followed
       right behind by four sweeps, each with its cancels and replaces for
       the levels ahead

Trading states have their own testbench (``dv/top/tb_top_states.py``).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it drives
   * - ``TieBreakTest``
     - every rule of the uncross price choice, a touching book, a volume
       above 32 bits, an asks-only and an uncrossed call, hidden quantity
   * - ``WindowUncrossTest``
     - 512 candidate prices after a recenter, the search timed against a
       two-candidate book and the specification's bound, and the fills
       against 4 cycles each on the market data port
   * - ``MoveToContinuousTest``
     - opens from closed and from pre-open, closes of crossed books,
       refused state commands and a kill of a closed instrument
   * - ``InterruptionRulesTest``
     - five ways into an interruption with each remainder rule, tick counts
       through halts, kills and length changes, two ending on one tick
   * - ``InterruptionStallTest``
     - ticks under a global halt, and a kill and resume during the stall
   * - ``KillPaceTest``
     - kills of a deep book, a crossed call book, an interruption and a
       book right behind its uncross
   * - ``BandReferenceTest``, ``BandStpTest``, ``OverlapReferenceTest``,
       ``FollowerReferenceTest``
     - the dynamic band reference after fills of each aggressor kind, after
       an uncross, after STP, and with other messages right behind
   * - ``UncrossPriceKeptTest``
     - an uncross, a fill that moves the last trade price on, then commands
       on the same and on another instrument that must leave it there
   * - ``ReducedStateTest``
     - breach, interruption and pre-open rules with the expectations of the
       build under test (in both builds)
   * - ``StateRandomTest``
     - eight ports at full rate on six instruments with every order type,
       icebergs, state commands, kills, limit changes, band breaches, ticks
       and journal stalls (in both builds)
   * - ``RecordWriteTest``
     - commands released right after initialisation, instrument commands
       followed at once by an order on that instrument, and interruptions
       that end on a tick next to ones that start right after it
   * - ``SessionMixRandomTest``
     - eight sessions of limit, IOC, FOK and iceberg orders, cancels, replaces
       and mass cancels on three instruments that move between the call and
       continuous trading and two that halt and resume, with session kills
       and unkills, slow report ports, a slow market data port that is also
       held past ``STALL_BOUND``, and a reset in the middle of the first
       half (in both builds, ``dv/top/tb_top_soak.py``)

Reset and rate tests
--------------------

The reset tests sit in ``dv/top/tb_top.py`` with the other whole-block tests,
except the resets inside the book engine's long operations, which have a
module and a build of their own (``dv/top/tb_top_reset_ops.py``).
The logic leaves reset at the second edge after ``rst_ni`` rises, so the first
cycle out of reset is the one that ends on the third edge. A watch in
``ResetPortTest`` and ``ResetHeldJournalTest`` samples every port at each edge
in reset and at that first edge. There, every ingress ``tready``, every output
``tvalid`` and ``pready`` must be low (``pready`` is allowed high at the first
edge, where an access may complete).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it drives and checks
   * - ``ResetTest``
     - a reset in mid-traffic, then a port enable, an ID read and an ingress
       message right after it, and traffic again
   * - ``ResetPortTest``
     - two resets alone. In the first, an ID read is set up in reset and held
       in its access phase, and must complete one cycle after the first
       cycle out of reset with the ID value. In the second, an ID read is set
       up in the first cycle out of reset and must complete in its first
       access cycle. Every gateway offers a message from the edge after
       ``rst_ni`` rises, and every port is enabled at once. No ingress may
       take a beat while ``STATUS.init_done`` still reads clear, and every
       message must then be sequenced and answered. Every output is ready
       from the first cycle out of reset, the first journal record must be
       number 1 with global number 1, and every session's first report the
       port-up session report numbered 1
   * - ``ResetHeldJournalTest``
     - random traffic on four ports, the journal held not ready for 300
       cycles while reports are pending, then a reset with the journal still
       held. The streams seen before the reset are checked as a prefix, so a
       report or market data message whose journal record never left fails.
       After the release the journal is ready again and a second period of
       traffic is checked in full
   * - ``UncrossResetTest``, ``MassCancelResetTest``, ``HeldSweepResetTest``, ``SessionKillResetTest``
     - a reset inside a long operation: the uncross of a call book of four
       levels a side headed by refreshing icebergs, a mass cancel of 100 bids
       each alone on its level and rested best first, a market sweep of 32
       levels whose remainder is cancelled while the journal is held for 400
       cycles, and the bulk cancel of a session kill over 128 orders. Each
       operation runs once without a reset, and the span from its input
       record to its last record on the journal sets the reset points, at 2,
       25, 50, 75 and 95 % of the span, with more near the start of the
       uncross and at 30 to 160 cycles into the held sweep, whose span starts
       at the last ingress beat of the sell. At each point the book is built
       again on a fresh block and the operation cut there. The streams before the reset are checked as a
       prefix. After it, a ``PORT_ENABLE`` read (set up in reset on every
       other point) must complete one cycle after the first cycle out of
       reset and read 0, a ``PORT_ENABLE`` write enables one port at once,
       ``STATUS`` shows no port live or dead, no ingress may raise ``tready``
       while ``STATUS.init_done`` reads clear, that port's message offered
       from the reset must wait for ``init_done``, and a port left down must
       take nothing. Market orders on both sides and mass cancels of the
       operation's sessions then look for anything left in the book, random
       traffic follows, and every stream is checked against a fresh model,
       with the journal, market data and every report stream numbered from 1

The rate tests write their figures into ``build/PerfTest/perf.txt``, one row
a figure, and each test replaces only its own rows. The tests of
``dv/top/tb_top_rates.py`` and ``dv/top/tb_top_shapes.py`` run in builds of
their own, so they write to ``build/PerfTest/rates.txt`` instead. A figure with a target is
written as ``<measured> target<=<limit>`` and the test fails when any is above
its limit. The journal and every other output are always ready. The rate at
the sequencer output is taken over the middle 80 % of the releases while
eight ports send back to back.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Figures
   * - ``PerfTest``
     - plain limit orders of one lot with at most one fill over four
       instruments, fill spacing of sweeps over three book shapes at the book
       output and on the journal port, and release to first report
   * - ``OneLevelRateTest``
     - plain limit orders with at most one fill, every port on one instrument
       and price
   * - ``RefreshFillTest``
     - a sweep over three levels in which icebergs refresh to the tail of
       their levels, behind and in front of plain orders and then alone, at
       most 4 cycles between fills at the book output and on the journal port
   * - ``IocRateTest``
     - limit IOC orders with exactly one fill, at most 16 cycles a message.
       Over eight instruments, one a port, each port first rests one lot at
       each of 60 rising prices, and its IOC of two lots at each price in
       turn fills that lot alone and cancels the other (with journal
       compaction, 14 journal beats). On one price level, 480 resting lots
       are met by IOC orders of one lot, each filled whole by one order. The
       test checks from the journal that every IOC filled exactly once, and
       the spacing of the input records on the journal port is recorded as
       well, without a target
   * - ``MessageRateTest``
     - post-only orders that rest, spread and on one level (at most 16),
       cancel-replaces to a new price and cancels, which are recorded only
   * - ``IcebergLevelRateTest``
     - one level of six plain orders of 2 alternating with six icebergs of 6
       showing 2, swept by one buy, at most 4 cycles between fills at the
       book output and on the journal port
   * - ``LongIcebergLevelRateTest``
     - the same shape over twenty pairs, plain orders of 1 and icebergs of 2
       showing 1, taken whole by one buy of 60 in 60 fills, with the same
       targets. The sweep lookahead of the specification holds only two
       orders ahead, which is not enough for the first pass over a level
       this long, so the test fails until the lookahead or the target
       changes
   * - ``BulkCancelRateTest``
     - sessions holding 300, 300, 150 and 200 orders over four instruments.
       A mass cancel filtered to the instrument on which the first session
       holds its first 100 orders, mass cancels filtered to an instrument on
       which the session holds nothing (300 and 150 skipped), an unfiltered
       mass cancel, a session kill and an instrument kill. The mean spacing
       of the cancel records on the journal port must be at most 4 cycles.
       The cycles per skipped order are the difference of the two mass
       cancels that cancel nothing over the 150 orders between them, so the
       fixed cost drops out, and must be at most 2
   * - ``FullSessionBulkRateTest``
     - the same bulk cancels on four sessions of 1,101 to 1,400 orders, each
       session's orders on consecutive handles, with the same targets
   * - ``MixedLevelRateTest``
     - one level of 48 asks drawn on the run seed from plain orders,
       icebergs of two to four slices and orders (some of them icebergs) of
       a session in the aggressor's STP group, swept whole by one buy whose
       session cancels resting orders of the group. The order of fills and
       self-trade cancels must be the one that price-time priority with
       refresh to the tail gives, and every further fill must come at most
       4 cycles after the fill before it, at the book output and on the
       journal port. A self-trade cancel between two fills adds 4 cycles to
       that gap, the time a fill is given
   * - ``IcebergOnlyLevelRateTest``
     - a level of ten icebergs of two slices, each filled once, refreshed to
       the tail and met again, and a level of eight icebergs of three
       slices, each swept whole by one buy, with the same targets
   * - ``UncrossIcebergRateTest``
     - a call book of four bid and four ask levels, each headed by an
       iceberg with a second iceberg further back, so that both sides
       refresh to the tail during the uncross (price 100, 44 lots in 37
       fills). The fills must match our own execution of the book, and the
       uncross trade records must be at most 4 cycles apart on the journal
       port
   * - ``RandomShapeRateTest``
     - random books on instruments of their own, drawn on three fixed shape
       seeds from the run seed: one to eight dense or sparse levels of up to
       six orders, plain or icebergs of random peak and total, from sessions
       whose STP groups and actions are drawn so that each action is present.
       Each book is swept by one to three limit, market, IOC or FOK orders in
       continuous trading, and crossed call books are uncrossed by an open
       from pre-open. Every trade record of one message or one uncross must
       reach the journal port at most 4 cycles after the one before, with
       4 cycles more for each self-trade cancel between them. Each late fill
       is written with its book and its aggressor or open to
       ``build/RandomShapeRateTest/late_fills.txt``
   * - ``RemainderSweepRateTest``
     - sweeps that leave a remainder, one order of 2 lots a level from
       several sessions and one sell of 74: a market IOC, a limit day whose
       remainder rests and a limit IOC and a limit day that stop at their
       limit with a level beyond, over 32 levels, and a market IOC and a
       limit day over seven levels spread over the window and a market IOC
       over two levels. Every further fill, the last one included, must come
       at most 4 cycles after the one before it at the book output and on
       the journal port, and the last trade record must carry the remainder
       cancel when the remainder is cancelled. Two market IOCs stopped by
       self-trade prevention, at an order behind the last one filled and at
       the next level's head, are recorded without a target (a known issue
       of the README)
   * - ``ReconnectHeldJournalTest``
     - with ``HIGH_WATER`` at 8 and the report port of session 1 held, the
       journal port is held while six more reports queue, then the port is
       disabled and enabled again and two orders rest. After both ports are
       released the new connection must still be enabled, its orders resting
       and a probe order accepted
   * - ``SlowConsumerResetTest``
     - a session shut at the high-water mark while the journal port is held
       inside the slow-consumer record, with resets at the disconnect
       notice's first and last beats, 8 cycles later, right after the record
       is taken and during the hold. No report beat may leave before the
       journal port has taken its outcome's record

Specification bounds and holds have their own testbenches
(``dv/top/tb_top_spec.py`` and ``dv/top/tb_top_spec2.py``). The hold figures are taken on the journal port,
from the first beat of an item's input record to the first beat of the next
input record, and count only when the next item was stamped before the first
record left, so it was waiting. Every output is ready unless the test holds
it.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it drives and checks
   * - ``FokPassTimeTest``
     - killed FOK orders over 40 ask levels of one lot 8 ticks apart, which
       span six leaf words, from a session without an STP group, and over one
       level of 24 orders, 6 of them icebergs, from a session with a group,
       three times each, every one followed by a resting order. A limit IOC that does not cross is the baseline. The
       longest FOK hold may pass the shortest IOC hold by at most 16 cycles
       plus 4 a level, or with the group 16 plus 4 an order and 2 an iceberg
   * - ``SnapshotTimeTest``
     - snapshots of depth 32 on a 1,024 ns tick, with instrument 0 holding 40
       levels a side and the instruments after it empty, while a stream of
       rejects keeps a message waiting behind every tick. The deep snapshot
       must send 64 levels within ``8 d + 24`` cycles of the market data
       port, and its hold may pass the shortest hold of an empty snapshot by
       at most ``8 d``
   * - ``MarketDataStallTest``
     - ``STALL_BOUND`` at 40 and one level message held on the market data
       port while a port sends orders outside the window, which need no
       market data. After ``STATUS.journal_stall`` is seen, ``RELEASED`` is
       read, and no port message may be released in the next 400 cycles
       although the stream still waits. One stall event, ``WINDOW`` rejects
       before it and ``INSTR_STATE`` after it, and an order accepted after
       resume-all
   * - ``LeavingPortTest``
     - a quiet live port holds back five orders of a second port, which then
       takes a message stamped 20 us ahead and is disabled. Once the quiet
       port speaks, the five orders must be released in order ahead of the
       port-down event and accepted, and the later message must be dropped
       from the buffer and counted in ``DROP_COUNT``
   * - ``ReportLatencyTest``
     - four quiet accepts, then four sessions sending IOCs that fill,
       resting orders, their cancels and window rejects back to back, so the
       journal port sets the pace. Every report is matched with its journal
       record. The oldest release entry may leave 6 cycles after its record
       and each entry behind it one cycle after the one before, and the
       shortest quiet lag from record to report is added for the egress queue
       and port. A report behind another of its port may start 5 cycles after
       that one's bound
   * - ``StaleHeartbeatTest``
     - an order sets the watermark, then a heartbeat 300 ns below it, an
       order at the watermark, a heartbeat 1 ns below it and a later order.
       Both heartbeats must be dropped and counted in ``DROP_COUNT[0]`` with no
       report, the three orders accepted, and the last one filled by an order
       of a second port
   * - ``KillReconnectTest``
     - a session kill cancels the session's resting order, and the session's
       orders are rejected with ``SESSION_KILLED`` before and after a
       port-down and port-up. After an unkill an order is accepted again and
       trades with an order that rested meanwhile
   * - ``TimerRulesTest``
     - ticks with ``TICK_INTERVAL`` at 100, then at 2,048 changed to 3,000
       while running, then at 2,048 with steps of ``time_i`` of 10,000,
       5,000 and 1,024 ns, with orders on two ports throughout. Each write and
       step is placed at least 150 ns from a multiple. The ticks must be
       exactly the multiples of 1,024, of each interval between its writes,
       and across a step only the largest multiple passed
   * - ``RejectInstrumentTest``
     - a new order and a cancel naming instrument 64, a filtered mass cancel
       naming 200, an unfiltered mass cancel naming 200 and an instrument
       command for 255. Every reject report and record, the refused command's
       record and the mass-cancel-done must repeat the whole 8-bit field
   * - ``BulkCancelPaceTest``
     - 100 bids alone on their levels and rested best first, then 150 bids
       and 150 asks the same way, each cancelled by a mass cancel, and the 300
       again by a session kill, so every cancel removes its side's best
       level. Each must end within the specification's bulk cancel bound
   * - ``SweepLastFillTest``
     - 32 bids of 2 lots one a level, swept by a market IOC for 74, a limit
       IOC stopped at its limit and a limit day order whose remainder rests.
       Every further fill, the last included, must reach the journal port at
       most 4 cycles after the one before
   * - ``SweepStpStopTest``
     - market IOC sells of 74 over 12 bids of 2 lots one a level, stopped by
       self-trade prevention at a bid of the aggressor's group behind the
       last bid filled in its level and at the head of the next level, once
       for an aggressor that cancels itself and once for one that cancels
       both. The last trade record must carry the STP cancel in the first
       case, and both cancels keep records of their own in the second. Every
       further fill, the last included, must come at most 4 cycles after the
       one before at the book output and on the journal port
   * - ``SweepLevelMoveTest``
     - one-lot bids of two at 200 and three at 199 swept by a limit sell of 5
       at 199, and the mirror on the ask side, each on a fresh instrument.
       Every further fill must come at most 4 cycles after the one before,
       at the book output and on the journal port
   * - ``SweepIcebergMoveTest``
     - asks of 2 at 200, 5 at 201 and an iceberg of 6 showing 2 at 202 swept
       by a market buy of 12 and by a limit buy of 9 at 202, and again with
       two plain orders at 201. Every further fill must come at most 4 cycles
       after the one before, at the book output and on the journal port
   * - ``UncrossSecondFillTest``, ``UncrossKilledBookTest``
     - an uncross whose first fill empties the best bid level and moves onto
       an unread iceberg head, on a fresh book and after an earlier book on
       the instrument was built and killed. Every further uncross fill must
       come at most 4 cycles after the one before
   * - ``StpStopLastFillTest``
     - eight bids of 2 lots one a level from other sessions, swept by a
       market IOC for 74 whose session cancels the aggressor on a self-trade,
       and stopped by a bid of its own STP group at the head of the next
       level, then by one behind the last order filled in the same level. The
       last trade record must carry the ``STP`` cancel, and every further
       fill, the last included, must come at most 4 cycles after the one
       before at the book output and on the journal port
   * - ``UncrossIcebergEndsTest``
     - an uncross of eight one-lot icebergs showing their whole quantity at
       one bid price against eight at one ask price, so that every fill ends
       an iceberg on each side with an unread iceberg behind each head. Every
       further uncross fill must come at most 4 cycles after the one before
   * - ``UncrossOneSideEndsTest``
     - one-lot icebergs showing their whole quantity, five at each of two bid
       levels, against one-lot plain asks at two levels, so that every fill
       ends an iceberg on one side and a plain order on the other, and then
       the same with the sides swapped. In this test and the four below,
       each side of a call comes from one port, so time order within a level
       is the order of entry, the fills must match our own execution of the
       book and every further uncross fill must reach the journal port at
       most 4 cycles after the one before, with every output ready
   * - ``UncrossEndsLevelsTest``
     - three one-lot icebergs at each of four bid and four ask levels, so
       that every fill ends an iceberg on both sides and every third fill
       also empties a level on both sides
   * - ``UncrossLastSliceTest``
     - icebergs of 3 to 7 lots showing 1 to 3, which refresh during the
       uncross until their hidden quantity is used up and end on their last
       slice, at two levels a side. A second call has four icebergs of two
       one-lot slices at each of two levels a side, so the last slices end
       one after another on both sides and the next fill moves to a level of
       unread icebergs
   * - ``UncrossMixedEndsTest``
     - two levels a side that mix one-lot and two-lot icebergs showing their
       whole quantity with plain orders, so that fills end an iceberg against
       a plain order, two icebergs or two plain orders, and some take part of
       an order only
   * - ``UncrossPartialEndTest``
     - eight one-lot bid icebergs at 101 and a plain bid of 5 at 100 against
       ten one-lot ask icebergs at 99, so that the icebergs end on both sides
       and the last two fills take part of the plain bid, and then the same
       with the sides swapped
   * - ``UncrossHandleOrderTest``
     - a call book of 24 one-lot icebergs and 24 icebergs of 3 showing 1 on
       each side, then icebergs of 5 showing 1 on eight other instruments
       until every one of the 16,384 handles has been handed out. The uncross
       ends all 96 icebergs and frees 192 handles. Plain orders and icebergs entered in
       turn must then take exactly those handles, in the order in which the
       fills freed them (bid before ask in a fill, and each main record
       before its extension), and the next order must find the store full.
       The test replays the free list from the trade records and compares
       the handle of every accept report, and the scoreboard compares every
       handle against the model
   * - ``SweepHandleOrderTest``
     - the same full store, with three ask and three bid levels that mix
       icebergs and plain orders swept whole by an IOC buy and then by an
       IOC sell. After each sweep, plain orders and icebergs entered in turn
       must take exactly the freed handles in the order of the fills. Their
       session is then mass cancelled, which frees handles taken from the
       free list in ascending handle order rather than in entry order, and
       new orders must take those in that order. The handles are checked as
       in ``UncrossHandleOrderTest``
   * - ``StpIcebergStopTest``
     - market IOC sells of 40 over bids of 2 lots one a level, from a session
       that cancels itself on a self-trade, stopped by an iceberg of its own
       STP group at the head of the next level or behind the last bid filled,
       by a plain bid of the group that an iceberg of 4 showing 2 refreshes
       behind, and by one heading the level after that iceberg was filled out
       in two slices. The last trade record must carry the ``STP`` cancel
   * - ``StpDeepLevelStopTest``
     - sells stopped by a bid of their own group heading the level after
       levels of two and of three orders, by market IOC and limit IOC
       aggressors that cancel themselves and a market IOC that cancels both,
       and by a bid of the group behind three orders of one level
   * - ``StpAskStopTest``
     - buys over eight asks one a level, stopped by an ask of their group
       heading the next level, so the stop is two levels ahead of the fill
       before the last. A market IOC and a limit IOC cancel themselves, a
       market IOC cancels both, and a last case stops at an iceberg head of
       the group after four one-lot levels
   * - ``StpRestingMoveTest``
     - sweeps by a session that cancels the resting order on a self-trade,
       where a level move lands on a plain order or an iceberg of its group,
       which is cancelled before the sweep fills on, on both sides and in
       levels of icebergs. For example a bid at 210, then at 209 a group bid
       and two others, at 208 a group iceberg and a bid, and a bid at 207,
       swept by a market sell, give five fills and two cancels
   * - ``IcebergMoveTest``
     - sweeps that leave levels of one, two and three plain orders for a
       level headed by an iceberg, on both sides, with limit, limit IOC and
       market aggressors, and with a plain order behind the iceberg in some
       levels, so the iceberg refreshes behind it
   * - ``RefreshedIcebergMoveTest``
     - level moves onto an iceberg whose extension was refreshed by an
       earlier fill from another session, before the better level was rested:
       an iceberg alone in its level refreshed once and twice, and an iceberg
       refreshed behind a second one, after levels of one and two orders
   * - ``ShortLevelChainTest``
     - chains of levels of one order each that alternate plain orders and
       icebergs of one to three slices, eight dense levels on each side and
       five asks spread over several leaf words, each swept whole
   * - ``GapLastFillTest``
     - limit IOC and limit day sweeps whose last fill empties a level while
       the next level lies across a run of empty price slots, beyond the
       limit (eight bids at 210 down to 203 with the next at 150, sold at
       180) or inside it, on both sides, and IOCs over one-lot levels that
       each sit in a leaf word of their own. Also in the reduced build
   * - ``PlainLevelMoveTest``
     - plain one-lot levels of one, two and three orders in changing order,
       dense and spread over the window, swept by limit and market orders on
       both sides. Also in the reduced build
   * - ``IcebergAfterShortLevelTest``
     - sweeps from a session outside any STP group that reach an iceberg
       head right after a level of one plain order, where the level before
       ends with a plain order read but not yet taken (asks of 1 and 1 at
       200, 2 at 201 and an iceberg of 6 showing 3 at 202, bought by a
       market order of 10) or with an iceberg's last slice (an iceberg of 2
       showing 1 and a plain ask of 1 at 200, 1 at 201 and an iceberg of 5
       showing 1 at 202, bought for 9), and a book of bids of 1 and 2 at
       210, 1 at 209, then 1, an iceberg of 3 showing 2 and 1 at 208, sold
       by a market IOC of 9
   * - ``FillBeforeRestingCancelTest``
     - asks of 1 at 190 and 2 at 191, then at 192 an iceberg of 6 showing 4
       of the aggressor's group and a plain ask of 1, bought by a market IOC
       of 60 that cancels resting orders of its group. The fill at 191
       empties its level ahead of the iceberg, which is cancelled before the
       fill at 192
   * - ``RestingCancelMoveTest``
     - bids of 2 at 210, then at 209 two bids of 2 of the aggressor's group
       and an iceberg of 3 showing 1, sold by a limit IOC of 60 at 209 that
       cancels resting orders of its group, so two cancels come one after
       the other right after a level move. Also the book of
       ``StpRestingMoveTest`` with a bid of the group and an iceberg of the
       group at the heads of two levels, sold by a market order of 40

Every test of ``dv/top/tb_top_pace.py`` rests each book on an instrument of
its own and checks the sweep's trade records and self-trade cancels, then
requires every further fill to reach the journal port at most 4 cycles after
the fill before it, plus 4 for each resting self-trade cancel between the
two. The gaps at the book output are written beside them without a target.
The figures go to ``build/PerfTest/pace_1111.txt``, and those of the reduced
build to ``pace_0000.txt``.

Every test of ``dv/top/tb_top_move_pace.py`` rests each book on an instrument
of its own, one order after another so that time order is the order given,
and sweeps it with one aggressor. The trades and the resting self-trade
cancels of the sweep, and the end of its remainder, must match our own
working of the book from the matching rules, besides the model comparison.
Every further trade record must reach the journal port at most 4 cycles
after the one before, plus 4 for each resting self-trade cancel between the
two, with every output ready. The directed tests also sweep each book on the
other side, with prices mirrored about 200. The gaps at the book output are
written beside them without a target, and the figures go to
``build/PerfTest/move_pace.txt``.

Three scenario files in ``dv/tests/cases`` hold the uncross example of the
specification, an FOK over two levels and a replace that keeps priority, and
``top::UncrossCaseTest``, ``top::FokCaseTest`` and ``top::ReplaceCaseTest``
play them with their expected reports written out in full.

With ``AME_TEST_AGAINST_MODEL=1`` the book tests take only the sequenced stream
from the design and check their own expectations and the model-free
invariants against the model's outputs. We use it to check a new test, or the
model, before the design has the feature.

The random tests take their message counts from ``AME_FEATURE_MESSAGES``,
``AME_SNAPSHOT_MESSAGES`` and ``AME_CALL_MESSAGES``, and the full-structure
tests from ``AME_STORE_ICEBERGS`` and ``AME_LEVEL_ORDERS``. The defaults keep
each test to a few minutes.

Before a release we run the random and stress tests over many seeds and with
longer streams than CI does, using ``dv/top/soak.py``. It builds the top of
each named build once and runs test classes of the suite over a range of
seeds, by default every random test in both builds on seeds 1 to 60, for
example::

  .venv/bin/python dv/top/soak.py -j 2
  .venv/bin/python dv/top/soak.py --builds reduced --seeds 100-139 --sim-seed 20240611 \
      --tests RandomTest,StateRandomTest:AME_STATE_MESSAGES=5500 --max-cycles 2000000

Every run adds a line to ``build/soak/soak.txt`` with its seed, the cycles it
simulated and its result, and the log of a failing run is kept beside it. The
run seed drives the stimulus and, unless ``--sim-seed`` is given, also the
random power-up values. ``-j`` runs that many simulations at once, each in a
folder of its own that is removed when it passes, and ``--set`` gives a
setting to every run. ``--max-cycles`` raises the cycle watchdog above the
400,000 cycles of the suite, and with it the 200,000 cycles that a test waits
for its gateways to send their messages and the 20,000 it waits for the
outputs to drain (``AME_SENT_LIMIT``). A setting after
a test name is passed to that test's runs only. Every sweep builds before
its first run, so two sweeps that run at the same time need their own build
folders (``--name``), and ``--reuse`` runs the executables already in the
folders without checking them against the sources. The script is not part of
``make test``.

Cover points
------------

Every cover point uses ``AME_COVER`` and is checked by ``make coverage``. The
last column gives the tests that hit it in the coverage run. A unit
testbench that runs all its cases in one simulation, such as the book engine
with the real structure units, is named by its pytest function
(``unit/book::test_uncross_units``).

``PendingFull_C`` is hit only in the ``slow_levels`` build of the book engine
testbench. The real level index takes the cancel step's level writes as fast
as they come, so no book shape holds more than one of them pending, and the
stand-in of that build takes no request in 12 cycles of every 32 to fill the
step's three.

.. list-table::
   :header-rows: 1
   :widths: 18 24 34 24

   * - Unit
     - Name
     - Event
     - Hit by
   * - ``ame_sequencer``
     - ``EqualWatermarkPassed_C``
     - a port is released while another live port has no head and a
       watermark equal to the release stamp, and ranks after it
     - ``unit/sequencer::random_order_two_timings``, ``top::EqualStampTest``
   * - ``ame_sequencer``
     - ``DeathWhileHeadWaits_C``
     - a port dies while another port holds a head
     - ``unit/sequencer::death_releases_tied_port``, ``top::DeathTest``
   * - ``ame_sequencer``
     - ``EventBeforeEqualHead_C``
     - an internal event is released while a port head has the same stamp
     - ``unit/sequencer::ticks_interleave_with_ports``, ``top::RandomTest``
   * - ``ame_ingress``
     - ``DropFrame_C``
     - drop for ``tlast`` not on the fourth beat
     - ``unit/ingress::mixed_traffic``, ``top::IngressErrorTest``
   * - ``ame_ingress``
     - ``DropKeep_C``
     - drop for a ``tkeep`` other than ``8'hff``
     - ``unit/ingress::mixed_traffic``, ``top::IngressErrorTest``
   * - ``ame_ingress``
     - ``DropType_C``
     - drop for an unknown message type
     - ``unit/ingress::mixed_traffic``, ``top::IngressErrorTest``
   * - ``ame_ingress``
     - ``DropRegress_C``
     - drop for a stamp below the watermark
     - ``unit/ingress::mixed_traffic``, ``top::IngressErrorTest``
   * - ``ame_ingress``
     - ``DropStale_C``
     - drop for a stamp equal to the join time
     - ``unit/ingress::port_states``, ``top::IngressErrorTest``
   * - ``ame_ingress``
     - ``DropFuture_C``
     - drop for a stamp past ``FUTURE_BOUND``
     - ``unit/ingress::future_bound_edges``, ``top::IngressErrorTest``
   * - ``ame_session``
     - ``BackToBackSession_C``
     - a counted message directly behind another of its session
     - ``unit/session::back_to_back``, ``top::RandomTest``
   * - ``ame_session``
     - ``PortUpThenMessage_C``
     - a message directly behind its port-up
     - ``unit/session::back_to_back``, ``unit/session::session_events``
   * - ``ame_session``
     - ``Duplicate_C``
     - ``SEQ_DUPLICATE`` reject
     - ``unit/session::sequence_numbers``, ``top::SessionRulesTest``
   * - ``ame_session``
     - ``Gap_C``
     - ``SEQ_GAP`` reject
     - ``unit/session::sequence_numbers``, ``top::SessionRulesTest``
   * - ``ame_session``
     - ``Throttled_C``
     - ``THROTTLED`` reject
     - ``unit/session::throttle_windows``, ``top::SessionRulesTest``
   * - ``ame_egress``
     - ``ShutAtMark_C``
     - a report finds the queue at the high-water mark and shuts the session
     - ``unit/egress::high_water_burst``, ``unit/egress::mark_zero``,
       ``top::SlowConsumerTest``
   * - ``ame_egress``
     - ``ReopenWithBacklog_C``
     - a port-up reopens the queue while reports wait behind the output
       register
     - ``unit/egress::reopen_on_last_beat``, ``unit/egress::random_traffic``
   * - ``ame_egress``
     - ``NoticeQueued_C``
     - the slow-consumer session report of a shut queue is queued as the
       disconnected report
     - ``unit/egress::notice_waits_for_event``, ``top::SlowConsumerTest``,
       ``top::SlowNoticeHeldJournalTest``
   * - ``ame_egress``
     - ``ReopenBeforeNotice_C``
     - a port-up reopens a shut queue that has not sent its disconnected
       report
     - ``unit/egress::notice_waits_for_event``, ``top::ReconnectInHoldTest``
   * - ``ame_seq_event_queue``
     - ``StaleSlowDropped_C``
     - a slow-consumer request of an old connection is dropped
     - ``unit/sequencer::stale_slow_consumer``, ``top::ReconnectInHoldTest``
   * - ``ame_journal``
     - ``StallRequest_C``
     - a journal stall request
     - ``unit/journal::stall_bound``, ``top::OutputBackpressureTest``,
       ``top::GlobalHaltTest``
   * - ``ame_report``
     - ``SelfFill_C``
     - a fill with both sides in one session gives a self-fill report
     - ``unit/report::directed_kinds``, ``top::RandomTest``
   * - ``ame_report``
     - ``UncrossSelfFill_C``
     - an uncross fill with both sides in one session gives a self-fill
       report
     - ``unit/report::test_report``
   * - ``ame_report``
     - ``SnapshotEnd_C``
     - the end part of a snapshot leaves the report stage
     - ``unit/report::test_report``
   * - ``ame_report``
     - ``RemainderFold_C``
     - the remainder cancel that follows a trade left open is folded into
       its held record
     - ``unit/report::test_report``
   * - ``ame_report``
     - ``MarkedFold_C``
     - the remainder cancel after a fill that carries its reason writes no
       record
     - ``unit/report::test_report``, ``top::RemainderSweepRateTest``
   * - ``ame_report``
     - ``MarkedSend_C``
     - a fill that is not the last outcome of its item is sent at once
     - ``unit/report::test_report``, ``top::RemainderSweepRateTest``
   * - ``ame_report``
     - ``WideInstrumentReject_C``
     - a reject names an instrument above 63
     - ``unit/report::test_report``
   * - ``ame_level_dir``
     - ``KickIntoStash_C``
     - a kick ends with an entry placed in the stash
     - ``unit/level_index::directory_stress``
   * - ``ame_level_entry``
     - ``RecordBehindRemove_C``
     - a level read or write enters right behind a remove
     - ``unit/level_index::record_behind_remove``
   * - ``ame_level_entry``
     - ``RecordBesideSearch_C``
     - a level read or write enters while a best-level search is in flight
     - ``unit/level_index::best_removes_overlap``
   * - ``ame_level_entry``
     - ``RemoveBesideSearch_C``
     - a remove enters while a best-level search is in flight
     - ``unit/level_index::best_removes_overlap``
   * - ``ame_level_entry``
     - ``RemoveBesideDecide_C``
     - a remove enters while the remove ahead of it decides
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_entry``
     - ``RemoveTurn_C``
     - a queued remove takes its turn at the RAMs while a walk asks for one
     - ``unit/level_index::removes_beside_walks``
   * - ``ame_level_leaf``
     - ``WordBuffered_C``
     - a decide's leaf word waits in its side's buffer because the RAM is read
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_leaf``
     - ``WordForwarded_C``
     - a leaf read takes its word from a side buffer
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_leaf``
     - ``OtherSideKept_C``
     - a leaf read takes its word from the buffer of the side not written last
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_leaf``
     - ``DrainDue_C``
     - a dirty side buffer is written back in the cycle before a write of
       another word of that side
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_dir_table``
     - ``WriteBuffered_C``
     - a directory write waits in its table's buffer because the table is read
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_dir_table``
     - ``ReadForwarded_C``
     - a bucket read takes one way from its table's buffer
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_dir``
     - ``KnownRemove_C``
     - a remove writes the table and way that a walk found, with no read
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_dir``
     - ``DrainDue_C``
     - a dirty table buffer is written back in the RAM-data cycle of a remove
       that writes its table
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_dir``
     - ``StashRefillRead_C``
     - a stash entry refills a bucket in the cycle a command reads that bucket
     - ``unit/level_index::forwarding_paths``
   * - ``ame_level_index``
     - ``SearchesOverlap_C``
     - a best-level search starts while another is in flight
     - ``unit/level_index::best_removes_overlap``,
       ``unit/book::test_bulk_best_levels``
   * - ``ame_level_index``
     - ``SearchBehindSearchSameSide_C``
     - a best-level search starts while one of the same side is in flight
     - ``unit/level_index::best_removes_overlap``
   * - ``ame_level_index``
     - ``KnownBehindSearch_C``
     - a removal of the best level that a walk could answer searches,
       because a search of its side is in flight
     - ``unit/level_index::random_mix``
   * - ``ame_level_index``
     - ``RemovesBackToBack_C``
     - a level remove is taken in the cycle after another remove
     - ``unit/book::test_uncross_units``, ``unit/book::test_bulk_pace``,
       ``unit/book::test_book_units``
   * - ``ame_level_remove_queue``
     - ``QueueFull_C``
     - the remove queue is full
     - ``unit/level_index::test_level_index``
   * - ``ame_order_store``
     - ``FindSecondRead_C``
     - an ownership find reads a second word
     - ``unit/order_store::random_mixed``, ``top::RandomTest``
   * - ``ame_order_store``
     - ``FreeRelink_C``
     - a free also writes the prev link of another order
     - ``unit/order_store::random_mixed``, ``unit/book::test_bulk_pace``,
       ``top::BulkCancelRateTest``
   * - ``ame_match_sweep``
     - ``LevelMove_C``
     - a sweep empties a level and moves on to the next crossing level
     - ``unit/book::test_sweep``, ``top::RandomTest``
   * - ``ame_match_sweep``
     - ``KeptIcebergTaken_C``
     - the lookahead takes a refreshed iceberg from the copies the sweep
       keeps
     - ``unit/book::iceberg_refresh``, ``unit/book::alternating_refresh``,
       ``unit/book::test_book_units``
   * - ``ame_match_sweep_keep``
     - ``KeepFull_C``
     - an iceberg is refreshed while four are kept, so the lookahead reads
       it from the store
     - ``top::LongIcebergLevelRateTest``
   * - ``ame_match_unlink_single``
     - ``UnlinkHead_C``
     - a cancel takes the head of a level with more orders
     - ``unit/book::test_cancel_positions``, ``top::RandomTest``
   * - ``ame_match_unlink_single``
     - ``UnlinkMiddle_C``
     - a cancel takes an order from the middle of a level
     - ``unit/book::test_cancel_positions``, ``top::RandomTest``
   * - ``ame_match_unlink_single``
     - ``UnlinkTail_C``
     - a cancel takes the tail of a level with more orders
     - ``unit/book::test_cancel_positions``, ``top::RandomTest``
   * - ``ame_match_bulk``
     - ``SkipAndRead_C``
     - a skipped order leaves the bulk engine's read slots in the cycle
       in which the next order read takes one
     - ``unit/book::test_bulk_pace``, ``unit/book::test_book_units``
   * - ``ame_match_bulk``
     - ``LevelFromLog_C``
     - a cancel takes its level record from the log of recent cancels
     - ``unit/book::test_bulk_pace``, ``unit/book::test_book_units``
   * - ``ame_match_bulk``
     - ``LinkFromLog_C``
     - a cancel takes its links from the log of recent cancels
     - ``unit/book::test_book_standins`` (all three builds)
   * - ``ame_match_bulk_cancel``
     - ``PendingFull_C``
     - three level writes of earlier cancels wait for the level index,
       the most the cancel step holds
     - ``unit/book::test_book_standins`` (``slow_levels``)
   * - ``ame_match_fok``
     - ``GroupEndsPass_C``
     - an order of the aggressor's STP group ends the FOK pass
     - ``unit/book::test_book_units``
   * - ``ame_match_fok``
     - ``WholeLevel_C``
     - a pass with an STP group counts a level order by order to its end
     - ``unit/book::test_book_units``
   * - ``ame_match_snapshot``
     - ``DepthReached_C``
     - a snapshot side stops at the depth with levels left
     - ``unit/snapshot::test_snapshot``
   * - ``ame_match_snapshot``
     - ``SideEnded_C``
     - a snapshot side ends on its last level
     - ``unit/snapshot::test_snapshot``
   * - ``ame_match_snapshot``
     - ``LevelHeldBack_C``
     - a snapshot level waits for the output
     - ``unit/snapshot::test_snapshot``
   * - ``ame_match_uncross_fill``
     - ``BothLevelsGone_C``
     - an uncross fill empties the level on both sides
     - ``unit/book::test_uncross_units``
   * - ``ame_match_uncross_fill``
     - ``BidRefresh_C``
     - an uncross fill refreshes a bid iceberg
     - ``unit/book::test_uncross_units``
   * - ``ame_match_uncross_fill``
     - ``AskRefresh_C``
     - an uncross fill refreshes an ask iceberg
     - ``unit/book::test_uncross_units``
   * - ``ame_match_uncross_fill``
     - ``BidToTail_C``
     - a refreshed bid iceberg moves behind other orders of its level
     - ``unit/book::test_uncross_units``
   * - ``ame_match_uncross_fill``
     - ``SelfFill_C``
     - an uncross fill with both sides in one session
     - ``unit/book::test_uncross_units``
   * - ``ame_match_uncross_issue``
     - ``RemoveWaits_C``
     - an uncross level remove waits for the level index
     - ``unit/book::test_uncross_units``
   * - ``ame_auction``
     - ``CrossedFound``
     - the price search ends on a crossed book
     - ``unit/auction::test_auction``
   * - ``ame_auction``
     - ``NotCrossed``
     - the price search ends on a book that is not crossed
     - ``unit/auction::test_auction``, ``unit/book::test_bulk_pace``

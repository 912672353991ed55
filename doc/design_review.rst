Design review findings
======================

The plan was reviewed before design work from the requirements and the plan
alone, by working concrete cases through it. A second reading of the plan
later added four cases. Each row gives the failing case in short, its
severity, what was changed, and the test or run that covers it. Tests are
named as ``folder::test`` under ``dv/``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Equal-timestamp tie decided by which cycle a heartbeat arrived in, and
       the port released last kept winning ties.
     - serious
     - The smaller rank wins, a port may pass an equal watermark only of a
       port ranked after it, and the released port takes the last rank.
     - ``unit/sequencer::random_order_two_timings``,
       ``unit/sequencer::equal_stamps_rotate``, ``top::EqualStampTest``,
       ``formal/sequencer.sby``
   * - Consecutive messages on different instruments collide on one directory
       bucket or one reused handle, and hazard checks by instrument miss it.
     - serious
     - The book engine issues a message's requests only after those of the
       message before it, and each structure answers in request order. Inside
       the map and the level index, hazards are checked by RAM address and
       pending writes are forwarded.
     - ``unit/order_map::random_hazards``,
       ``unit/level_index::same_bucket_and_word``, ``unit/book::test_random``,
       ``top::CancelFilledTest``
   * - Window, band and tick checked at the session stage against a base the
       book engine has just changed.
     - serious
     - Every instrument-state check is made at the book engine's entry.
     - ``unit/book::test_recenter_edges``, ``unit/book::test_states_and_rejects``
   * - A level ends on a stale next link while an iceberg refresh appends
       behind the tail.
     - serious
     - A level ends only when the consumed handle equals the working tail,
       and a refresh forwards its link writes into the sweep's working copy.
     - ``unit/book::test_sweep``, ``top::IcebergTest``,
       ``formal/level_list.sby`` (iceberg task)
   * - Uncross fills trip the dynamic band and the instrument never reopens.
     - serious
     - Uncross fills skip the band check.
     - ``unit/book::test_uncross_units`` (``interruption_end``),
       ``top::VolatilityTest``
   * - Work in idle cycles makes map fullness and handle numbers depend on
       timing.
     - serious
     - One map kick request per book request, handles and levels allocated
       bump-first then FIFO, map positions written only by the map.
     - ``top::DeterminismTest``, ``unit/order_map::near_full``,
       ``unit/order_store::reuse_order``
   * - Every port declared dead after reset, and a re-enabled port with an old
       watermark slips messages in behind later ones.
     - serious
     - Ports start down and join through a sequenced port-up event, and stamps
       at or below the join time are dropped.
     - ``top::ResetTest``, ``top::RejoinTest``, ``unit/ingress::port_states``,
       ``unit/sequencer::reset_mid_traffic``
   * - A long sweep overflows an egress queue before the disconnect is
       sequenced, and numbers given at dequeue hide the loss.
     - serious
     - Numbers given at enqueue, the session shut at the high-water mark with a
       reserved disconnected report, one report for a self-match fill.
     - ``unit/egress::high_water_burst``, ``top::SlowConsumerTest``
   * - A band breach in the reduced build rests a crossed remainder, and a halt
       inside an interruption resumes crossed.
     - serious
     - Remainders stopped by the band are cancelled, halts remember their
       phase, and until the auction is built an order that would cross in a
       call phase is rejected.
     - ``unit/book::test_dynamic_band``, ``unit/book::test_states_and_rejects``,
       the no-crossed-book check of the reference model in every ``top`` test
   * - Storage counted for the books only.
     - serious
     - The target applies to the total of every memory bit, and the state
       that sizes a partition and the buffers are reported beside it. The
       total misses the target (README, known issues).
     - ``make synth`` storage report, ``top::test_total_storage``
   * - An FOK pass over orders plus 4-cycle fills costs 5 cycles a fill.
     - serious
     - The pass reads level totals unless STP applies.
     - ``top::FokTest``, ``unit/book::test_fok_group_pass``
   * - The journal needs 5 beats a fill.
     - serious
     - Market data is left out of the journal and a fill is one 4-beat trade
       record.
     - ``unit/report::throughput_and_latency``, ``unit/journal::full_rate``
   * - An iceberg takes two handles.
     - serious
     - Kept. The specification says an iceberg counts as two orders.
     - ``top::StoreFullTest``, ``top::IcebergTest``
   * - A directory whose entries never move rejects levels before the pool is
       full.
     - minor
     - Bounded cuckoo kicks and an 8-entry stash.
     - ``unit/level_index::pool_fill``, ``unit/level_index::directory_stress``
   * - A full structure found after fills gives fills and a reject.
     - minor
     - The remainder is cancelled with the reason and the fills stand.
     - ``unit/book::test_resource_full``
   * - A message stamped far ahead holds its port forever.
     - minor
     - Ingress drops stamps more than ``FUTURE_BOUND`` ahead.
     - ``unit/ingress::future_bound_edges``
   * - A filtered mass cancel reads every order of the session.
     - minor
     - First it walked the ownership bitmap with a lower bound, so skipped
       orders cost one find each. The bulk engine of the code review below
       replaced this walk.
     - ``unit/book::test_mass_cancel``, ``unit/book::test_bulk_pace``
   * - Bid volume at or above a price is not known in one ascending pass.
     - minor
     - Two passes: the asks are totalled first, then a descending merge.
     - ``unit/auction``, ``top::UncrossCaseTest``

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The band reference follows the fills of one message, so an FOK can
       stop half filled and a sweep can walk the band upwards.
     - serious
     - The reference is the last trade price as it stood when the message
       started, and it moves only when the message completes.
     - ``unit/book::test_dynamic_band`` (asks 4 and 8 ticks above a reference
       with a band of 5: the second is refused)
   * - A slow consumer whose session has cancel-on-disconnect off keeps its
       orders in the book.
     - serious
     - A slow-consumer disconnect always cancels the session's orders. The
       option applies only to port death and software disable.
     - ``unit/session::session_events``, ``top::SlowConsumerTest``
   * - An iceberg with a tiny peak blocks the engine for a very long time.
     - serious
     - A new or replaced iceberg whose total is above its peak shifted left by
       the instrument's ratio shift, held at 8, is rejected.
     - ``top::IcebergTest``
   * - The iceberg extension needs 64 bits in a 51-bit body.
     - serious
     - The peak is split over 19 bits of the extension's body and 13 bits of
       its previous link, which the extension does not need.
     - ``top::IcebergTest`` (peaks above 2^19 and totals near 2^32)

Order types, auction and snapshots
----------------------------------

The specification of the order types, the auction, the instrument kill, the
snapshots and the level stream was reviewed in the same way before the RTL was
written, from the requirements, the plan and the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Under cancel aggressor, an FOK pass counts the hidden quantity of an
       iceberg that sits ahead of an order of the aggressor's group, so the
       FOK passes and then stops half filled.
     - serious
     - Ahead of the first order of the group in its level only displayed
       quantity counts.
     - ``model::test_fok_visits_orders_with_a_group``, ``top::FokTest``,
       ``top::FokStpSliceTest``
   * - Snapshots of depth 255 on eight deep books hold the engine longer than
       the tick interval, and the message rate drops.
     - serious
     - Partly taken. The snapshot time is stated (8 d + 24 cycles), the cycle
       figures are stated without snapshots, and the specification tells
       software to keep snapshots a small share of the engine's time.
     - ``unit/snapshot::time_bound``
   * - A tick raised while the internal event queue is full is lost, or a
       port message passes its stamp.
     - serious
     - Ticks wait in the timer, not in the queue, and meet the queue head at
       a one-entry release slot that takes the lower stamp, the tick first
       on a tie. A waiting tick holds the release rule, and every multiple
       passed while it waits gets its own tick.
     - ``unit/sequencer::tick_interval_changes``,
       ``unit/sequencer::requests_into_full_queue``,
       ``unit/sequencer::tick_races``, ``top::SnapshotLimitTest``
   * - An iceberg with display 1 and a ratio shift of 31 makes one message
       run for about 2^31 fills.
     - serious
     - The ratio shift is held at 8 in the peak check.
     - ``top::IcebergTest``
   * - Uncross records name the buy order only by client order ID 0, so the
       drop copy cannot tell which bid traded.
     - serious
     - The client order ID field of every uncross record carries the buy
       order's handle.
     - ``unit/report::directed_kinds``
   * - A limit IOC with one fill needs 18 journal beats.
     - serious
     - First not changed, then fixed after the code review below: a trade
       record carries the cancel of the aggressor's remainder that follows it.
     - ``top::IocRateTest``
   * - A fill of the uncross that empties a level on each side needs six
       market data beats.
     - minor
     - First stated in the specification, then fixed after the code review
       below: an uncross publishes no trade message per fill.
     - ``unit/book::test_uncross_units``, ``top::UncrossTest``,
       ``top::UncrossEmptyLevelsRateTest``
   * - ``SNAPSHOT_DEPTH`` is read when the engine reaches a tick, so the
       snapshots depend on engine timing and a replay differs.
     - minor
     - Every tick carries the depth in its argument from the cycle in which
       it leaves the timer for release.
     - ``unit/book::test_interruption_ticks``, ``top::SnapshotRandomTest``
   * - The reason codes are not numbered in the specification.
     - minor
     - A table of reason codes.
     - every top-level test compares reasons
   * - The no-crossed-book property fails in a call phase, where books may
       cross.
     - minor
     - The property applies to instruments in continuous trading.
     - the invariant checks of every top-level test
   * - A level created or removed just ahead of a running level walk is
       missed or returned stale.
     - serious
     - Level writes are forwarded into queued entries, and a create or
       remove ahead of the walk restarts it behind the last pop.
     - ``unit/level_index::walk_coherence``, ``unit/level_index::walk_order_cases``


Code review of the feature-complete release
-------------------------------------------

The first release with every feature at the top level was read against the
requirements, the plan and the specification. These rows are its findings and
what was built for them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Reset in mid-traffic after an accept has left an egress port but
       before its journal record has left the journal port. The client holds
       an order that replay of the journal does not know.
     - serious
     - Reports and market data wait in the report stage until the journal
       port has taken the record of their outcome (release queue with a
       latched done flag per entry). An egress queue holds only released
       reports, so its high-water check counts only those.
     - ``top::ResetTest``, ``top::ResetHeldJournalTest``,
       ``top::ResetPortTest``, ``unit/report`` journal-held cases, and the
       journal-order check of every top-level test
   * - A limit IOC with one fill needs 18 journal beats, so IOC traffic runs
       at 18 cycles a message against the 16-cycle target.
     - serious
     - The remainder cancel that directly follows a trade is carried in the
       trade record's reason field and takes no record, so the order needs
       14 beats. An IOC that empties its level then still ran at 21 cycles,
       because the best-level search after the sweep's last remove held the
       next order. The level index now takes the walk's answer for a removed
       best level a stage earlier and the sweep leaves its walk running, so
       the search is not needed.
     - ``top::IocRateTest``, ``unit/report`` fold cases, model tests
   * - The instrument table (64 records of about 230 bits) and 64
       interruption counters sit in flops with 64-way read muxes, about
       114,000 cells.
     - serious
     - The records move into a RAM behind the wrapper, and an interruption
       keeps the tick number at which it ends with one flag per instrument.
     - ``make synth`` unit table, ``top::RecordWriteTest``,
       ``top::InterruptionRulesTest``
   * - An iceberg reached through a plain order's link is filled 8 cycles
       after the fill before it, and uncross fills take 5 to 11 cycles.
     - serious
     - A two-order lookahead per capture slot with extensions read behind
       their main records and refreshed icebergs kept in registers. The
       level index takes removes back to back, and the uncross keeps a
       prefetched next order per side. Two shapes still miss 4 cycles and
       are known issues.
     - ``top::RefreshFillTest``, ``unit/book::iceberg_refresh``,
       ``unit/book::alternating_refresh``, ``unit/book::test_uncross_fill_rate``,
       ``unit/level_index::back_to_back_removes``
   * - A mass cancel filtered by instrument reads every order of the session
       at about 14 cycles for each order it skips, and the instrument kill
       cancels at about 11.8 cycles an order.
     - serious
     - A bulk engine reads the owned handles back to back from the ownership
       words, filters them as they return and keeps the cancels flowing at
       one every 4 cycles, with a log of recent writes that corrects reads
       already in flight. The level writes of the cancels wait in that log
       while the level index is busy with a remove. The free of a cancel in
       the middle of its level also writes the prev link of the order
       behind, so the order store has a cycle in four for the next
       ownership word.
     - ``unit/book::test_bulk_pace``, ``top::BulkCancelRateTest``,
       ``top::KillPaceTest``

Review of the journal order, the journal fold, the uncross output and the lookahead
-----------------------------------------------------------------------------------

The specification of these changes was reviewed from the requirements and
the specification alone, in the same way as the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An uncross in which every fill empties a one-lot level on each side
       pushes two level removes every 4 cycles, while the level index drains
       one every 3 cycles. The remove queue fills after about 23 fills and
       later fills wait 6 cycles.
     - serious
     - First not fixed, then fixed in the level index (see the row on removes
       and walks sharing the directory and leaf RAMs below). Removes now leave
       the queue one every 2 cycles beside the walks, and the fills of this
       book come 4 cycles apart.
     - ``top::UncrossEmptyLevelsRateTest`` and
       ``unit/book::test_uncross_fill_rate``
   * - A long level alternating plain orders and icebergs needs three
       dependent store reads per pair (plain order, iceberg, extension),
       9 cycles for two fills.
     - serious
     - Not fixed. Reading further ahead cannot shorten the chain. Linking a
       main record directly to the next order and deriving its extension's
       handle would, and was not built. Listed as a known issue.
     - ``top::LongIcebergLevelRateTest``, ``unit/book::alternating_refresh``,
       both known failing
   * - A market data message held by its own port falls out of the modulo
       window of the journal position compare when many records follow, and
       is never presented.
     - serious
     - Every waiting entry latches its done flag the first time the signed
       difference reaches zero, so a released message stays released.
     - ``unit/report`` journal-held cases, ``top::OutputBackpressureTest``
   * - A session disabled and enabled again during a journal hold is
       disconnected, and its orders cancelled, for reports of its old
       connection that are released after the hold.
     - serious
     - The egress queue and the event queue count the port's connections,
       and a slow-consumer request carries the egress count. The event queue
       drops a request whose count is not that of its latest port-up taken,
       before it is stamped, so the journal never holds it. This also covers
       a request raised after the port's next port-up has entered the queue.
     - ``unit/sequencer::stale_slow_consumer``,
       ``unit/egress::notice_waits_for_event``, ``top::ReconnectInHoldTest``,
       ``top::ReconnectHeldJournalTest``
   * - The disconnected report can leave before the journal has taken the
       record of the slow-consumer event, so after a reset the client holds a
       disconnect that the journal lacks.
     - minor
     - A shut queue drops every report until the slow-consumer event's own
       session report arrives, which waits for its journal record, and queues
       that as the disconnected report in the reserved entry.
     - ``unit/egress::notice_waits_for_event``,
       ``unit/egress::high_water_burst``, ``top::SlowNoticeHeldJournalTest``,
       ``top::SlowConsumerResetTest``, the journal-first check of every ``top`` test
   * - A fill's level update sits between the trade and the remainder cancel,
       so a literal reading of the fold rule never folds.
     - minor
     - The rule names the next outcome that takes a record of its own.
     - ``top::IocRateTest``

Review of the iceberg list layout, the level-remove drain and the timing between units
--------------------------------------------------------------------------------------

These rows come from the review of the closure changes (the iceberg list
layout, the level-remove drain and the timing between layout units) and from
faults found while building them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The filtered mass cancel skipping icebergs. With the extension out of
       the level list, a main record's body holds its extension's handle and
       not its level id, so a mass cancel filtered by instrument or side
       would read the level named by those bits and skip or cancel an
       iceberg by another level's instrument and side.
     - serious
     - The bulk engine reads an iceberg's level only when its extension is
       back, by the level id in the extension's next link. The bound of a
       bulk cancel gains a term for each iceberg a filter skips.
     - ``unit/book::test_bulk_pace`` (a session of icebergs only, skipped
       and then cancelled, and icebergs among the orders of every case)
   * - Three dependent reads per plain and iceberg pair. With the extension
       linked behind its main record, a level that alternates plain orders
       and refreshing icebergs takes three chained store reads for every two
       fills, 9 cycles against the 8 that two fills allow. Fills came up to
       5 cycles apart on six pairs, 7 on twenty and 6 with self-trade
       cancels of refreshed slices.
     - serious
     - The extension leaves the level list, so the order behind an iceberg
       and its extension are each one read behind the main record, and a
       chase unit keeps two reads out on its capture slot. A plain fill after
       an STP cancel is paced as after a fill.
     - ``unit/book::alternating_refresh``, ``unit/book::alternating_stp``,
       ``top::IcebergLevelRateTest``, ``top::LongIcebergLevelRateTest``
   * - Five store requests per fill on a level of refreshing icebergs. Each
       refresh to the tail read the main record and the extension and wrote
       the old tail's link, the extension and the main record, five requests
       on a port that takes four in the 4 cycles of a fill.
     - serious
     - The old tail's next link and the extension's hidden quantity go in
       one pair write (``STORE_WRITE_PAIR``), which leaves four requests per
       fill, two reads and two writes.
     - ``unit/book::iceberg_level`` (ten icebergs on one level, each filled
       once and refreshed)
   * - The uncross with icebergs heading both sides. Each refresh wrote the
       main record, the extension and, when the iceberg moved, the old tail's
       link, and the refreshed iceberg was read back when it came round, so
       two refreshes and the two heads' reads took about 8 store requests
       where 4 cycles allow 4. Fills came 8 to 9 cycles apart.
     - serious
     - The head units hold the records that fills change and write them back
       after the last fill, and keep up to four icebergs refreshed to the
       tail, so a refresh costs at most the old tail's link. Frees are spread
       and the issue unit yields the port to the head reads for its last
       request. A read of the old tail that goes out before its link write
       takes the new link with it. An iceberg not yet read that becomes the
       head at once still took 5 to 9 cycles (see the read-ahead row below).
     - ``unit/book::test_uncross_fill_rate`` (``bid_icebergs``,
       ``ask_icebergs``, ``kept_tail_taken``) and
       ``top::UncrossIcebergRateTest``
   * - The display an iceberg refresh gives back to its level was added in
       the cycle after the fill, also when the next fill, decided in that
       cycle, moved the side to its next level. The new level then took the
       old level's display, and its level message went negative.
     - serious
     - The refresh's display is added before the decision's level move, so
       the move wins.
     - ``unit/book::test_uncross_units`` (``random_books``)
   * - The sweep's answer to the order engine was formed from the fill
       datapath's next values, which also size the next order from the
       store's answer. From the share's capture register through the sweep,
       the order engine's end decision and into the request control's
       registers this took 2,668.7 ps before any wire, and the same done
       stopped the level stream's walk 33.8 ps late.
     - serious
     - The sweep decides its end from registers (remaining quantity, a level
       emptied by the last record, no level following) and forms its answer
       from registers and the record going out. It clears the lookahead when
       it takes the order that fills the aggressor, so that fill waits on no
       urgent read, and gives the order engine a separate done for an order
       filled whole, which depends on the channels' readiness alone. The
       other ends only move the order engine's registers. No cycle figure
       changed.
     - ``top::PerfTest``, ``top::IocRateTest``, ``top::OneLevelRateTest``,
       the sweep's ``DoneWhenIdle_A``, ``DoneFilled_A``,
       ``LastFillNotUrgent_A`` and ``AnswerAsDatapath_A`` and the order
       engine's ``FilledEndIsEnd`` in every test that sweeps
   * - Removes and walks share the directory and leaf RAMs. An uncross fill
       that empties a level on each side needs two removes and two walk
       lookups, and a remove reads both buckets and its leaf word and writes
       them back, which is more than the single-port RAMs give in 4 cycles.
       The whole-window uncross fills came 9 cycles apart (mean 7.82).
     - serious
     - The leaf RAM has a one-word write buffer per side and each directory
       table one per table, with read forwarding, so a remove reads while the
       one ahead of it writes back. Each table keeps every way in a RAM of its
       own, and a queued remove of a level that a walk popped carries the
       table and way the walk found, so it only writes that way. A walk that
       wanted a RAM still went ahead of a queued remove, and with both walks
       looking up levels the queue drained at one remove in 2.6 cycles, so the
       whole-window fills came 5 cycles apart. A queued remove and the walks
       now take turns, so removes leave the queue one every 2 cycles beside
       the walks and the whole-window fills come 4 cycles apart.
     - ``unit/level_index::forwarding_paths``,
       ``unit/level_index::places_after_kicks``,
       ``unit/level_index::back_to_back_removes``,
       ``unit/level_index::removes_beside_walks``,
       ``unit/book::test_uncross_fill_rate``, ``top::WindowUncrossTest``
   * - A remove that enters while the remove ahead of it decides read the top
       of book before that decide, so a record access could follow a remove
       that then became the best level and started the search.
     - serious
     - The entry took the top from the walk's answer of the remove ahead on
       the same side, and counted any other change on that side as making it
       the top. Since the search overlaps (next section), the decide stage
       tells the best level from the summary and its own leaf word, and a
       record access may follow any remove.
     - ``unit/level_index::forwarding_paths``, ``unit/level_index::record_behind_remove``
   * - A refresh behind a kept iceberg that the head unit takes from its keep
       in the same cycle. The link write reached the keep only at the clock
       edge, after the copy had left with the link of an order already freed,
       so the head later followed a freed handle and the level's links broke.
     - serious
     - The copy taken from the keep carries the refresh's new link in that
       cycle.
     - ``unit/book::test_uncross_units`` (``kept_tail_taken``),
       ``top::DeepUncrossRandomTest``
   * - An uncross whose first fill empties the best bid level, with an
       unread iceberg heading the next one. Each side read one order ahead
       with one read out, so the iceberg's main record, its extension and the
       head of the level behind it were read one after another once the
       iceberg became the head, and the read of the level behind took the
       side's read before the extension. The second fill came 8 cycles after
       the first, 9 in other book states, and a level of unread icebergs
       taking turns gave 7.
     - serious
     - Each side keeps three levels and a chain of three orders, the head and
       the two behind it, with two reads out per side, main records before
       extensions. A fill waits until the order behind each head is settled
       and the read of the one after it is out, for a cycle when the fill
       would come less than 3 cycles after the one before. A refresh to the
       tail puts the iceberg into the chain behind the old tail instead of
       dropping what lies beyond. The issue unit lets an extension's free
       follow a main record's free at once. Every uncross shape of the unit
       tests gives 4 except those where the level index sets the pace.
     - ``unit/book::test_uncross_units`` (``iceberg_behind_level``, checked
       at 4 cycles in every run), ``unit/book::test_uncross_fill_rate``,
       ``top::UncrossIcebergRateTest``, ``top::UncrossSecondFillTest``,
       ``top::UncrossKilledBookTest``
   * - An uncross fill that refreshed an iceberg while the keep was full came
       5 cycles after the fill before. The issue unit wrote the iceberg's main
       record, its extension and the old tail's next link, and the head unit
       read the main record and extension again when the chain came round to
       the iceberg, 5 store requests where a fill has room for 4.
     - serious
     - The extension goes out as a pair write that also sets the old tail's
       next link, as the sweep does for its refreshes, so the refresh takes
       two requests and the fill 4 cycles.
     - ``unit/book::test_uncross_fill_rate`` (``keep_full``)
   * - On a level of refreshing icebergs with a plain order among them, the
       fill of the iceberg in front of the plain order came 3 cycles after
       the one before, and the plain order's fill 5 cycles after that,
       because the iceberg behind the plain order had not been read in
       time.
     - serious
     - A fill 3 cycles after the one before also waits until the read of the
       order after the next has been out for a cycle, as a fill 2 cycles
       after it did, so the two gaps come out at 4.
     - ``unit/book::test_uncross_fill_rate`` (``keep_full``, which sweeps
       the level after the uncross so that the links written back are
       followed)
   * - An uncross fill that ends a bid and an ask iceberg, each alone on its
       level, frees both main records and both extensions, and with the read
       the next fill needs that is 5 store requests, so the next fill comes 5
       cycles later. Random call books give gaps of 5 to 7 in about one fill
       in a hundred.
     - serious
     - Not fixed. Deferring the extension frees to the end of the uncross
       could keep such fills within 4 cycles and has not been designed.
       Listed as a known issue.
     - ``unit/book::test_uncross_fill_rate`` (``icebergs_done``), known
       failing
   * - The link-following loop (the order store's answer naming the next store
       read, through the share's capture select to its request register) has
       no cycle to spare. At one read every 4 cycles an added register would
       cost a cycle per fill, and nothing could win it back.
     - serious
     - The loop keeps one crossing from register to register with port
       budgets from measured delays, and only chains that are not
       link-following loops take a register (the sweep's end decision).
       ``make sta-top`` names this path, but most of its units have no layout
       of this tree, so it has not been timed on layouts.
     - ``make sta-top`` (path ``link_loop``), not yet run on layouts

Review of the overlapped best-level search
------------------------------------------

A mass cancel on a book rested best first missed the bulk-cancel bound, and
the change that mends it was reviewed from the specification of the level
index and of bulk cancels, with bulk cancels whose every cancel removes the
best level of its side.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - 100 bids of 3 lots alone on their levels at 999 down to 900, rested
       in that order, then a mass cancel of their session. Every cancel
       removes the best bid, whose search for the new best took about 8
       cycles with the level index closed to other requests, so the level
       reads of later orders waited and the cancels came 8 cycles apart: 789
       cycles after the input record against the bound of 428, and 2,399
       against 1,236 for 150 bids and 150 asks in turn. Session kills and
       disconnects run in the same engine.
     - serious
     - The top of book keeps the best slot alone, the only part any engine
       reads, so the search needs no directory lookup. It runs in four fixed
       stages beside later removes, reads and writes, and the answers behind
       it wait in a queue so that they leave in order. A removal that leaves
       its side empty marks it at once. A cancel's remove and the read behind
       it take 3 cycles, and the mass cancel above takes 415 cycles in the
       book engine, 1,215 with both sides.
     - ``unit/book::test_bulk_best_levels``,
       ``unit/level_index::best_removes_overlap``, ``top::BulkCancelPaceTest``,
       ``top::BulkCancelRateTest``
   * - With searches in flight, a remove entering behind one reads a top of
       book that the search has not yet written, so a check of the best level
       against the cache at entry is wrong for the second of two removes of
       the best bid.
     - serious
     - The decide stage tells the best level from the summary words, read in
       the RAM-data stage, and its own leaf word, which hold every earlier
       remove. An assertion compares this with the cache whenever no search
       of the side is in flight.
     - ``unit/level_index::wrap_around``, which checks the best level that
       every removal leaves, ``unit/level_index::random_mix``
   * - A remove of the best level that a walk can answer, right behind a
       remove of the same side that searches. The walk's answer is written at
       once and the older search overwrites it later with a level already
       removed.
     - serious
     - A removal of the best level takes no walk answer while a search of its
       side is in flight, and searches too, so the top of book is written in
       the order of the removes.
     - ``unit/level_index::best_removes_overlap`` (behind a walk)
   * - A search whose own word has no worse slot reads the next word in the
       cycle after its decide, while a remove that entered beside that decide
       must drain a leaf buffer of its side in the same cycle.
     - serious
     - The pipeline tells the entry from registers that the decide may start
       such a search, and no create or remove enters beside it. In the cycle
       of the read no create or remove enters and the walks do not read the
       leaf RAM.
     - ``unit/level_index::best_removes_overlap`` (a new leaf word each
       time), ``unit/level_index::random_mix``

Review of the sweep end marks, the uncross read-ahead and the overlapped best-level search
------------------------------------------------------------------------------------------

The specification of three closure changes was reviewed from the requirements
and the specification alone: the sweep marking how each fill's trade record
ends, the uncross reading two orders ahead on each side with two reads out,
and the level index overlapping its best-level searches for bulk cancels. The
tests below are written from the specification and the model.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An uncross of eight one-lot icebergs showing their whole quantity at
       one bid price against eight at one ask price. Every fill ends the
       iceberg at each head, which frees two handles a side, and each head
       takes on an iceberg not yet read, whose main record and extension must
       be read. That is eight store requests a fill on a store that takes one
       a cycle, so no read-ahead gives 4 cycles a fill, while the uncross
       execution is specified at 4. The request table of the read-ahead
       allows it (2 frees and 0 to 2 reads a side), but neither it nor the
       known issues name the shape.
     - serious
     - Open. Both records of an iceberg would have to be freed in one request
       and read in one, or the store would need a second port. Listed as a
       known issue.
     - ``top::UncrossIcebergEndsTest``, known failing
   * - A market IOC whose session cancels the aggressor on a self-trade sweeps
       eight bid levels and meets a bid of its own STP group, at the head of
       the next level or behind the last order filled in the same level. The
       sweep has not read that order when the last fill leaves, so the trade
       record waits for the STP cancel that folds into it, and it reaches the
       journal port 6 and 5 cycles after the fill before it. The sweep end
       change gives the same two figures but records them without a target,
       so a missed figure of further fills is neither judged nor listed as a
       known failure.
     - serious
     - The sweep starts the unit of a level whose last order it has taken
       on the level after the next, lets the lookahead's reads go ahead of
       a fill that could wait a cycle, and holds such a fill until the next
       head is read. The stopping order is read in time and both gaps are 4.
     - ``top::StpStopLastFillTest``, ``top::SweepStpStopTest``,
       ``unit/book::stp_stop_marks``
   * - A limit day buy of 2 at 100 against a single ask of 1 at 100, with no
       level id left for a new bid level. Under the sweep end change the
       ``LEVEL_FULL`` cancel of the remainder keeps a record of its own, so
       the order journals 18 beats, while the specification's Journal
       section still says that a limit order with one fill journals 14 beats
       whether it rests or is cancelled. The change also says a rest refusal
       keeps its record because it is decided after the trade record has
       left. That is not so when the record is held because the sweep ended
       on a level that the lookahead had not found, and the rule for that case
       can only be read from the list of reasons.
     - minor
     - The Journal section now says that ``MAP_FULL``, ``LEVEL_FULL`` and
       ``LEVEL_TOTAL`` keep their own record also when the trade record is
       held, and gives 18 beats for such an order. The model already decides
       by the reason alone.
     - none. ``top::FullRemainderTest`` and ``top::DirectoryFullTest``
       reach rest refusals only on orders that did not fill

Faults found by the random book-shape rate test
-----------------------------------------------

``top::RandomShapeRateTest`` draws books and aggressors at random and judges
every further fill on the journal port. These are the shapes it found that no
listed shape covered.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Bids of 1 lot at 200 twice and at 199 three times, swept by a limit
       sell of 5 at 199. After two quick fills of the short level, an urgent
       lookahead read for the order two behind took the store port in the
       cycle the next fill was due, so the move to 199 took 5 cycles at the
       book output and on the journal port.
     - serious
     - A fill that is due goes ahead of an urgent read for an order two or
       more behind it, except for an aggressor with an STP group, whose last
       fill needs the order behind the next one read to say how its record
       ends. The gaps are now 4.
     - ``top::SweepLevelMoveTest``, ``unit/book::level_moves``,
       ``unit/book::stp_stop_marks`` (the marks that the exception keeps)
   * - Asks of 2 at 200, 5 at 201 and an iceberg of 6 showing 2 at 202, swept
       by a market buy of 12. The lookahead holds one level beyond the current
       one, so the iceberg head of 202 is first read at the move onto 201 and
       needs its main record and then its extension. The fill onto it comes
       9 cycles after the one before.
     - serious
     - A chase unit whose level holds one order moves on to a later level
       once that order's read is out, so up to four levels are read ahead,
       and a plain fill that empties its level waits, up to 4 cycles after
       the fill before it, for the next head. The gap is 4.
     - ``top::SweepIcebergMoveTest``, ``unit/book::iceberg_moves``,
       ``top::IcebergMoveTest``, ``top::RefreshedIcebergMoveTest``,
       ``top::ShortLevelChainTest``
   * - A fill followed by a self-trade cancel of a resting order of the
       aggressor's group. The engine keeps 4 cycles, but the trade record
       waits for the cancel to show whether it folds, and reaches the journal
       port 6 to 10 cycles after the one before.
     - moderate
     - A further fill that only another fill or a resting cancel can follow
       is sent at once, whether or not the next order has been read, so the
       report stage no longer holds it. Such a fill is one that stays in its
       level or empties it into a level known to cross, for every aggressor
       but one that cancels itself on a self-trade.
     - ``unit/book::stp_resting_pace``, ``top::StpRestingMoveTest``
   * - A resting order's STP cancel met at the head of a new level, or right
       after another such cancel, comes 5 to 6 cycles after the outcome
       before it, more than the 4 of a fill.
     - moderate
     - The cancel settles its level record and frees the main record in the
       cycle after the take, and its record follows in the next, 3 cycles in
       all. When the store or the map is busy there, the record goes with the
       main record's free and an iceberg's extension is freed before the next
       order is taken. Each such cancel now comes at most 4 cycles after the
       outcome before it.
     - ``unit/book::stp_resting_pace``, ``top::StpRestingMoveTest``

Findings of the unit layouts and of the refusal tests
-----------------------------------------------------

These rows come from the layouts of the changed units and from the top-level
tests of a remainder that the book refuses after a fill.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``ame_match_uncross`` synthesized to 48,992 cells, over the 40,000 a
       layout unit may have.
     - serious
     - Split into ``ame_match_uncross_fill`` and
       ``ame_match_uncross_heads``, with the crossings between them started
       from registers. The level channel's readies still reach the heads'
       registers through the fill decision, so that chain crosses both parts
       and is timed whole only by ``make sta-top``.
     - ``make synth-unit`` of both parts, the uncross unit tests and the
       top-level uncross tests, unchanged cycle for cycle
   * - ``ame_level_stream`` took 527.9 ps from ``summary_i`` to
       ``leaf_key_o`` in its layout against 500 ps.
     - serious
     - The walked summary word has a measured arrival from the summary's
       select (physical design, the walked summary word).
     - ``make pnr`` of ``ame_level_stream`` (+49.3 ps); the summary unit has
       not been laid out on the new constraint
   * - ``ame_match_unlink`` took 539 ps from ``lx_ready_i`` to its outcome
       bits in its layout against 500 ps.
     - serious
     - The outcome is chosen by the busy engine register, and two assertions
       check that it is the emitted engine's.
     - the bulk and book unit tests and every top-level test; ``make pnr``
       not yet run on the new RTL
   * - ``ame_match_replace`` took 534 ps from ``unlink_key_i`` to
       ``unlink_price_o`` in its layout against 500 ps.
     - moderate
     - The key comes from the unlink unit's ``level_rec_q``, so it has the
       registered-input budget.
     - ``make pnr`` of ``ame_match_replace``
   * - ``ame_order_store`` missed slow-corner setup by 271.6 ps and more with
       its macros placed by the flow.
     - serious
     - Macros placed by hand in two tiers around a logic band with the ports
       at its ends, and the clock tree's clustering set for the unit. It
       passes with 39.1 ps, nearly all on ``rsp_o``, which moved by tens of
       picoseconds with the clustering settings.
     - ``make pnr`` of ``ame_order_store``
   * - No top-level test refused a remainder after a fill, so the rule that
       such a refusal keeps its own record was checked at the top only
       through the model, and the ``STORE_FULL`` reason at a sweep's end was
       reached by no test.
     - moderate
     - New tests for ``MAP_FULL``, ``LEVEL_FULL`` from the directory and
       ``STORE_FULL`` after fills. ``LEVEL_TOTAL`` and a pool ``LEVEL_FULL``
       cannot follow a fill, because the remainder rests at a price that no
       level of its side holds and its fills freed the ids of the levels they
       emptied.
     - ``top::MapRefusalTest``, ``top::DirectoryRefusalTest``,
       ``top::StoreRefusalTest``, ``top::FreedLevelTest``, mutant row 202

Findings of the pace tests and of the whole-block timing
--------------------------------------------------------

These rows come from top-level tests of further fill shapes written from the
specification, from two-run tests with and without output backpressure, and
from the timing of the glue with the models of the units laid out so far.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Self-trade stops at an iceberg of the aggressor's group, on the ask
       side, and after levels of two and three orders gave last fills 5 to 9
       cycles after the fill before them on the journal port.
     - serious
     - The deeper read-ahead of short levels above, and the stop mark on an
       iceberg's fill. The gaps are 4.
     - ``top::StpIcebergStopTest``, ``top::StpAskStopTest``,
       ``top::StpDeepLevelStopTest``
   * - A cancel-resting self-trade stop right after a level move, then more
       fills: 6 cycles beyond the cancel's allowance on the bid side and
       between icebergs.
     - moderate
     - The resting cancel in 3 cycles and the early send of further fills,
       in the rows before. The gaps are 4.
     - ``top::StpRestingMoveTest``
   * - Uncross fills that end one-lot icebergs on one side, on both sides
       over several levels, in turn on their last slices, among plain orders
       and ahead of a plain order filled in part come 6 to 9 cycles apart.
     - serious
     - Open, the same cause as the uncross of ending icebergs above. Listed
       as a known issue.
     - ``top::UncrossOneSideEndsTest``, ``top::UncrossEndsLevelsTest``,
       ``top::UncrossLastSliceTest``, ``top::UncrossMixedEndsTest``,
       ``top::UncrossPartialEndTest``, known failing
   * - A change to the order of freed handles would pass every test that
       does not fill the store first, because until then allocation takes
       never-used handles.
     - moderate
     - Tests that fill the store, free handles by an uncross of icebergs, by
       sweeps and by a mass cancel, and check the handles of the next
       orders.
     - ``top::UncrossHandleOrderTest``, ``top::SweepHandleOrderTest``
   * - A read-ahead copy that goes stale, or a journal that changes with
       output backpressure, in books of many short levels with icebergs and
       cancels right behind a running sweep.
     - serious
     - Two-run tests of the same sequenced input with random backpressure
       and with every output ready, each checked against the model, with
       the journals compared beat for beat.
     - ``top::ShortLevelSweepTest``, ``top::ShortLevelCallTest``
   * - ``ame_match_unlink`` missed slow-corner setup by 12.5 ps in its second
       layout, from ``msg_i`` to ``tc_read_instr_o`` and from
       ``store_ready_i`` to ``store_req_o`` and ``lx_req_o``.
     - serious
     - The requests are formed from the state alone, the free's request is
       chosen by the state, and the mass cancel's filter verdict is held with
       each slot. ``make synth-unit`` gives +74.6 ps.
     - the bulk and book unit tests; ``make pnr`` of ``ame_match_unlink``
       (+10.6 ps, with the order store's measured arrival on
       ``store_rsp_raw_i``, whose missing budget gave -27.6 ps in the third
       layout)
   * - The glue's reset synchronizer, clocked at the root, released the
       units' resets 228.2 ps too early for removal at the level pool's
       flip-flops, whose clock tree ends 629.5 ps after the root.
     - serious
     - ``make sta-top`` clocks the synchronizer at the latest unit's
       insertion delay, which is an integration requirement of the block,
       and times recovery and removal on every reset load.
     - ``make sta-top`` (on 17 units: removal +487.3 ps, recovery +1,059.4
       ps at WC)
   * - A chain from the front stage's ``done_o`` through the control, order,
       replace and order units back into ``ame_match_ctrl`` misses
       slow-corner setup by 379.5 ps with the units' models and 100 ps per
       boundary wire.
     - serious
     - Neither engine ends anything in the cycle it starts, so the replace
       unit starts a release on its release request alone and the order unit
       reads its filled flag from registers at the end. No path runs from
       the start to the done any more (``doc/physical_design.rst``).
     - the sums of the ``make synth-unit`` netlists; ``make sta-top`` after
       the changed units are laid out
   * - The level channel's ready is formed in ``ame_level_entry`` from the
       level stream's and the pipeline's requests and reaches the uncross
       heads, the level stream and the unlink unit within one cycle, missing
       setup by up to 95.5 ps with synthesized models.
     - serious
     - A skid register in the share's level channel gives the engines a
       ready from flip-flops, and a separate flushed signal tells the order
       unit that nothing is left in the channel. The instrument kill's walks
       and the uncross price search start only once the channel is idle.
     - the sums of the ``make synth-unit`` netlists, the book and rate
       tests; ``make sta-top`` after the changed units are laid out
   * - A sweep that moves from a level of one plain order onto an iceberg
       head, after a level whose tail was read but not taken or that ends
       with an iceberg's last slice, gave further fills 6 to 8 cycles apart.
     - serious
     - The level after the next is started as soon as the current level's
       chase unit has nothing further to read, for levels of any length, and
       the walk's pop is decided from registers.
     - ``top::IcebergAfterShortLevelTest``, ``unit/book::short_level_moves``,
       ``top::ShortBookPaceRandomTest``
   * - The second fill of a sweep comes up to 8 cycles after the first at the
       book output where the first levels hold one order each, hidden on the
       journal port because the first fill is held open.
     - moderate
     - Open. Listed as a known issue.
     - ``top::ShortLevelChainTest``, ``top::IcebergMoveTest``,
       ``unit/book::short_level_books``, known failing
   * - Committed timing models could be taken for a unit whose inputs have
       changed since its layout, and a layout whose tree is unknown could be
       timed.
     - serious
     - Every committed model carries a stamp of the unit's inputs, and
       ``make sta-top`` takes a layout or committed models only when their
       stamp is that of the tree, naming the first input that differs.
     - ``make sta-top`` runs on a changed tree

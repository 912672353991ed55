from .checks import check_journal
from .codes import WIRE_NO_HANDLE, Ev, InstrState, Md, Msg, Oc, Rsn, Rtype, Side, Tif
from .layouts import SessionCfg
from .test_model import Driver, self_check

BUY, SELL = Side.BUY, Side.SELL


def book(**features):
    d = Driver(**features)
    d.up(0, 1, 2)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=8 << 32)
    d.open(1)
    return d


def summary(outcomes):
    return [(o.kind, o.reason, o.price, o.quantity) for o in outcomes[1:]]


def test_market_order_sweeps_and_cancels_remainder():
    d = book()
    d.new(0, SELL, 101, 3, 1)
    d.new(0, SELL, 105, 2, 2)
    outcomes = d.new(1, BUY, 777, 9, 1, ord_type=1)
    assert summary(outcomes) == [(Oc.ACCEPTED, 0, 0, 9), (Oc.FILL, 0, 101, 3), (Oc.FILL, 0, 105, 2),
                                 (Oc.CANCELLED, Rsn.MARKET_REMAINDER, 0, 4)]
    assert outcomes[1].handle_valid == 0 and outcomes[-1].handle_valid == 0
    assert d.reports(1)[-1].handle == WIRE_NO_HANDLE
    market_ioc = d.new(1, SELL, 0, 2, 2, ord_type=1, tif=Tif.IOC)
    assert summary(market_ioc)[-1] == (Oc.CANCELLED, Rsn.MARKET_REMAINDER, 0, 2)
    self_check(d.model)


def test_market_order_skips_price_checks():
    d = book()
    d.event(Ev.CMD_SET_TICK, instrument=1, arg=3)
    d.event(Ev.CMD_SET_BANDS, instrument=1, arg=5)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=10)
    outcomes = d.new(1, BUY, 100003, 9, 1, ord_type=1)
    assert outcomes[-1].reason == Rsn.MARKET_REMAINDER
    assert d.new(1, BUY, 100003, 11, 2, ord_type=1)[-1].reason == Rsn.MAX_QTY
    rejected = d.reports(1)[-1]
    assert rejected.rtype == Rtype.REJECTED and rejected.price == 100003


def test_ioc_fills_what_crosses():
    d = book()
    d.new(0, SELL, 100, 2, 1)
    d.new(0, SELL, 102, 2, 2)
    outcomes = d.new(1, BUY, 101, 5, 1, tif=Tif.IOC)
    assert summary(outcomes) == [(Oc.ACCEPTED, 0, 101, 5), (Oc.FILL, 0, 100, 2),
                                 (Oc.CANCELLED, Rsn.IOC_REMAINDER, 101, 3)]
    assert outcomes[1].handle_valid == 0
    self_check(d.model)


def test_fok_kill_leaves_book_unchanged():
    d = book()
    d.new(0, SELL, 100, 2, 1)
    d.new(0, SELL, 101, 2, 2)
    outcomes = d.new(1, BUY, 101, 5, 1, tif=Tif.FOK)
    assert summary(outcomes) == [(Oc.ACCEPTED, 0, 101, 5), (Oc.CANCELLED, Rsn.FOK_KILL, 101, 5)]
    assert d.model.book.displayed_qty(1, SELL, 100) == 2
    outcomes = d.new(1, BUY, 101, 4, 2, tif=Tif.FOK)
    assert [o.kind for o in outcomes[2:]] == [Oc.FILL, Oc.FILL]
    self_check(d.model)


def test_fok_counts_hidden_quantity_without_a_group():
    d = book()
    d.new(0, SELL, 100, 10, 1, orig_or_display=2)
    outcomes = d.new(1, BUY, 100, 10, 1, tif=Tif.FOK, ord_type=1)
    assert [o.quantity for o in outcomes if o.kind == Oc.FILL] == [2, 2, 2, 2, 2]
    self_check(d.model)


def test_fok_visits_orders_with_a_group():
    d = Driver()
    d.up(0, 1, cfg=SessionCfg(stp_group=5, stp_action=1))
    d.up(2)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=8 << 32)
    d.open(1)
    # An iceberg slice refreshes behind the group's own order, which ends the pass
    d.new(2, SELL, 100, 9, 1, orig_or_display=3)
    d.new(0, SELL, 100, 4, 1)
    d.new(2, SELL, 100, 6, 2)
    outcomes = d.new(1, BUY, 100, 4, 1, tif=Tif.FOK)
    assert summary(outcomes)[-1] == (Oc.CANCELLED, Rsn.FOK_KILL, 100, 4)
    outcomes = d.new(1, BUY, 100, 3, 2, tif=Tif.FOK)
    assert [(o.kind, o.quantity) for o in outcomes[2:]] == [(Oc.FILL, 3)]
    # With cancel resting the pass skips the group's orders and matching cancels them
    d.up(1, cfg=SessionCfg(stp_group=5, stp_action=0))
    d.new(0, SELL, 101, 4, 2)
    d.new(2, SELL, 101, 5, 3)
    assert d.new(1, BUY, 101, 18, 3, tif=Tif.FOK)[-1].reason == Rsn.FOK_KILL
    outcomes = d.new(1, BUY, 101, 17, 4, tif=Tif.FOK)
    kinds = [(o.kind, o.reason) for o in outcomes[2:]]
    assert (Oc.CANCELLED, Rsn.STP) in kinds and kinds[-1] == (Oc.FILL, 0)
    self_check(d.model)


def test_fok_pass_stops_at_the_band():
    d = book()
    d.event(Ev.CMD_SET_REF_PRICE, instrument=1, arg=100)
    d.event(Ev.CMD_SET_BANDS, instrument=1, arg=2 << 32)
    d.new(0, SELL, 101, 2, 1)
    d.new(0, SELL, 103, 2, 2)
    outcomes = d.new(1, BUY, 103, 3, 1, tif=Tif.FOK)
    assert summary(outcomes)[-1] == (Oc.CANCELLED, Rsn.FOK_KILL, 103, 3)
    assert d.model.book.instruments[1].state == InstrState.CONTINUOUS
    self_check(d.model)


def test_post_only():
    d = book()
    d.new(0, SELL, 100, 2, 1)
    assert d.new(1, BUY, 100, 1, 1, post_only=1)[-1].reason == Rsn.POST_ONLY_CROSS
    assert [o.kind for o in d.new(1, BUY, 99, 1, 2, post_only=1)] == [Oc.INPUT, Oc.ACCEPTED, Oc.LEVEL]
    d.open(1, state=3)
    d.open(1, state=4)
    self_check(d.model)


def test_post_only_rests_in_a_call_phase():
    d = Driver()
    d.up(0, 1)
    d.open(1, state=1)
    d.new(0, SELL, 100, 2, 1)
    assert [o.kind for o in d.new(1, BUY, 101, 1, 1, post_only=1)] == [Oc.INPUT, Oc.ACCEPTED, Oc.LEVEL]


def test_call_phase_takes_limit_day_orders_only():
    d = Driver()
    d.up(0)
    d.open(1, state=1)
    assert d.new(0, BUY, 100, 1, 1, tif=Tif.IOC)[-1].reason == Rsn.CALL_PHASE
    assert d.new(0, BUY, 100, 1, 2, tif=Tif.FOK)[-1].reason == Rsn.CALL_PHASE
    assert d.new(0, BUY, 100, 1, 3, ord_type=1)[-1].reason == Rsn.CALL_PHASE
    assert d.new(0, BUY, 100, 1, 4)[-1].kind == Oc.LEVEL
    assert d.new(0, SELL, 99, 1, 5)[-1].kind == Oc.LEVEL
    assert d.model.book.crossed(1)


def test_iceberg_rests_displayed_and_refreshes_to_tail():
    d = book()
    outcomes = d.new(0, SELL, 100, 10, 1, orig_or_display=4)
    assert outcomes[1].handle == 0 and outcomes[-1].md_qty == 4
    assert d.new(2, SELL, 100, 3, 1)[1].handle == 2
    level = d.model.book.level(1, SELL, 100)
    assert level.total == 13 and d.model.book.displayed_qty(1, SELL, 100) == 7

    outcomes = d.new(1, BUY, 100, 6, 1)
    fills = [(o.passive_handle, o.quantity, o.passive_leaves, o.md_qty) for o in outcomes if o.kind == Oc.FILL]
    assert fills == [(0, 4, 6, 7), (2, 2, 1, 5)]
    assert list(level.queue) == [2, 0]
    outcomes = d.new(1, BUY, 100, 8, 2)
    fills = [(o.passive_handle, o.quantity, o.passive_leaves) for o in outcomes if o.kind == Oc.FILL]
    assert fills == [(2, 1, 0), (0, 4, 2), (0, 2, 0)]
    assert outcomes[-1].kind == Oc.LEVEL and outcomes[-1].quantity == 1
    assert list(d.model.book.free_list.freed) == [2, 0, 1]
    md = [(m.mtype, m.price, m.quantity) for m in d.model.md[-7:]]
    assert md == [(Md.TRADE, 100, 1), (Md.LEVEL, 100, 4), (Md.TRADE, 100, 4), (Md.LEVEL, 100, 2),
                  (Md.TRADE, 100, 2), (Md.LEVEL, 100, 0), (Md.LEVEL, 100, 1)]
    self_check(d.model)


def test_iceberg_checks_and_handles():
    d = book()
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=2 << 32)
    assert d.new(0, BUY, 90, 13, 1, orig_or_display=3)[-1].reason == Rsn.ICEBERG_PEAK
    outcomes = d.new(0, BUY, 90, 12, 2, orig_or_display=3)
    assert outcomes[1].handle == 0 and d.model.book.orders[0].extension == 1
    whole = d.new(0, BUY, 91, 5, 3, orig_or_display=8)
    assert whole[1].handle == 2 and whole[-1].md_qty == 5
    cancel = d.send(0, msg_type=Msg.CANCEL, instrument=1, orig_or_display=2, clordid=40)
    assert (cancel[1].quantity, cancel[1].handle, cancel[1].md_qty) == (12, 0, 0)
    assert list(d.model.book.free_list.freed) == [0, 1]
    reduced = Driver(feat_iceberg=False)
    reduced.up(0)
    assert reduced.new(0, BUY, 90, 4, 1, orig_or_display=3)[-1].reason == Rsn.FEATURE_ABSENT


def test_accept_handle_when_the_store_is_nearly_full():
    d = book(order_capacity=5)
    free = d.model.book.free_list
    for clordid in range(4):
        d.new(2, BUY, 80, 1, 100 + clordid)
    outcomes = d.new(0, BUY, 90, 5, 1, orig_or_display=2)
    assert outcomes[1].handle_valid == 0
    assert (outcomes[-1].kind, outcomes[-1].reason) == (Oc.CANCELLED, Rsn.STORE_FULL)
    assert outcomes[-1].quantity == 5 and outcomes[-1].price == 90
    outcomes = d.new(0, BUY, 90, 5, 2)
    assert outcomes[1].handle == 4 and outcomes[-1].kind == Oc.LEVEL
    d.new(1, SELL, 91, 3, 1)
    outcomes = d.new(2, SELL, 90, 7, 1)
    assert outcomes[1].handle_valid == 0
    assert (outcomes[-1].reason, outcomes[-1].quantity) == (Rsn.STORE_FULL, 2)


def test_entry_check_order_for_new_types():
    d = book()
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=1 << 32)
    d.new(0, BUY, 100, 1, 7)
    assert d.new(0, BUY, 100, 5, 7, orig_or_display=2)[-1].reason == Rsn.ICEBERG_PEAK
    assert d.new(0, BUY, 100, 4, 7, orig_or_display=2)[-1].reason == Rsn.DUPLICATE_ID
    d.new(1, SELL, 101, 1, 1)
    assert d.new(0, BUY, 101, 1, 7, post_only=1)[-1].reason == Rsn.DUPLICATE_ID
    d.event(Ev.JOURNAL_STALL)
    assert d.new(0, BUY, 100, 1, 8, ord_type=1)[-1].reason == Rsn.INSTR_STATE
    assert d.open(1, state=4)[-1].reason == Rsn.BAD_COMMAND
    cancel = d.send(0, msg_type=Msg.CANCEL, instrument=1, orig_or_display=7, clordid=9)
    assert cancel[-1].reason == Rsn.USER_CANCEL


def test_remainder_cancel_fields():
    d = book()
    d.new(0, SELL, 100, 2, 1)
    outcomes = d.new(1, BUY, 100, 5, 9, tif=Tif.IOC)
    cancel = outcomes[-1]
    assert (cancel.clordid, cancel.handle_valid, cancel.price, cancel.quantity, cancel.leaves) == (9, 0, 100, 3, 0)
    report = d.reports(1)[-1]
    assert (report.rtype, report.reason, report.handle, report.clordid) == (Rtype.CANCELLED, Rsn.IOC_REMAINDER,
                                                                          WIRE_NO_HANDLE, 9)


def test_iceberg_replace_checks_its_own_display():
    d = Driver()
    d.up(0, 1, cfg=SessionCfg(stp_group=5, stp_action=1))
    d.up(2)
    d.open(1)
    d.new(2, SELL, 100, 10, 1)
    d.new(2, BUY, 90, 4, 3, orig_or_display=4)
    outcomes = d.send(2, msg_type=Msg.REPLACE, side=BUY, price=91, quantity=8, clordid=4, instrument=1,
                      orig_or_display=3)
    assert summary(outcomes)[-1] == (Oc.REJECTED, Rsn.ICEBERG_PEAK, 91, 8)


# Journal compaction

def journal_since(d, start):
    return [r for r in d.model.journal[start:]]


def test_ioc_with_one_fill_journals_fourteen_beats():
    d = book()
    d.new(0, SELL, 100, 2, 1)
    start = len(d.model.journal)
    d.new(1, BUY, 100, 5, 9, tif=Tif.IOC)
    records = journal_since(d, start)
    assert [r.report.rtype for r in records] == [Rtype.JNL_INPUT_MSG, Rtype.ACCEPTED, Rtype.JNL_TRADE]
    assert sum(len(r.beats()) for r in records) == 14
    trade = records[-1].report
    assert (trade.reason, trade.leaves, trade.quantity, trade.clordid) == (Rsn.IOC_REMAINDER, 3, 2, 9)
    assert [r.report.seq for r in records] == list(range(records[0].report.seq, records[0].report.seq + 3))
    cancel = d.reports(1)[-1]
    assert (cancel.rtype, cancel.reason, cancel.quantity) == (Rtype.CANCELLED, Rsn.IOC_REMAINDER, 3)
    self_check(d.model)


def test_compaction_of_every_remainder_reason():
    d = book()
    d.new(0, SELL, 100, 2, 1)
    d.new(0, SELL, 101, 2, 2)
    start = len(d.model.journal)
    d.new(1, BUY, 0, 9, 1, ord_type=1)
    trade = d.model.journal[-1].report
    assert d.model.journal[-2].report.rtype == Rtype.JNL_TRADE and d.model.journal[-2].report.reason == 0
    assert (trade.rtype, trade.reason, trade.leaves) == (Rtype.JNL_TRADE, Rsn.MARKET_REMAINDER, 5)
    assert not [r for r in journal_since(d, start) if r.report.rtype == Rtype.CANCELLED]
    assert d.reports(1)[-1].reason == Rsn.MARKET_REMAINDER
    self_check(d.model)


def test_no_compaction_without_a_trade_right_before():
    d = book()
    d.new(0, SELL, 101, 2, 1)
    d.new(1, BUY, 100, 5, 1, tif=Tif.IOC)
    assert d.model.journal[-1].report.rtype == Rtype.CANCELLED
    d.new(1, BUY, 100, 5, 2, tif=Tif.FOK)
    assert [r.report.rtype for r in d.model.journal[-2:]] == [Rtype.ACCEPTED, Rtype.CANCELLED]
    d.new(1, BUY, 101, 1, 3)
    assert d.model.journal[-1].report.reason == 0
    self_check(d.model)


def test_journal_checker_reads_a_compacted_trade():
    d = book()
    d.new(0, SELL, 100, 2, 1)
    d.new(1, BUY, 100, 5, 9, tif=Tif.IOC)
    journal = list(d.model.journal)
    assert check_journal(journal) == []
    trade = journal[-1]
    cleared = trade.__class__(report=trade.report.__class__(**{**trade.report.__dict__, "reason": 0}))
    assert any("remainder" in e or "rests" in e for e in check_journal(journal[:-1] + [cleared]))
    wrong = trade.__class__(report=trade.report.__class__(**{**trade.report.__dict__, "reason": Rsn.USER_CANCEL}))
    assert check_journal(journal[:-1] + [wrong])

from .codes import Ev, InstrState, Msg, Oc, Rsn, Rtype, Side
from .layouts import SessionCfg
from .test_model import Driver, self_check
from .test_orders import book

BUY, SELL = Side.BUY, Side.SELL


def replace_order(d, port, orig, clordid, price, qty, side=BUY, instrument=1, **extra):
    return d.send(port, msg_type=Msg.REPLACE, orig_or_display=orig, clordid=clordid, price=price, quantity=qty,
                  side=side, instrument=instrument, **extra)


def test_lower_quantity_keeps_place():
    d = book()
    d.new(0, BUY, 100, 10, 1)
    d.new(1, BUY, 100, 5, 1)
    outcomes = replace_order(d, 0, 1, 2, 100, 4)
    assert [(o.kind, o.clordid, o.handle, o.price, o.quantity, o.leaves) for o in outcomes[1:]] == [
        (Oc.REPLACED, 2, 0, 100, 4, 4), (Oc.LEVEL, 0, 0, 100, 9, 0)]
    assert list(d.model.book.level(1, BUY, 100).queue) == [0, 1]
    assert (0, 2) in d.model.book.id_map and (0, 1) not in d.model.book.id_map
    fill = d.new(2, SELL, 100, 1, 1)[2]
    assert (fill.passive_handle, fill.passive_leaves) == (0, 3)
    assert d.send(0, msg_type=Msg.CANCEL, instrument=1, orig_or_display=1, clordid=3)[-1].reason == Rsn.UNKNOWN_ORDER
    self_check(d.model)


def test_same_quantity_or_new_price_loses_place():
    d = book()
    d.new(0, BUY, 100, 4, 1)
    d.new(1, BUY, 100, 5, 1)
    outcomes = replace_order(d, 0, 1, 1, 100, 4)
    assert [(o.kind, o.price, o.quantity) for o in outcomes[1:]] == [
        (Oc.REPLACED, 100, 4), (Oc.LEVEL, 100, 5), (Oc.LEVEL, 100, 9)]
    assert list(d.model.book.level(1, BUY, 100).queue) == [1, 0]
    outcomes = replace_order(d, 1, 1, 7, 98, 2)
    assert [(o.kind, o.price, o.quantity) for o in outcomes[1:]] == [
        (Oc.REPLACED, 98, 2), (Oc.LEVEL, 100, 4), (Oc.LEVEL, 98, 2)]
    self_check(d.model)


def test_replace_matches_as_limit_day_aggressor():
    d = book()
    d.new(0, SELL, 103, 3, 1)
    d.new(1, BUY, 100, 5, 1, post_only=1)
    outcomes = replace_order(d, 1, 1, 2, 104, 5)
    assert [(o.kind, o.clordid, o.handle, o.price, o.quantity) for o in outcomes[1:]] == [
        (Oc.REPLACED, 2, 1, 104, 5), (Oc.LEVEL, 0, 0, 100, 0), (Oc.FILL, 2, 1, 103, 3), (Oc.LEVEL, 0, 0, 104, 2)]
    assert d.model.book.orders[1].clordid == 2 and d.model.book.orders[1].quantity == 5
    outcomes = replace_order(d, 1, 2, 2, 104, 2)
    assert outcomes[-1].kind == Oc.LEVEL
    self_check(d.model)


def test_replace_filled_in_full_frees_its_handle():
    d = book()
    d.new(0, SELL, 103, 3, 1)
    d.new(1, BUY, 100, 5, 1)
    outcomes = replace_order(d, 1, 1, 1, 103, 3)
    assert outcomes[-1].kind == Oc.FILL and outcomes[-1].leaves == 0
    assert list(d.model.book.free_list.freed) == [0, 1]
    self_check(d.model)


def test_replace_checks_in_order():
    d = book()
    d.event(Ev.CMD_SET_TICK, instrument=1, arg=1)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=20 | 1 << 32)
    d.new(0, BUY, 100, 4, 1, orig_or_display=2)
    d.new(0, BUY, 98, 4, 2)
    assert replace_order(d, 0, 9, 3, 100, 4)[-1].reason == Rsn.UNKNOWN_ORDER
    assert replace_order(d, 0, 1, 3, 100, 4, side=SELL)[-1].reason == Rsn.BAD_FIELD
    assert replace_order(d, 0, 1, 3, 100, 4, instrument=2)[-1].reason == Rsn.INSTR_STATE
    d.open(2)
    assert replace_order(d, 0, 1, 3, 100, 4, instrument=2)[-1].reason == Rsn.BAD_FIELD
    assert replace_order(d, 0, 1, 3, 101, 4)[-1].reason == Rsn.TICK
    assert replace_order(d, 0, 1, 3, 100, 21)[-1].reason == Rsn.MAX_QTY
    assert replace_order(d, 0, 1, 3, 600, 4)[-1].reason == Rsn.WINDOW
    assert replace_order(d, 0, 1, 3, 100, 5)[-1].reason == Rsn.ICEBERG_PEAK
    assert replace_order(d, 0, 1, 2, 100, 4)[-1].reason == Rsn.DUPLICATE_ID
    assert replace_order(d, 0, 1, 1, 102, 4)[-1].kind == Oc.LEVEL
    d.open(1, state=3)
    assert replace_order(d, 0, 1, 3, 100, 4)[-1].reason == Rsn.INSTR_STATE
    self_check(d.model)


def test_iceberg_replace_displays_the_smaller():
    d = book()
    d.new(0, BUY, 100, 12, 1, orig_or_display=5)
    assert [o.kind for o in replace_order(d, 0, 1, 1, 100, 8)[1:]] == [Oc.REPLACED]
    outcomes = replace_order(d, 0, 1, 1, 100, 3)
    assert [(o.kind, o.quantity) for o in outcomes[1:]] == [(Oc.REPLACED, 3), (Oc.LEVEL, 3)]
    outcomes = replace_order(d, 0, 1, 1, 99, 9)
    assert [(o.kind, o.price, o.quantity) for o in outcomes[1:]] == [
        (Oc.REPLACED, 99, 9), (Oc.LEVEL, 100, 0), (Oc.LEVEL, 99, 5)]
    order = d.model.book.orders[0]
    assert (order.extension, order.displayed, order.hidden) == (1, 5, 4)
    self_check(d.model)


def test_replace_in_a_call_phase():
    d = Driver()
    d.up(0, 1)
    d.open(1, state=1)
    d.new(0, SELL, 100, 2, 1)
    d.new(1, BUY, 99, 2, 1)
    assert replace_order(d, 1, 1, 1, 101, 2)[-1].kind == Oc.LEVEL
    assert d.model.book.crossed(1)
    reduced = Driver(feat_auction=False)
    reduced.up(0, 1)
    reduced.open(1, state=1)
    reduced.new(0, SELL, 100, 2, 1)
    reduced.new(1, BUY, 99, 2, 1)
    assert replace_order(reduced, 1, 1, 1, 100, 2)[-1].reason == Rsn.CALL_PHASE
    assert replace_order(reduced, 1, 1, 1, 98, 3)[-1].kind == Oc.LEVEL


def test_replace_accounting_in_the_journal():
    d = book()
    d.new(0, SELL, 101, 2, 1)
    d.new(1, BUY, 100, 6, 1)
    replace_order(d, 1, 1, 2, 101, 5)
    replaced = [r.report for r in d.model.journal if r.report.rtype == Rtype.REPLACED][0]
    assert (replaced.clordid, replaced.handle, replaced.price, replaced.quantity, replaced.leaves) == (2, 1, 101, 5, 5)
    history = d.model.book.history
    assert (history[1].replaced, history[2].quantity, history[2].filled, history[2].open) == (6, 5, 2, 3)
    self_check(d.model)


def stp_book(action, group=4):
    d = Driver()
    d.up(0, 1, cfg=SessionCfg(stp_group=group, stp_action=action))
    d.up(2)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=8 << 32)
    d.open(1)
    d.new(2, SELL, 100, 2, 1)
    d.new(0, SELL, 100, 3, 1)
    d.new(2, SELL, 101, 4, 2)
    return d


def test_stp_cancel_resting():
    d = stp_book(0)
    outcomes = d.new(1, BUY, 101, 8, 1)
    assert [(o.kind, o.reason, o.session, o.clordid, o.quantity) for o in outcomes[2:]] == [
        (Oc.FILL, 0, 1, 1, 2), (Oc.CANCELLED, Rsn.STP, 0, 0, 3), (Oc.FILL, 0, 1, 1, 4), (Oc.LEVEL, 0, 0, 0, 2)]
    assert outcomes[3].md_qty == 0 and d.reports(0)[-1].rtype == Rtype.CANCELLED
    self_check(d.model)


def test_stp_cancel_aggressor_and_reserved_action():
    for action in (1, 3):
        d = stp_book(action)
        outcomes = d.new(1, BUY, 101, 8, 1)
        assert [(o.kind, o.reason, o.clordid, o.quantity) for o in outcomes[2:]] == [
            (Oc.FILL, 0, 1, 2), (Oc.CANCELLED, Rsn.STP, 1, 6)]
        assert d.model.book.displayed_qty(1, SELL, 100) == 3
        self_check(d.model)


def test_stp_cancel_both():
    d = stp_book(2)
    outcomes = d.new(1, BUY, 101, 8, 1)
    assert [(o.kind, o.reason, o.session, o.quantity) for o in outcomes[2:]] == [
        (Oc.FILL, 0, 1, 2), (Oc.CANCELLED, Rsn.STP, 0, 3), (Oc.CANCELLED, Rsn.STP, 1, 6)]
    self_check(d.model)


def test_stp_group_zero_and_option_off():
    d = stp_book(1, group=0)
    outcomes = d.new(0, BUY, 100, 5, 2)
    assert [(o.kind, o.passive_session) for o in outcomes[2:4]] == [(Oc.FILL, 2), (Oc.FILL, 0)]
    assert d.reports(0)[-1].rtype == Rtype.FILL_SELF
    off = Driver(feat_stp=False)
    off.up(0, 1, cfg=SessionCfg(stp_group=4, stp_action=1))
    off.open(1)
    off.new(0, SELL, 100, 3, 1)
    assert off.new(1, BUY, 100, 3, 1)[2].kind == Oc.FILL


def test_stp_checks_a_refreshed_iceberg_slice():
    d = Driver()
    d.up(0, 1, cfg=SessionCfg(stp_group=4, stp_action=0))
    d.up(2)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=8 << 32)
    d.open(1)
    d.new(2, SELL, 100, 4, 1)
    d.new(0, SELL, 100, 6, 1, orig_or_display=2)
    d.new(2, SELL, 100, 5, 2)
    outcomes = d.new(1, BUY, 100, 20, 1)
    assert [(o.kind, o.reason, o.quantity) for o in outcomes[2:]] == [
        (Oc.FILL, 0, 4), (Oc.CANCELLED, Rsn.STP, 6), (Oc.FILL, 0, 5), (Oc.LEVEL, 0, 11)]
    self_check(d.model)


def test_stp_resting_check_after_refresh():
    d = Driver()
    d.up(0, 1, cfg=SessionCfg(stp_group=4, stp_action=1))
    d.up(2)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=8 << 32)
    d.open(1)
    d.new(2, SELL, 100, 6, 1, orig_or_display=2)
    d.new(0, SELL, 100, 1, 1)
    outcomes = d.new(1, BUY, 100, 5, 1)
    assert [(o.kind, o.reason, o.quantity) for o in outcomes[2:]] == [(Oc.FILL, 0, 2), (Oc.CANCELLED, Rsn.STP, 3)]
    assert d.model.book.instruments[1].state == InstrState.CONTINUOUS
    self_check(d.model)


def test_stp_aggressor_cancel_is_compacted_and_cancel_both_is_not():
    d = stp_book(1)
    d.new(1, BUY, 101, 8, 1)
    trade = d.model.journal[-1].report
    assert (trade.rtype, trade.reason, trade.leaves) == (Rtype.JNL_TRADE, Rsn.STP, 6)
    assert d.reports(1)[-1].reason == Rsn.STP
    self_check(d.model)

    d = stp_book(2)
    d.new(1, BUY, 101, 8, 1)
    assert [(r.report.rtype, r.report.reason) for r in d.model.journal[-3:]] == [
        (Rtype.JNL_TRADE, 0), (Rtype.CANCELLED, Rsn.STP), (Rtype.CANCELLED, Rsn.STP)]
    self_check(d.model)

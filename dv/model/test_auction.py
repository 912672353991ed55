import pytest

from .ame_model import features_value, tick_interval, tick_stamps
from .codes import Ev, InstrState, Md, Msg, Oc, Rsn, Rtype, Side
from .test_model import Driver, self_check

BUY, SELL = Side.BUY, Side.SELL


def preopen(**features):
    d = Driver(**features)
    d.up(0, 1, 2)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=8 << 32)
    d.open(1, state=1)
    return d


def spec_example(reference=0):
    d = preopen()
    d.event(Ev.CMD_SET_REF_PRICE, instrument=1, arg=reference)
    d.new(0, BUY, 102, 10, 1)
    d.new(0, BUY, 100, 5, 2)
    d.new(1, SELL, 99, 8, 1)
    d.new(1, SELL, 101, 6, 2)
    return d


def test_uncross_price_of_the_specification_example():
    d = spec_example()
    assert d.model.book.uncross_price(1) == (101, 10)


def test_uncross_execution_and_messages():
    d = spec_example()
    start = len(d.model.md)
    outcomes = d.open(1)
    fills = [(o.session, o.handle, o.passive_handle, o.price, o.quantity, o.leaves, o.passive_leaves)
             for o in outcomes if o.kind == Oc.FILL]
    assert fills == [(0, 0, 2, 101, 8, 2, 0), (0, 0, 3, 101, 2, 0, 4)]
    md = [(m.mtype, m.side, m.price, m.quantity) for m in d.model.md[start:]]
    assert md == [(Md.LEVEL, SELL, 99, 0), (Md.LEVEL, BUY, 102, 0), (Md.LEVEL, SELL, 101, 4),
                  (Md.AUCTION, 0, 101, 10), (Md.STATE, 0, 0, InstrState.CONTINUOUS)]
    trades = [r.report for r in d.model.journal if r.report.rtype == Rtype.JNL_TRADE]
    assert all(t.aggressor == 0 and t.clordid == 0 and t.side == BUY for t in trades)
    buyer = [r for r in d.reports(0) if r.rtype == Rtype.FILL]
    assert [(r.clordid, r.handle, r.aggressor, r.leaves, r.match_or_leaves2) for r in buyer] == [
        (0, 0, 0, 2, 1), (0, 0, 0, 0, 2)]
    seller = [r for r in d.reports(1) if r.rtype == Rtype.FILL]
    assert [(r.side, r.handle, r.leaves) for r in seller] == [(SELL, 2, 0), (SELL, 3, 4)]
    assert d.model.book.instruments[1].last_price == 101
    assert not d.model.book.crossed(1)
    self_check(d.model)


def test_uncross_tie_breaks():
    # Market pressure with a buy surplus takes the highest price
    d = preopen()
    d.new(0, BUY, 103, 10, 1)
    d.new(1, SELL, 101, 4, 1)
    d.new(1, SELL, 102, 4, 2)
    assert d.model.book.uncross_price(1) == (103, 8)

    # Balanced candidates fall to the reference price and then to the higher price
    d = preopen()
    d.new(0, BUY, 104, 5, 1)
    d.new(1, SELL, 100, 5, 1)
    assert d.model.book.uncross_price(1) == (100, 5)
    d.event(Ev.CMD_SET_REF_PRICE, instrument=1, arg=101)
    assert d.model.book.uncross_price(1) == (100, 5)
    d.event(Ev.CMD_SET_REF_PRICE, instrument=1, arg=102)
    assert d.model.book.uncross_price(1) == (104, 5)


def test_uncross_counts_hidden_quantity_and_refreshes():
    d = preopen()
    d.new(0, BUY, 101, 9, 1, orig_or_display=3)
    d.new(1, BUY, 101, 2, 1)
    d.new(2, SELL, 100, 10, 1)
    assert d.model.book.uncross_price(1) == (101, 10)
    outcomes = d.open(1)
    fills = [(o.session, o.quantity, o.leaves) for o in outcomes if o.kind == Oc.FILL]
    assert fills == [(0, 3, 6), (1, 2, 0), (0, 3, 3), (0, 2, 1)]
    self_check(d.model)


def test_uncross_self_fill_gives_one_report():
    d = preopen()
    d.new(0, BUY, 101, 3, 1)
    d.new(0, SELL, 100, 3, 2)
    d.open(1)
    report = [r for r in d.reports(0) if r.rtype in (Rtype.FILL, Rtype.FILL_SELF)]
    assert [(r.rtype, r.clordid, r.handle, r.other_session) for r in report] == [(Rtype.FILL_SELF, 0, 1, 0)]
    assert [(r.aggressor, r.side) for r in report] == [(0, BUY)]


def test_uncross_volume_saturates_in_the_auction_message():
    d = preopen()
    d.new(0, BUY, 101, 0xFFFFFFFF, 1)
    d.new(1, BUY, 101, 0xFFFFFF, 1)
    d.new(2, SELL, 100, 0xFFFFFFFF, 1)
    d.new(2, SELL, 100, 0xFFFFFF, 2)
    d.open(1)
    auction = [m for m in d.model.md if m.mtype == Md.AUCTION][0]
    assert auction.quantity == 0xFFFFFFFF
    assert d.model.book.uncross_price is not None


def band_book(**features):
    d = Driver(**features)
    d.up(0, 1)
    d.event(Ev.CMD_SET_REF_PRICE, instrument=1, arg=100)
    d.event(Ev.CMD_SET_BANDS, instrument=1, arg=3 << 32)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=2 << 40)
    d.open(1)
    d.new(0, SELL, 102, 2, 1)
    d.new(0, SELL, 104, 2, 2)
    return d


def test_band_breach_starts_an_interruption():
    d = band_book()
    outcomes = d.new(1, BUY, 110, 10, 1)
    assert [(o.kind, o.price, o.quantity) for o in outcomes[2:]] == [
        (Oc.FILL, 102, 2), (Oc.LEVEL, 110, 8), (Oc.STATE, 100, InstrState.VOLATILITY)]
    assert d.model.book.crossed(1) and d.model.book.instruments[1].last_price == 102
    assert d.new(1, BUY, 100, 1, 2, tif=1)[-1].reason == Rsn.CALL_PHASE
    assert d.new(1, BUY, 111, 1, 3)[-1].kind == Oc.LEVEL
    self_check(d.model)


def test_band_breach_cancels_market_and_ioc_remainders():
    for extra in ({"ord_type": 1}, {"tif": 1}):
        d = band_book()
        outcomes = d.new(1, BUY, 110, 10, 1, **extra)
        assert [(o.kind, o.reason) for o in outcomes[3:]] == [(Oc.CANCELLED, Rsn.BAND_BREACH), (Oc.STATE, 0)]


def test_band_reference_is_latched_per_message():
    d = band_book()
    d.new(0, SELL, 103, 1, 3)
    outcomes = d.new(1, BUY, 103, 3, 1)
    assert [o.price for o in outcomes if o.kind == Oc.FILL] == [102, 103]
    assert d.model.book.instruments[1].last_price == 103
    assert d.new(1, BUY, 104, 2, 2)[2].kind == Oc.FILL


def test_interruption_ends_on_ticks():
    d = band_book()
    d.new(1, BUY, 110, 10, 1)
    assert d.event(Ev.TICK)[1:] == []
    d.event(Ev.JOURNAL_STALL)
    d.event(Ev.TICK)
    assert d.model.book.instruments[1].vi_count == 1
    d.event(Ev.CMD_RESUME_ALL)
    d.open(1, state=3)
    d.event(Ev.TICK)
    assert d.open(1, state=4)[-1].quantity == InstrState.VOLATILITY
    outcomes = d.event(Ev.TICK)
    assert [(o.kind, o.price, o.quantity) for o in outcomes[1:]] == [
        (Oc.FILL, 110, 2), (Oc.LEVEL, 104, 0), (Oc.LEVEL, 110, 6), (Oc.AUCTION, 110, 2),
        (Oc.STATE, 100, InstrState.CONTINUOUS)]
    assert d.model.book.instruments[1].last_price == 110
    self_check(d.model)


def test_interruptions_end_in_instrument_order():
    d = Driver()
    d.up(0, 1)
    for instrument in (5, 2):
        d.event(Ev.CMD_SET_REF_PRICE, instrument=instrument, arg=100)
        d.event(Ev.CMD_SET_BANDS, instrument=instrument, arg=1 << 32)
        d.open(instrument)
        d.new(0, SELL, 105, 1, instrument, instrument=instrument)
        d.new(1, BUY, 105, 1, instrument, instrument=instrument)
    outcomes = d.event(Ev.TICK)
    assert [(o.kind, o.instrument) for o in outcomes if o.kind in (Oc.AUCTION, Oc.STATE)] == [
        (Oc.AUCTION, 2), (Oc.STATE, 2), (Oc.AUCTION, 5), (Oc.STATE, 5)]


def test_interruption_without_auction_takes_cancels_only():
    d = band_book(feat_auction=False)
    outcomes = d.new(1, BUY, 110, 10, 1)
    assert [(o.kind, o.reason) for o in outcomes[3:]] == [(Oc.CANCELLED, Rsn.BAND_BREACH), (Oc.STATE, 0)]
    assert d.new(1, BUY, 90, 1, 2)[-1].reason == Rsn.INSTR_STATE
    d.event(Ev.TICK)
    assert [o.kind for o in d.event(Ev.TICK)[1:]] == [Oc.STATE]


def test_open_and_resume_refused_in_global_halt():
    d = preopen()
    d.event(Ev.JOURNAL_STALL)
    assert d.open(1)[-1].reason == Rsn.BAD_COMMAND
    d.open(1, state=3)
    assert d.open(1, state=4)[-1].reason == Rsn.BAD_COMMAND
    d.event(Ev.CMD_RESUME_ALL)
    assert d.open(1, state=4)[-1].quantity == InstrState.PREOPEN


def test_resume_into_continuous_uncrosses():
    d = spec_example()
    d.open(1, state=3)
    assert d.open(1, state=4)[-1].quantity == InstrState.PREOPEN
    d.open(1)
    d.open(1, state=3)
    outcomes = d.open(1, state=4)
    assert [o.kind for o in outcomes[1:]] == [Oc.STATE]
    assert outcomes[-1].quantity == InstrState.CONTINUOUS


def test_kill_instrument():
    d = preopen()
    d.new(0, BUY, 100, 1, 1)
    d.new(1, BUY, 101, 2, 1)
    d.new(2, BUY, 100, 3, 1)
    d.new(0, SELL, 103, 4, 2)
    d.new(1, SELL, 102, 5, 2)
    outcomes = d.event(Ev.CMD_KILL_INSTR, instrument=1)
    assert [(o.kind, o.reason, o.session, o.clordid, o.price, o.md_qty) for o in outcomes[1:]] == [
        (Oc.CANCELLED, Rsn.INSTR_KILL, 1, 0, 101, 0), (Oc.CANCELLED, Rsn.INSTR_KILL, 0, 0, 100, 3),
        (Oc.CANCELLED, Rsn.INSTR_KILL, 2, 0, 100, 0), (Oc.CANCELLED, Rsn.INSTR_KILL, 1, 0, 102, 0),
        (Oc.CANCELLED, Rsn.INSTR_KILL, 0, 0, 103, 0), (Oc.STATE, 0, 0, 0, 0, 0)]
    assert outcomes[-1].quantity == InstrState.HALTED
    assert d.open(1, state=4)[-1].quantity == InstrState.PREOPEN
    d.open(1, state=3)
    d.event(Ev.CMD_KILL_INSTR, instrument=1)
    assert d.open(1, state=4)[-1].quantity == InstrState.PREOPEN
    assert d.event(Ev.CMD_KILL_INSTR, instrument=64)[-1].reason == Rsn.BAD_COMMAND
    self_check(d.model)


def test_snapshot_on_ticks():
    d = preopen()
    d.new(0, BUY, 100, 1, 1)
    d.new(0, BUY, 98, 2, 2)
    d.new(0, BUY, 99, 3, 3)
    d.new(0, SELL, 105, 4, 4)
    d.model.book.snapshot_next = 1
    start = len(d.model.md)
    d.event(Ev.TICK, arg=2)
    md = [(m.mtype, m.instrument, m.side, m.price, m.quantity) for m in d.model.md[start:]]
    assert md == [(Md.SNAP_BEGIN, 1, 0, 0, InstrState.PREOPEN), (Md.SNAP_LEVEL, 1, BUY, 100, 1),
                  (Md.SNAP_LEVEL, 1, BUY, 99, 3), (Md.SNAP_LEVEL, 1, SELL, 105, 4), (Md.SNAP_END, 1, 0, 0, 3)]
    start = len(d.model.md)
    d.event(Ev.TICK, arg=2)
    assert [(m.mtype, m.instrument, m.quantity) for m in d.model.md[start:]] == [
        (Md.SNAP_BEGIN, 2, 0), (Md.SNAP_END, 2, 0)]
    assert not [r for r in d.model.journal if r.report.rtype not in (Rtype.JNL_INPUT_EVENT, Rtype.JNL_INPUT_MSG,
                                                                     Rtype.SESSION, Rtype.JNL_STATE,
                                                                     Rtype.ACCEPTED)]


def test_snapshot_counter_wraps_and_follows_interruption_end():
    d = band_book()
    d.new(1, BUY, 110, 10, 1)
    d.model.book.snapshot_next = 63
    d.event(Ev.TICK, arg=1)
    outcomes = d.event(Ev.TICK, arg=1)
    assert [o.kind for o in outcomes[-3:]] == [Oc.AUCTION, Oc.STATE, Oc.SNAPSHOT]
    assert outcomes[-1].instrument == 0 and d.model.book.snapshot_next == 1


def test_snapshot_option_off():
    d = Driver(feat_snapshot=False)
    assert d.event(Ev.TICK, arg=4)[1:] == []


def test_features_and_timer():
    assert features_value() == 0xF and features_value(False, False, False, False) == 0
    assert Driver(feat_iceberg=False).model.features == 0xD
    assert tick_interval(0) == 0 and tick_interval(1) == 1024 and tick_interval(1023) == 1024
    assert tick_interval(1025) == 1025
    assert tick_stamps(100, 0, 3000) == [1024, 2048]
    assert tick_stamps(2000, 1999, 6000) == [2000, 4000, 6000]
    assert tick_stamps(0, 0, 6000) == []


@pytest.mark.parametrize("features", [{}, {"feat_auction": False}])
def test_reduced_build_call_phase_never_crosses(features):
    d = preopen(**features)
    d.new(0, SELL, 100, 1, 1)
    outcome = d.new(1, BUY, 100, 1, 1)[-1]
    if features:
        assert outcome.reason == Rsn.CALL_PHASE
    else:
        assert outcome.kind == Oc.LEVEL
    assert d.send(1, msg_type=Msg.MASS_CANCEL)[-1].kind == Oc.MASS_DONE


def test_band_breach_remainder_cancel_is_compacted():
    d = band_book()
    d.new(1, BUY, 110, 10, 1, tif=1)
    assert [(r.report.rtype, r.report.reason) for r in d.model.journal[-2:]] == [
        (Rtype.JNL_TRADE, Rsn.BAND_BREACH), (Rtype.JNL_STATE, 0)]
    self_check(d.model)


def test_uncross_sends_no_trade_messages_and_journals_every_fill():
    d = preopen()
    d.new(0, BUY, 104, 3, 1, orig_or_display=1)
    d.new(0, BUY, 103, 4, 2)
    d.new(1, SELL, 101, 2, 1)
    d.new(1, SELL, 102, 6, 2)
    md_start, journal_start = len(d.model.md), len(d.model.journal)
    outcomes = d.open(1)
    fills = [o for o in outcomes if o.kind == Oc.FILL]
    trades = [r.report for r in d.model.journal[journal_start:] if r.report.rtype == Rtype.JNL_TRADE]
    assert len(trades) == len(fills) > 2 and all(t.reason == 0 and t.aggressor == 0 for t in trades)
    md = d.model.md[md_start:]
    assert Md.TRADE not in [m.mtype for m in md]
    assert [m.mtype for m in md[-2:]] == [Md.AUCTION, Md.STATE]
    assert md[-2].quantity == sum(t.quantity for t in trades)
    self_check(d.model)

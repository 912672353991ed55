import random
from pathlib import Path

import pytest

from .ame_model import FreeList, Model
from .checks import check_journal, compare_egress
from .codes import WIRE_NO_HANDLE, Ev, InstrState, Md, Msg, Oc, Rsn, Rtype, Side
from .layouts import EventMsg, OrderMsg, SeqItem, SessionCfg
from .scenario import expectations, load, sequence
from .traffic import PortTraffic

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
T0 = 1_700_000_000_000_000_000


class Driver:
    """Feeds the model directly with messages and events in call order."""

    def __init__(self, **features):
        self.model = Model(**features)
        self.gseq = 0
        self.time = T0
        self.session_seq = {}

    def item(self, is_event, port, msg):
        self.gseq += 1
        self.time += 7
        msg.timestamp = self.time
        return self.model.step(SeqItem(self.gseq, is_event, port, msg.pack()))[0]

    def event(self, code, session=0, instrument=0, arg=0):
        port = session if code in (Ev.PORT_UP, Ev.PORT_DOWN, Ev.PORT_DEAD, Ev.SLOW_CONSUMER, Ev.CMD_KILL_SESSION,
                                   Ev.CMD_UNKILL_SESSION) else 0
        if code == Ev.PORT_UP:
            self.session_seq[session] = 1
        return self.item(True, port, EventMsg(code=code, session=session, instrument=instrument, arg=arg))

    def up(self, *ports, cfg=SessionCfg()):
        for port in ports:
            self.event(Ev.PORT_UP, session=port, arg=cfg.pack())

    def open(self, instrument, state=2):
        return self.event(Ev.CMD_INSTR_STATE, instrument=instrument, arg=state)

    def send(self, port, seq=None, **fields):
        msg = OrderMsg(**fields)
        msg.session_seq = self.session_seq.get(port, 1) if seq is None else seq
        self.session_seq[port] = msg.session_seq + 1
        return self.item(False, port, msg)

    def new(self, port, side, price, qty, clordid, instrument=1, **extra):
        return self.send(port, msg_type=Msg.NEW_ORDER, side=side, price=price, quantity=qty, clordid=clordid,
                         instrument=instrument, **extra)

    def reports(self, port):
        return [e.report for epoch in self.model.egress.epochs[port] for e in epoch]


def kinds(outcomes):
    return [(o.kind.name if hasattr(o.kind, "name") else o.kind) for o in outcomes]


def self_check(model):
    assert check_journal(model.journal) == []
    for seq, msg in enumerate(model.md, 1):
        assert msg.seq == seq


@pytest.mark.parametrize("case", ["smoke.txt", "cancel_filled.txt"])
def test_scenario_expectations(case):
    steps = load(CASES / case)
    model = Model()
    for item in sequence(steps):
        model.step(item)
    self_check(model)
    for port in range(8):
        wanted = [(rtype, fields) for p, rtype, fields in expectations(steps) if p == port]
        seen = [e.report for epoch in model.egress.epochs[port] for e in epoch]
        position = 0
        for rtype, fields in wanted:
            while position < len(seen) and not (seen[position].rtype == rtype and all(
                    getattr(seen[position], k) == v for k, v in fields.items())):
                position += 1
            assert position < len(seen), f"port {port}: no {rtype.name} {fields} in order"
            position += 1


def test_smoke_streams():
    steps = load(CASES / "smoke.txt")
    model = Model()
    for item in sequence(steps):
        model.step(item)
    md = [(m.mtype, m.instrument, m.side, m.price, m.quantity) for m in model.md]
    assert md == [(3, 3, 0, 1000, InstrState.CLOSED), (3, 3, 0, 1000, InstrState.CONTINUOUS),
                  (1, 3, Side.BUY, 100, 10), (2, 3, Side.SELL, 100, 4), (1, 3, Side.BUY, 100, 6)]
    rtypes = [r.report.rtype for r in model.journal]
    assert rtypes == [Rtype.JNL_INPUT_EVENT, Rtype.SESSION, Rtype.JNL_INPUT_EVENT, Rtype.SESSION,
                      Rtype.JNL_INPUT_EVENT, Rtype.JNL_STATE, Rtype.JNL_INPUT_EVENT, Rtype.JNL_STATE,
                      Rtype.JNL_INPUT_MSG, Rtype.ACCEPTED, Rtype.JNL_INPUT_MSG, Rtype.ACCEPTED, Rtype.JNL_TRADE]
    trade = model.journal[-1].report
    assert (trade.session, trade.other_session, trade.handle, trade.leaves, trade.match_or_leaves2) == (1, 0, 0, 0, 6)


def test_session_checks_in_order():
    d = Driver()
    assert d.send(0, msg_type=Msg.NEW_ORDER, quantity=1)[-1].reason == Rsn.SESSION_DISABLED
    d.up(0)
    d.event(Ev.CMD_KILL_SESSION, session=0)
    assert d.send(0, seq=9, msg_type=Msg.NEW_ORDER, quantity=1)[-1].reason == Rsn.SESSION_KILLED
    d.event(Ev.CMD_UNKILL_SESSION, session=0)
    assert d.send(0, seq=2, msg_type=Msg.NEW_ORDER, quantity=1)[-1].reason == Rsn.SEQ_GAP
    assert d.send(0, seq=1, msg_type=Msg.NEW_ORDER, instrument=64, quantity=1)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, seq=1, msg_type=Msg.NEW_ORDER, quantity=1)[-1].reason == Rsn.SEQ_DUPLICATE
    assert d.send(0, msg_type=Msg.NEW_ORDER, reserved=4, quantity=1)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.NEW_ORDER, tif=3, quantity=1)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.NEW_ORDER, quantity=0)[-1].reason == Rsn.ZERO_QTY
    assert d.send(0, msg_type=Msg.NEW_ORDER, ord_type=1, post_only=1, quantity=0)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.NEW_ORDER, post_only=1, tif=1, quantity=1)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.NEW_ORDER, post_only=1, tif=2, quantity=1)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.NEW_ORDER, orig_or_display=3, tif=1, quantity=5)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.NEW_ORDER, orig_or_display=3, ord_type=1, quantity=5)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.REPLACE, tif=1, quantity=5)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.REPLACE, post_only=1, quantity=0)[-1].reason == Rsn.BAD_FIELD
    assert d.send(0, msg_type=Msg.REPLACE, quantity=0)[-1].reason == Rsn.ZERO_QTY
    assert d.send(0, msg_type=Msg.NEW_ORDER, ord_type=1, tif=2, quantity=1)[-1].reason == Rsn.INSTR_STATE
    assert d.send(0, msg_type=Msg.REPLACE, quantity=5)[-1].reason == Rsn.INSTR_STATE
    assert d.send(0, msg_type=Msg.MASS_CANCEL, instrument=70)[-1].kind == 6
    assert d.send(0, msg_type=Msg.MASS_CANCEL, instrument=70, mc_instr_filter=1)[-1].reason == Rsn.BAD_FIELD
    reduced = Driver(feat_iceberg=False)
    reduced.up(0)
    assert reduced.send(0, msg_type=Msg.NEW_ORDER, orig_or_display=3, quantity=5)[-1].reason == Rsn.FEATURE_ABSENT
    assert d.model.book.session_rejects == 17


def test_throttle_counts_rejected_messages():
    d = Driver()
    d.up(0, cfg=SessionCfg(throttle_limit=3, throttle_shift=31))
    reasons = [d.send(0, msg_type=Msg.NEW_ORDER, quantity=0 if i == 0 else 1)[-1].reason for i in range(5)]
    assert reasons == [Rsn.ZERO_QTY, Rsn.INSTR_STATE, Rsn.INSTR_STATE, Rsn.THROTTLED, Rsn.THROTTLED]
    d.model.book.sessions[0].window = None
    assert d.send(0, msg_type=Msg.NEW_ORDER, quantity=1)[-1].reason == Rsn.INSTR_STATE


def test_entry_checks_in_order():
    d = Driver()
    d.up(0)
    assert d.new(0, 0, 10, 1, 1)[-1].reason == Rsn.INSTR_STATE
    d.event(Ev.CMD_SET_TICK, instrument=1, arg=2)
    d.event(Ev.CMD_SET_BANDS, instrument=1, arg=40)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=100)
    d.event(Ev.CMD_SET_REF_PRICE, instrument=1, arg=300)
    d.open(1)
    assert d.new(0, 0, 301, 1, 1)[-1].reason == Rsn.TICK
    assert d.new(0, 0, 344, 1, 1)[-1].reason == Rsn.STATIC_BAND
    assert d.new(0, 0, 340, 101, 1)[-1].reason == Rsn.MAX_QTY
    assert d.new(0, 0, 340, 100, 1)[-1].reason == Rsn.NONE
    d.event(Ev.CMD_SET_REF_PRICE, instrument=1, arg=520)
    assert d.new(0, 0, 512, 1, 2)[-1].reason == Rsn.WINDOW
    assert d.new(0, 0, 508, 1, 1)[-1].reason == Rsn.DUPLICATE_ID
    d.event(Ev.JOURNAL_STALL)
    assert d.new(0, 0, 508, 1, 3)[-1].reason == Rsn.INSTR_STATE
    d.event(Ev.CMD_RESUME_ALL)
    assert d.new(0, 0, 508, 1, 3)[-1].kind == 11
    self_check(d.model)


def test_price_time_priority_sweep():
    d = Driver()
    d.up(0, 1, 2)
    d.open(1)
    d.new(0, Side.SELL, 105, 5, 1)
    d.new(1, Side.SELL, 103, 2, 1)
    d.new(2, Side.SELL, 103, 4, 1)
    d.new(0, Side.SELL, 104, 3, 2)
    outcomes = d.new(1, Side.BUY, 104, 10, 2)
    fills = [(o.passive_session, o.price, o.quantity, o.leaves, o.passive_leaves, o.md_qty)
             for o in outcomes if o.kind == 3]
    assert fills == [(1, 103, 2, 8, 0, 4), (2, 103, 4, 4, 0, 0), (0, 104, 3, 1, 0, 0)]
    assert kinds(outcomes)[-1] == "LEVEL" and outcomes[-1].quantity == 1
    assert [o.last for o in outcomes] == [0] * (len(outcomes) - 1) + [1]
    assert d.model.book.instruments[1].last_price == 104
    self_fill = d.new(1, Side.SELL, 104, 1, 3)
    assert self_fill[2].passive_session == 1
    reports = d.reports(1)
    assert reports[-1].rtype == Rtype.FILL_SELF and reports[-1].other_session == 1
    assert [r.match_or_leaves2 for r in d.reports(2) if r.rtype == Rtype.FILL] == [2]
    self_check(d.model)


def test_preopen_rests_and_never_crosses_without_auction():
    d = Driver(feat_auction=False)
    d.up(0, 1)
    d.open(1, state=1)
    d.new(0, Side.SELL, 100, 5, 1)
    assert kinds(d.new(1, Side.BUY, 99, 5, 1)) == ["INPUT", "ACCEPTED", "LEVEL"]
    assert d.new(1, Side.BUY, 100, 5, 3)[-1].reason == Rsn.CALL_PHASE
    assert d.new(0, Side.SELL, 99, 5, 3)[-1].reason == Rsn.CALL_PHASE
    d.open(1, state=3)
    assert d.new(1, Side.BUY, 99, 5, 2)[-1].reason == Rsn.INSTR_STATE
    assert d.send(1, msg_type=Msg.CANCEL, clordid=9, orig_or_display=1, instrument=1)[-1].reason == Rsn.USER_CANCEL
    d.open(1, state=4)
    assert d.model.book.instruments[1].state == InstrState.PREOPEN


def test_mass_cancel_filters_and_events():
    d = Driver()
    d.up(0, cfg=SessionCfg(cancel_on_disconnect=1))
    d.up(1)
    d.open(1)
    d.open(2)
    d.new(0, Side.BUY, 10, 1, 1, instrument=1)
    d.new(0, Side.SELL, 20, 1, 2, instrument=1)
    d.new(0, Side.BUY, 10, 1, 3, instrument=2)
    d.new(1, Side.BUY, 11, 1, 1, instrument=1)
    outcomes = d.send(0, msg_type=Msg.MASS_CANCEL, instrument=1, side=Side.BUY, mc_instr_filter=1,
                      mc_side_filter=1, clordid=50)
    assert [(o.kind, o.handle, o.reason, o.md_qty) for o in outcomes[1:]] == [(4, 0, Rsn.MASS_CANCEL, 0),
                                                                           (6, 0, Rsn.MASS_CANCEL, 0)]
    assert outcomes[-1].quantity == 1
    d.new(0, Side.SELL, 21, 1, 4, instrument=1)
    down = d.event(Ev.PORT_DEAD, session=0)
    assert [(o.kind, o.handle, o.reason) for o in down[1:]] == [(4, 1, Rsn.DISCONNECT), (4, 2, Rsn.DISCONNECT),
                                                                 (4, 4, Rsn.DISCONNECT), (6, 0, Rsn.DISCONNECT),
                                                                 (7, 0, 0)]
    assert d.new(0, Side.BUY, 10, 1, 9)[-1].reason == Rsn.SESSION_DISABLED
    assert kinds(d.event(Ev.PORT_DOWN, session=1)) == ["INPUT", "SESSION"]
    kill = d.event(Ev.CMD_KILL_SESSION, session=1)
    assert [(o.kind, o.reason) for o in kill[1:]] == [(4, Rsn.SESSION_KILL), (6, Rsn.SESSION_KILL), (7, 0)]
    self_check(d.model)


def test_mass_cancel_done_fields():
    d = Driver()
    d.up(0, 1)
    d.open(1)
    d.new(0, Side.BUY, 10, 1, 1, instrument=1)

    # The message's own fields come back as sent, filters or not
    d.send(0, msg_type=Msg.MASS_CANCEL, instrument=200, side=Side.SELL, clordid=77)
    done = d.reports(0)[-1]
    assert (done.rtype, done.reason, done.clordid, done.instrument, done.side, done.handle, done.quantity) == (
        Rtype.MASS_DONE, Rsn.MASS_CANCEL, 77, 200, Side.SELL, WIRE_NO_HANDLE, 1)
    d.send(0, msg_type=Msg.MASS_CANCEL, instrument=3, side=Side.BUY, mc_side_filter=1, clordid=78)
    done = d.reports(0)[-1]
    assert (done.reason, done.clordid, done.instrument, done.side, done.quantity) == (
        Rsn.MASS_CANCEL, 78, 3, Side.BUY, 0)

    # A session event leaves them zero
    d.new(1, Side.SELL, 20, 1, 1, instrument=1)
    d.event(Ev.CMD_KILL_SESSION, session=1)
    done = [r for r in d.reports(1) if r.rtype == Rtype.MASS_DONE][-1]
    assert (done.reason, done.clordid, done.instrument, done.side, done.handle, done.quantity) == (
        Rsn.SESSION_KILL, 0, 0, 0, WIRE_NO_HANDLE, 1)
    assert d.model.journal[-2].report == done.__class__(**{**done.__dict__, "seq": d.model.journal[-2].report.seq})
    self_check(d.model)


def test_refused_command_record():
    d = Driver()
    d.up(0)
    for instrument, arg in ((200, 2), (5, 7)):
        outcomes = d.event(Ev.CMD_INSTR_STATE, instrument=instrument, arg=arg)
        assert kinds(outcomes) == ["INPUT", "REJECTED"]
        record = d.model.journal[-1]
        assert record.ignore == frozenset()
        assert record.report == record.report.__class__(seq=record.report.seq, rtype=Rtype.REJECTED,
                                                        reason=Rsn.BAD_COMMAND, instrument=instrument,
                                                        handle=WIRE_NO_HANDLE)
    assert [r.rtype for r in d.reports(0)] == [Rtype.SESSION]


def test_cancel_reports_the_order_instrument_and_side():
    d = Driver()
    d.up(0)
    d.open(1)
    d.open(4)
    d.new(0, Side.SELL, 10, 2, 1, instrument=1)
    outcomes = d.send(0, msg_type=Msg.CANCEL, clordid=2, orig_or_display=1, instrument=4, side=Side.BUY)
    cancel = d.reports(0)[-1]
    assert (cancel.rtype, cancel.reason, cancel.instrument, cancel.side, cancel.clordid) == (
        Rtype.CANCELLED, Rsn.USER_CANCEL, 1, Side.SELL, 1)
    assert [(m.mtype, m.instrument, m.side) for m in d.model.md[-1:]] == [(1, 1, Side.SELL)]
    assert outcomes[-1].kind == Oc.CANCELLED


def test_fill_and_self_fill_sessions():
    d = Driver()
    d.up(0, 1)
    d.open(1)
    d.new(0, Side.SELL, 10, 1, 1)
    d.new(1, Side.BUY, 10, 1, 1)
    fills = [r for port in (0, 1) for r in d.reports(port) if r.rtype == Rtype.FILL]
    assert [(r.session, r.aggressor, r.other_session, r.match_or_leaves2) for r in fills] == [(0, 0, 0, 1),
                                                                                               (1, 1, 0, 1)]
    d.new(1, Side.SELL, 10, 1, 2)
    d.new(1, Side.BUY, 10, 1, 3)
    self_fill = d.reports(1)[-1]
    assert (self_fill.rtype, self_fill.aggressor, self_fill.side, self_fill.other_session) == (
        Rtype.FILL_SELF, 1, Side.BUY, 1)

    # The self-fill took match number 2, so the next fill is number 3
    d.new(0, Side.SELL, 10, 1, 2)
    d.new(1, Side.BUY, 10, 1, 4)
    assert d.reports(1)[-1].match_or_leaves2 == 3


def test_every_accepted_instrument_command_gives_a_state_message():
    d = Driver()
    d.up(0)
    d.open(1)
    before = len(d.model.md)
    for code, arg in ((Ev.CMD_SET_TICK, 0), (Ev.CMD_SET_BANDS, 0), (Ev.CMD_SET_LIMITS, 0), (Ev.CMD_SET_REF_PRICE, 0),
                      (Ev.CMD_INSTR_STATE, 0)):
        d.event(code, instrument=1, arg=arg)
    states = d.model.md[before:]
    assert [(m.mtype, m.instrument, m.side) for m in states] == [(Md.STATE, 1, 0)] * 5
    assert [m.quantity for m in states] == [InstrState.CONTINUOUS] * 4 + [InstrState.CLOSED]
    record = [r for r in d.model.journal if r.report.rtype == Rtype.JNL_STATE][-1]
    assert record.report.handle == WIRE_NO_HANDLE and "handle" not in record.ignore


def test_dynamic_band_cancels_remainder_without_auction():
    d = Driver(feat_auction=False)
    d.up(0, 1)
    d.event(Ev.CMD_SET_REF_PRICE, instrument=1, arg=100)
    d.event(Ev.CMD_SET_BANDS, instrument=1, arg=3 << 32)
    d.open(1)
    d.new(0, Side.SELL, 102, 2, 1)
    d.new(0, Side.SELL, 103, 2, 2)
    d.new(0, Side.SELL, 104, 2, 3)
    outcomes = d.new(1, Side.BUY, 110, 10, 1)
    assert [(o.kind, o.price, o.quantity) for o in outcomes[2:]] == [
        (Oc.FILL, 102, 2), (Oc.FILL, 103, 2), (Oc.CANCELLED, 110, 6), (Oc.STATE, 100, InstrState.VOLATILITY)]
    assert outcomes[-2].reason == Rsn.BAND_BREACH and outcomes[-2].md_valid == 0
    assert d.model.book.instruments[1].last_price == 103
    assert d.new(1, Side.BUY, 110, 1, 2)[-1].reason == Rsn.INSTR_STATE
    assert d.send(0, msg_type=Msg.CANCEL, instrument=1, clordid=9, orig_or_display=3)[-1].reason == Rsn.USER_CANCEL
    self_check(d.model)


def test_level_total_cancels_remainder():
    d = Driver()
    d.up(0, 1)
    d.open(1)
    d.new(0, Side.BUY, 150, 0x80000000, 1)
    outcomes = d.new(0, Side.BUY, 150, 0x7FFFFFFF, 2)
    assert outcomes[-1].md_qty == 0xFFFFFFFF
    outcomes = d.new(1, Side.BUY, 150, 1, 3)
    assert outcomes[-1].reason == Rsn.LEVEL_TOTAL and outcomes[-1].quantity == 1 and outcomes[-1].md_valid == 0
    outcomes = d.new(1, Side.BUY, 149, 1, 4)
    assert outcomes[1].handle == 2
    self_check(d.model)

def test_commands():
    d = Driver()
    assert d.open(1, state=3)[-1].reason == Rsn.BAD_COMMAND
    assert d.open(1, state=4)[-1].reason == Rsn.BAD_COMMAND
    assert d.open(70)[-1].reason == Rsn.BAD_COMMAND
    assert d.open(1, state=7)[-1].reason == Rsn.BAD_COMMAND
    assert d.event(Ev.CMD_RECENTER, instrument=1, arg=64)[-1].kind == 8
    assert d.event(Ev.CMD_RECENTER, instrument=1, arg=65)[-1].reason == Rsn.BAD_COMMAND
    d.up(0)
    d.open(1, state=1)
    d.new(0, Side.BUY, 100, 1, 1)
    assert d.event(Ev.CMD_RECENTER, instrument=1, arg=128)[-1].reason == Rsn.RECENTER_REFUSED
    d.open(1, state=2)
    assert d.event(Ev.CMD_RECENTER, instrument=1, arg=128)[-1].reason == Rsn.BAD_COMMAND
    d.open(1, state=3)
    state = d.event(Ev.CMD_RECENTER, instrument=1, arg=0)[-1]
    assert (state.kind, state.quantity) == (8, InstrState.HALTED)
    assert d.open(1, state=4)[-1].quantity == InstrState.CONTINUOUS
    journal = [j.report for j in d.model.journal if j.report.rtype == Rtype.REJECTED]
    assert all(r.session == 0 for r in journal)
    assert all(not epoch for epochs in d.model.egress.epochs[1:] for epoch in epochs)


def test_free_list_reuses_in_free_order():
    free = FreeList(size=3)
    assert [free.alloc() for _ in range(3)] == [0, 1, 2]
    assert free.head() is None
    free.free(2)
    free.free(0)
    assert free.alloc() == 2 and free.head() == 0


def test_handles_follow_free_list():
    d = Driver()
    d.up(0, 1)
    d.open(1)
    assert d.new(0, Side.SELL, 100, 1, 1)[1].handle == 0
    assert d.new(0, Side.SELL, 100, 1, 2)[1].handle == 1
    accepted = d.new(1, Side.BUY, 100, 1, 1)[1]
    assert (accepted.handle, accepted.handle_valid) == (2, 1)
    assert d.new(1, Side.BUY, 99, 1, 2)[1].handle == 2


def test_egress_epochs_and_comparison():
    d = Driver()
    d.up(0)
    d.open(1)
    d.new(0, Side.BUY, 100, 1, 1)
    d.event(Ev.PORT_DOWN, session=0)
    d.up(0)
    d.new(0, Side.BUY, 100, 1, 2)
    epochs = d.model.egress.epochs[0]
    assert [len(e) for e in epochs] == [0, 3, 2]
    seen = []
    for epoch in epochs:
        for number, expected in enumerate(epoch, 1):
            seen.append(expected.report.__class__(**{**expected.report.__dict__, "seq": number}))
    assert compare_egress(0, seen, epochs, allow_loss=False).errors == []
    wrong = list(seen)
    wrong[1] = wrong[1].__class__(**{**wrong[1].__dict__, "price": 7})
    assert compare_egress(0, wrong, epochs, allow_loss=False).errors

    # A disconnect needs a slow-consumer event in its epoch
    notice = seen[0].__class__(seq=3, rtype=Rtype.DISCONNECTED, reason=Rsn.DISCONNECT, session=0,
                               handle=WIRE_NO_HANDLE)
    cut = seen[:2] + [notice] + seen[3:]
    result = compare_egress(0, cut, epochs, allow_loss=False)
    assert len(result.errors) == 1 and "no slow-consumer event" in result.errors[0]


def test_disconnect_stands_for_slow_consumer_report():
    d = Driver()
    d.up(0)
    d.open(1)
    d.new(0, Side.BUY, 100, 1, 1)
    d.new(0, Side.BUY, 101, 1, 2)
    d.event(Ev.SLOW_CONSUMER, session=0)
    d.up(0)
    d.new(0, Side.BUY, 100, 1, 3)
    epochs = d.model.egress.epochs[0]
    first = [e.report for e in epochs[1]]
    assert first[-1].rtype == Rtype.SESSION and first[-1].quantity == Ev.SLOW_CONSUMER
    seen = []
    for epoch in epochs:
        for number, expected in enumerate(epoch, 1):
            seen.append(expected.report.__class__(**{**expected.report.__dict__, "seq": number}))
    notice = seen[0].__class__(seq=3, rtype=Rtype.DISCONNECTED, reason=Rsn.DISCONNECT, session=0,
                               handle=WIRE_NO_HANDLE)
    cut = seen[:2] + [notice] + seen[len(first):]
    result = compare_egress(0, cut, epochs, allow_loss=False)
    assert result.errors == [] and result.disconnects == 1 and result.undelivered == len(first) - 2

    # Every field but the reason, session and number of a disconnect is zero, and it has no handle
    for name, value in (("handle", 0), ("price", 5), ("clordid", 3), ("instrument", 1)):
        bad = notice.__class__(**{**notice.__dict__, name: value})
        assert compare_egress(0, seen[:2] + [bad] + seen[len(first):], epochs, allow_loss=False).errors


@pytest.mark.parametrize("seed", range(6))
def test_random_traffic_invariants(seed):
    rng = random.Random(seed)
    d = Driver()
    d.up(0, 1, 2, 3, cfg=SessionCfg(cancel_on_disconnect=1))
    for instrument in (1, 2, 5):
        d.event(Ev.CMD_SET_REF_PRICE, instrument=instrument, arg=200)
        d.open(instrument)
    traffic = {p: PortTraffic(p, random.Random(seed * 10 + p)) for p in range(4)}
    for _ in range(1500):
        if rng.random() < 0.01:
            d.event(Ev.CMD_KILL_SESSION, session=rng.randrange(4))
            d.event(Ev.CMD_UNKILL_SESSION, session=rng.randrange(4))
        port = rng.randrange(4)
        msg = traffic[port].next()
        d.send(port, **{k: v for k, v in msg.__dict__.items() if k not in ("timestamp", "session_seq")})
    self_check(d.model)
    fills = sum(1 for o in sum(d.model.outcomes, []) if o.kind == 3)
    assert fills > 100


def test_journal_checker_catches_priority_break():
    d = Driver()
    d.up(0, 1)
    d.open(1)
    d.new(0, Side.SELL, 100, 1, 1)
    d.new(0, Side.SELL, 100, 1, 2)
    d.new(1, Side.BUY, 100, 1, 1)
    journal = list(d.model.journal)
    trade = journal[-1]
    assert trade.report.rtype == Rtype.JNL_TRADE and trade.report.handle == 0
    journal[-1] = trade.__class__(report=trade.report.__class__(**{**trade.report.__dict__, "handle": 1}))
    assert any("priority" in e for e in check_journal(journal))


def tampered(journal, index, **fields):
    record = journal[index]
    journal = list(journal)
    journal[index] = record.__class__(report=record.report.__class__(**{**record.report.__dict__, **fields}),
                                      item=record.item)
    return journal


def test_journal_checker_follows_icebergs_replaces_and_uncrosses():
    d = Driver()
    d.up(0, 1)
    d.event(Ev.CMD_SET_LIMITS, instrument=1, arg=4 << 32)
    d.open(1, state=1)
    d.new(0, Side.SELL, 100, 9, 1, orig_or_display=3)
    d.new(1, Side.BUY, 101, 4, 1)
    d.send(1, msg_type=Msg.REPLACE, instrument=1, side=Side.BUY, orig_or_display=1, clordid=2, price=101,
           quantity=5)
    d.open(1)
    d.new(1, Side.BUY, 100, 4, 3)
    journal = d.model.journal
    assert check_journal(journal) == []
    trades = [i for i, r in enumerate(journal) if r.report.rtype == Rtype.JNL_TRADE]
    assert [journal[i].report.aggressor for i in trades] == [0, 0, 1, 1]
    assert any("displayed" in e for e in check_journal(tampered(journal, trades[0], quantity=4, leaves=1,
                                                               match_or_leaves2=5)))
    assert any("leaves" in e for e in check_journal(tampered(journal, trades[2], leaves=1)))
    replaced = next(i for i, r in enumerate(journal) if r.report.rtype == Rtype.REPLACED)
    assert check_journal(tampered(journal, replaced, handle=7))


def test_scenario_with_replace_icebergs_and_ticks():
    from .scenario import parse
    steps = parse("""
        up 0
        up 1
        cmd INSTR_STATE instr=3 arg=1
        cmd SET_LIMITS instr=3 arg=0x200000000
        new 0 sell instr=3 id=1 price=100 qty=8 display=2
        new 1 buy instr=3 id=1 price=99 qty=3
        replace 1 buy instr=3 id=2 orig=1 price=101 qty=3
        cmd INSTR_STATE instr=3 arg=2
        new 1 buy instr=3 id=3 price=100 qty=1 tif=1
        tick
        stall
        new 1 buy instr=3 id=4 price=100 qty=1 market=1
    """)
    model = Model()
    for item in sequence(steps):
        model.step(item)
    self_check(model)
    rtypes = [r.report.rtype for r in model.journal if r.report.rtype not in (Rtype.JNL_INPUT_MSG,
                                                                              Rtype.JNL_INPUT_EVENT)]
    assert rtypes.count(Rtype.REPLACED) == 1 and rtypes.count(Rtype.JNL_TRADE) == 3
    assert [r.report.reason for r in model.journal if r.report.rtype == Rtype.REJECTED] == [Rsn.INSTR_STATE]

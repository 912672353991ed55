import random

import pytest

from .codes import Ev, InstrState, Md, Oc, Rsn, StateCmd
from .layouts import SessionCfg
from .test_model import Driver, self_check
from .traffic import MixedTraffic, TrafficMix

INSTRUMENTS = (1, 2, 5)
PORTS = range(6)


def random_cfg(rng):
    return SessionCfg(stp_group=rng.choice((0, 0, 1, 2)), stp_action=rng.randrange(4),
                      cancel_on_disconnect=rng.randrange(2))


def random_event(d, rng):
    kind = rng.choices(("tick", "state", "bands", "limits", "ref", "kill", "recenter", "stall", "session",
                        "snapshot"), (30, 12, 4, 3, 3, 1, 1, 2, 6, 1))[0]
    instrument = rng.choice(INSTRUMENTS)
    if kind == "tick":
        d.event(Ev.TICK)
    elif kind == "state":
        command = rng.choices(list(StateCmd), (1, 2, 6, 2, 3))[0]
        d.event(Ev.CMD_INSTR_STATE, instrument=instrument, arg=command)
    elif kind == "bands":
        d.event(Ev.CMD_SET_BANDS, instrument=instrument, arg=rng.choice((0, 3, 8, 20)) << 32)
    elif kind == "limits":
        d.event(Ev.CMD_SET_LIMITS, instrument=instrument,
                arg=rng.choice((0, 40)) | rng.randrange(2, 5) << 32 | rng.randrange(4) << 40)
    elif kind == "ref":
        d.event(Ev.CMD_SET_REF_PRICE, instrument=instrument, arg=200 + rng.randint(-6, 6))
    elif kind == "kill":
        d.event(Ev.CMD_KILL_INSTR, instrument=instrument)
    elif kind == "recenter":
        d.event(Ev.CMD_RECENTER, instrument=instrument, arg=rng.choice((0, 64, 128)))
    elif kind == "stall":
        d.event(Ev.JOURNAL_STALL)
        d.event(Ev.CMD_RESUME_ALL)
    elif kind == "snapshot":
        d.model.book.set_snapshot_depth(rng.choice((0, 1, 3)))
    else:
        port = rng.choice(PORTS)
        code = rng.choice((Ev.PORT_DOWN, Ev.PORT_DEAD, Ev.SLOW_CONSUMER, Ev.CMD_KILL_SESSION,
                           Ev.CMD_UNKILL_SESSION))
        d.event(code, session=port)
        if code != Ev.CMD_KILL_SESSION:
            d.event(Ev.CMD_UNKILL_SESSION, session=port)
            d.up(port, cfg=random_cfg(rng))


class MdBook:
    """Displayed books rebuilt from level messages, checked against snapshots."""

    def __init__(self):
        self.levels = {}
        self.position = 0
        self.snapshot = None

    def follow(self, messages):
        for msg in messages[self.position:]:
            key = (msg.instrument, msg.side, msg.price)
            if msg.mtype == Md.LEVEL:
                if msg.quantity:
                    self.levels[key] = msg.quantity
                else:
                    assert key in self.levels, f"level {key} removed but never shown"
                    del self.levels[key]
            elif msg.mtype == Md.SNAP_BEGIN:
                self.snapshot = (msg.instrument, [])
            elif msg.mtype == Md.SNAP_LEVEL:
                self.snapshot[1].append((msg.side, msg.price, msg.quantity))
            elif msg.mtype == Md.SNAP_END:
                instrument, shown = self.snapshot
                assert msg.quantity == len(shown)
                for side, price, quantity in shown:
                    assert self.levels.get((instrument, side, price)) == quantity
        self.position = len(messages)

    def matches(self, book):
        expected = {}
        for (instrument, side), prices in book.levels.items():
            for price in prices:
                expected[(instrument, side, price)] = book.displayed_qty(instrument, side, price)
        return expected == self.levels


def run(seed, steps, **features):
    rng = random.Random(seed)
    d = Driver(**features)
    for port in PORTS:
        d.up(port, cfg=random_cfg(rng))
    for instrument in INSTRUMENTS:
        d.event(Ev.CMD_SET_REF_PRICE, instrument=instrument, arg=200)
        d.event(Ev.CMD_SET_LIMITS, instrument=instrument, arg=3 << 32 | 2 << 40)
        d.event(Ev.CMD_SET_BANDS, instrument=instrument, arg=8 << 32)
        d.open(instrument, state=rng.choice((StateCmd.PREOPEN, StateCmd.OPEN)))
    mix = TrafficMix(instruments=INSTRUMENTS)
    traffic = {p: MixedTraffic(p, random.Random(seed * 10 + p), mix=mix) for p in PORTS}
    md_book = MdBook()
    for _ in range(steps):
        if rng.random() < 0.12:
            random_event(d, rng)
        else:
            port = rng.choice(PORTS)
            msg = traffic[port].next()
            d.send(port, **{k: v for k, v in msg.__dict__.items() if k not in ("timestamp", "session_seq")})
        md_book.follow(d.model.md)
        assert md_book.matches(d.model.book)
    for instrument in INSTRUMENTS:
        state = d.model.book.instruments[instrument].state
        assert state != InstrState.CONTINUOUS or not d.model.book.crossed(instrument)
    self_check(d.model)
    return d


@pytest.mark.parametrize("seed", range(4))
def test_random_every_message_type(seed):
    d = run(seed, 2500)
    kinds = {o.kind for outcomes in d.model.outcomes for o in outcomes}
    assert {Oc.FILL, Oc.REPLACED, Oc.AUCTION, Oc.STATE, Oc.CANCELLED}.issubset(kinds)
    fills = [o for outcomes in d.model.outcomes for o in outcomes if o.kind == Oc.FILL]
    assert any(o.auction for o in fills) and len(fills) > 100


@pytest.mark.parametrize("seed", range(2))
def test_random_reduced_build(seed):
    d = run(100 + seed, 2000, feat_auction=False, feat_iceberg=False, feat_stp=False, feat_snapshot=False)
    assert not any(o.kind == Oc.AUCTION for outcomes in d.model.outcomes for o in outcomes)
    assert not any(m.mtype >= Md.AUCTION for m in d.model.md)


def test_random_small_structures():
    rng = random.Random(7)
    d = Driver(order_capacity=30, level_capacity=16)
    for port in PORTS:
        d.up(port, cfg=random_cfg(rng))
    for instrument in INSTRUMENTS:
        d.event(Ev.CMD_SET_LIMITS, instrument=instrument, arg=3 << 32)
        d.open(instrument)
    traffic = {p: MixedTraffic(p, random.Random(70 + p), mix=TrafficMix(instruments=INSTRUMENTS, spread=6))
               for p in PORTS}
    for _ in range(1500):
        port = rng.choice(PORTS)
        msg = traffic[port].next()
        d.send(port, **{k: v for k, v in msg.__dict__.items() if k not in ("timestamp", "session_seq")})
    reasons = {o.reason for outcomes in d.model.outcomes for o in outcomes if o.kind == Oc.CANCELLED}
    assert {Rsn.LEVEL_FULL, Rsn.STORE_FULL}.issubset(reasons)
    self_check(d.model)

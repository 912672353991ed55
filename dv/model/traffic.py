"""Random order traffic shared by the model tests and the top-level testbench."""

import random
from dataclasses import dataclass, field

from .codes import Msg, Side
from .layouts import OrderMsg


@dataclass
class TrafficMix:
    instruments: tuple = (1, 2, 5)
    mid: int = 200
    spread: int = 12
    max_qty: int = 20
    new_weight: int = 70
    cancel_weight: int = 20
    mass_weight: int = 3
    reject_weight: int = 7


@dataclass
class PortTraffic:
    """Message bodies for one session; the gateway fills in timestamp and session_seq."""

    port: int
    rng: random.Random
    mix: TrafficMix = field(default_factory=TrafficMix)
    next_clordid: int = 1
    live_ids: list = field(default_factory=list)

    def next(self):
        mix = self.mix
        choice = self.rng.choices(("new", "cancel", "mass", "reject"),
                                  (mix.new_weight, mix.cancel_weight if self.live_ids else 0, mix.mass_weight,
                                   mix.reject_weight))[0]
        instrument = self.rng.choice(mix.instruments)
        if choice == "new":
            side = self.rng.choice((Side.BUY, Side.SELL))
            offset = self.rng.randint(-mix.spread, mix.spread)
            price = mix.mid + offset
            msg = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=side, clordid=self.clordid(),
                           price=price, quantity=self.rng.randint(1, mix.max_qty))
            self.live_ids.append(msg.clordid)
            del self.live_ids[:-64]
            return msg
        if choice == "cancel":
            return self.cancel(instrument)
        if choice == "mass":
            return self.mass_cancel(instrument)
        return self.rejected_order(instrument)

    def cancel(self, instrument):
        orig = self.rng.choice(self.live_ids)
        return OrderMsg(msg_type=Msg.CANCEL, instrument=instrument, clordid=self.clordid(), orig_or_display=orig)

    def mass_cancel(self, instrument):
        return OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=instrument, side=self.rng.choice((0, 1)),
                        mc_instr_filter=self.rng.choice((0, 1)), mc_side_filter=self.rng.choice((0, 1)),
                        clordid=self.clordid())

    def rejected_order(self, instrument):
        kind = self.rng.choice(("zero", "market", "ioc", "window", "instrument", "duplicate", "replace"))
        msg = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=self.rng.choice((0, 1)),
                       clordid=self.clordid(), price=self.mix.mid, quantity=5)
        if kind == "zero":
            msg.quantity = 0
        elif kind == "market":
            msg.ord_type = 1
            msg.post_only = 1
        elif kind == "ioc":
            msg.tif = 1
            msg.post_only = 1
        elif kind == "window":
            msg.price = 100000
        elif kind == "instrument":
            msg.instrument = 64 + instrument
        elif kind == "duplicate" and self.live_ids:
            msg.clordid = self.live_ids[-1]
        elif kind == "replace":
            msg.msg_type = Msg.REPLACE
            msg.tif = 1
        return msg

    def clordid(self):
        self.next_clordid += 1
        return self.next_clordid


@dataclass
class MixedTraffic(PortTraffic):
    """Every message type and order type, with replaces and icebergs, for one session."""

    weights: dict = field(default_factory=lambda: {
        "limit": 30, "market": 4, "ioc": 6, "fok": 5, "post_only": 6, "iceberg": 8, "cancel": 14, "replace": 14,
        "mass": 2, "reject": 4})

    def next(self):
        kinds = [k for k in self.weights if self.live_ids or k not in ("cancel", "replace")]
        kind = self.rng.choices(kinds, [self.weights[k] for k in kinds])[0]
        mix = self.mix
        instrument = self.rng.choice(mix.instruments)
        if kind == "cancel":
            return self.cancel(instrument)
        if kind == "mass":
            return self.mass_cancel(instrument)
        if kind == "reject":
            return self.rejected_order(instrument)
        side = self.rng.choice((Side.BUY, Side.SELL))
        price = mix.mid + self.rng.randint(-mix.spread, mix.spread)
        quantity = self.rng.randint(1, mix.max_qty)
        if kind == "replace":
            orig = self.rng.choice(self.live_ids)
            clordid = orig if self.rng.random() < 0.4 else self.clordid()
            if clordid != orig:
                self.live_ids.append(clordid)
            return OrderMsg(msg_type=Msg.REPLACE, instrument=instrument, side=side, clordid=clordid,
                            orig_or_display=orig, price=price, quantity=quantity)
        msg = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=side, clordid=self.clordid(),
                       price=price, quantity=quantity)
        if kind == "market":
            msg.ord_type = 1
            msg.tif = self.rng.choice((0, 1, 2))
        elif kind in ("ioc", "fok"):
            msg.tif = 1 if kind == "ioc" else 2
        elif kind == "post_only":
            msg.post_only = 1
        elif kind == "iceberg":
            msg.quantity = self.rng.randint(1, 4 * mix.max_qty)
            msg.orig_or_display = self.rng.randint(1, mix.max_qty)
        self.live_ids.append(msg.clordid)
        del self.live_ids[:-64]
        return msg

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
            orig = self.rng.choice(self.live_ids)
            return OrderMsg(msg_type=Msg.CANCEL, instrument=instrument, clordid=self.clordid(), orig_or_display=orig)
        if choice == "mass":
            return OrderMsg(msg_type=Msg.MASS_CANCEL, instrument=instrument, side=self.rng.choice((0, 1)),
                            mc_instr_filter=self.rng.choice((0, 1)), mc_side_filter=self.rng.choice((0, 1)),
                            clordid=self.clordid())
        return self.rejected_order(instrument)

    def rejected_order(self, instrument):
        kind = self.rng.choice(("zero", "market", "ioc", "window", "instrument", "duplicate", "replace"))
        msg = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=self.rng.choice((0, 1)),
                       clordid=self.clordid(), price=self.mix.mid, quantity=5)
        if kind == "zero":
            msg.quantity = 0
        elif kind == "market":
            msg.ord_type = 1
        elif kind == "ioc":
            msg.tif = 1
        elif kind == "window":
            msg.price = 100000
        elif kind == "instrument":
            msg.instrument = 64 + instrument
        elif kind == "duplicate" and self.live_ids:
            msg.clordid = self.live_ids[-1]
        elif kind == "replace":
            msg.msg_type = Msg.REPLACE
        return msg

    def clordid(self):
        self.next_clordid += 1
        return self.next_clordid

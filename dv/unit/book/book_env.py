"""Request encoding, outcome decoding and the driver/checker shared by the book tests."""

import os
from dataclasses import dataclass

from cocotb.triggers import FallingEdge

import ame_tb
from book_model import (
    BookModel, COMPARED, MSG_CANCEL, MSG_MASS_CANCEL, MSG_NEW_ORDER, MSG_REPLACE, OC_ACCEPTED, OC_AUCTION,
    OC_CANCELLED, OC_FILL, OC_INPUT, OC_LEVEL, OC_SNAPSHOT, RSN_LEVEL_FULL, RSN_LEVEL_TOTAL, RSN_MAP_FULL,
    RSN_NONE, s32,
)

# How a fill's trade record ends, as the sweep marks it (fill_end_e)
FILL_END_OPEN, FILL_END_SEND, FILL_END_FOLD = 0, 1, 2
REST_REFUSALS = (RSN_MAP_FULL, RSN_LEVEL_FULL, RSN_LEVEL_TOTAL)


def pack(fields, values):
    """Pack (name, width) pairs, listed from the least significant end."""
    word, shift = 0, 0
    for name, width in fields:
        word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << shift
        shift += width
    return word


def unpack(fields, word):
    values, shift = {}, 0
    for name, width in fields:
        values[name] = (word >> shift) & ((1 << width) - 1)
        shift += width
    return values


ORDER_FIELDS = [("timestamp", 64), ("session_seq", 32), ("msg_type", 8), ("instrument", 8),
                ("side", 1), ("ord_type", 1), ("tif", 2), ("post_only", 1),
                ("mc_instr_filter", 1), ("mc_side_filter", 1), ("reserved", 9),
                ("clordid", 32), ("orig", 32), ("price", 32), ("quantity", 32)]
EVENT_FIELDS = [("timestamp", 64), ("code", 8), ("session", 8), ("instrument", 8),
                ("reserved", 40), ("arg", 64), ("reserved_hi", 64)]
ITEM_FIELDS = [("payload", 256), ("port", 3), ("is_event", 1), ("gseq", 64)]
REQ_FIELDS = [("cfg", 32), ("cancel_reason", 8), ("mass_cancel", 1), ("verdict", 8),
              ("item", 324)]
OUTCOME_FIELDS = [("item", 324), ("md_qty", 32), ("md_price", 32), ("md_side", 1),
                  ("md_valid", 1), ("passive_leaves", 32), ("passive_handle", 14),
                  ("passive_session", 3), ("leaves", 32), ("quantity", 32), ("price", 32),
                  ("handle", 14), ("handle_valid", 1), ("clordid", 32), ("side", 1),
                  ("instrument", 8), ("session", 3), ("last", 1), ("reason", 8),
                  ("fill_end", 2), ("uncross", 1), ("snap_part", 2), ("kind", 4)]


@dataclass
class OrderMsg:
    msg_type: int = MSG_NEW_ORDER
    instrument: int = 0
    side: int = 0
    price: int = 0
    quantity: int = 0
    clordid: int = 0
    orig: int = 0
    ord_type: int = 0
    tif: int = 0
    post_only: int = 0
    mc_instr_filter: int = 0
    mc_side_filter: int = 0
    reserved: int = 0
    timestamp: int = 0
    session_seq: int = 0

    def payload(self):
        return pack(ORDER_FIELDS, vars(self))


@dataclass
class Req:
    gseq: int
    port: int
    is_event: int = 0
    msg: OrderMsg = None
    code: int = 0
    instrument: int = 0
    arg: int = 0
    verdict: int = RSN_NONE
    mass_cancel: int = 0
    cancel_reason: int = 0
    cfg: int = 0

    def payload(self):
        if self.is_event:
            return pack(EVENT_FIELDS, dict(timestamp=self.gseq * 10, code=self.code,
                                           session=self.port, instrument=self.instrument,
                                           arg=self.arg))
        return self.msg.payload()

    def item_key(self):
        return (self.gseq, self.is_event, self.port, self.payload())

    def encode(self):
        item = pack(ITEM_FIELDS, dict(payload=self.payload(), port=self.port,
                                      is_event=self.is_event, gseq=self.gseq))
        return pack(REQ_FIELDS, dict(cfg=self.cfg, cancel_reason=self.cancel_reason,
                                     mass_cancel=self.mass_cancel, verdict=self.verdict,
                                     item=item))


def decode_outcome(word):
    values = unpack(OUTCOME_FIELDS, word)
    item = unpack(ITEM_FIELDS, values["item"])
    values["item"] = (item["gseq"], item["is_event"], item["port"], item["payload"])
    values["price"] = s32(values["price"])
    values["md_price"] = s32(values["md_price"])
    return values


class Stream:
    """Builds requests with consecutive gseq numbers."""

    def __init__(self, start=1):
        self.gseq = start
        self.clordid = 1000

    def _next(self):
        self.gseq += 1
        return self.gseq - 1

    def new(self, port, instrument, side, price, quantity, clordid=None, verdict=RSN_NONE,
            **extra):
        if clordid is None:
            self.clordid += 1
            clordid = self.clordid
        msg = OrderMsg(MSG_NEW_ORDER, instrument, side, price, quantity, clordid, **extra)
        return Req(self._next(), port, msg=msg, verdict=verdict)

    def cancel(self, port, orig, instrument=0, verdict=RSN_NONE):
        self.clordid += 1
        msg = OrderMsg(MSG_CANCEL, instrument, 0, 0, 0, self.clordid, orig)
        return Req(self._next(), port, msg=msg, verdict=verdict)

    def replace(self, port, orig, instrument, side, price, quantity, clordid=None,
                verdict=RSN_NONE):
        if clordid is None:
            self.clordid += 1
            clordid = self.clordid
        msg = OrderMsg(MSG_REPLACE, instrument, side, price, quantity, clordid, orig)
        return Req(self._next(), port, msg=msg, verdict=verdict)

    def mass(self, port, instrument=None, side=None):
        self.clordid += 1
        msg = OrderMsg(MSG_MASS_CANCEL, instrument or 0, side or 0, 0, 0, self.clordid,
                       mc_instr_filter=int(instrument is not None),
                       mc_side_filter=int(side is not None))
        return Req(self._next(), port, msg=msg)

    def event(self, code, port=0, instrument=0, arg=0, mass_cancel=0, cancel_reason=0, cfg=0):
        return Req(self._next(), port, is_event=1, code=code, instrument=instrument, arg=arg,
                   mass_cancel=mass_cancel, cancel_reason=cancel_reason, cfg=cfg)


def capacities():
    return dict(store_cap=int(os.environ.get("BOOK_STORE_CAP", "16384")),
                map_cap=int(os.environ["BOOK_MAP_CAP"]) if "BOOK_MAP_CAP" in os.environ
                else None,
                level_cap=int(os.environ.get("BOOK_LEVEL_CAP", "4096")),
                map_refused=int(os.environ["BOOK_MAP_REFUSED"]) if "BOOK_MAP_REFUSED" in os.environ
                else None)


class BookEnv:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = ame_tb.rng(salt)
        self.model = BookModel(**capacities())
        self.stream = Stream()
        self.cycle = 0
        self.errors = []
        self.sent = 0
        self.checked = 0
        self.accept_cycles = []
        self.outcomes = []
        self.fill_ends = {FILL_END_OPEN: 0, FILL_END_SEND: 0, FILL_END_FOLD: 0}
        self.last_fills = []
        self.fill_marks = []

    async def start(self):
        dut = self.dut
        dut.in_valid_i.value = 0
        dut.in_i.value = 0
        dut.out_ready_i.value = 0
        await ame_tb.start(dut)
        while not int(dut.init_done_o.value):
            await FallingEdge(dut.clk_i)
            self.cycle += 1


    def check(self, req, expected, got):
        self.checked += 1
        for index, (exp, act) in enumerate(zip(expected, got)):
            names = exp.get("compare", COMPARED[exp["kind"]])
            wrong = [name for name in ("kind", "last") + tuple(names) if exp[name] != act[name]]
            if wrong:
                self.errors.append(
                    f"gseq {req.gseq} outcome {index}: "
                    + ", ".join(f"{name} expected {exp[name]} got {act[name]}" for name in wrong))
                return
        if len(expected) != len(got):
            self.errors.append(f"gseq {req.gseq}: {len(got)} outcomes, expected {len(expected)}")
            return
        self.check_fill_ends(req, got)
        # Quantity conservation, from the outcomes alone
        if not req.is_event and req.msg.msg_type == MSG_NEW_ORDER and got[1]["kind"] == OC_ACCEPTED:
            # Resting orders cancelled by self-trade prevention carry client order ID 0
            done = sum(o["quantity"] for o in got if o["kind"] in (OC_FILL, OC_LEVEL)
                       or (o["kind"] == OC_CANCELLED and o["clordid"] == req.msg.clordid))
            if done != req.msg.quantity:
                self.errors.append(f"gseq {req.gseq}: {done} of {req.msg.quantity} accounted for")

    def check_fill_ends(self, req, got):
        """Each fill of a sweep tells how its trade record ends. One marked to fold carries the reason of the
        cancel of its aggressor's remainder, which must be the next outcome that takes a record, and one marked
        to send must not be followed by a cancel that folds into it. Only a fill marked to fold has a reason."""
        fills = [(index, o) for index, o in enumerate(got) if o["kind"] == OC_FILL and not o["uncross"]]
        for index, fill in fills:
            after = next((o for o in got[index + 1:] if o["kind"] not in (OC_LEVEL, OC_AUCTION, OC_SNAPSHOT)),
                         None)
            ident = ("session", "clordid", "handle_valid", "handle")
            folds = (after is not None and after["kind"] == OC_CANCELLED and after["reason"] not in REST_REFUSALS
                     and all(after[name] == fill[name] for name in ident))
            end = fill["fill_end"]
            self.fill_ends[end] = self.fill_ends.get(end, 0) + 1
            if end == FILL_END_FOLD and not (folds and after["reason"] == fill["reason"]):
                self.errors.append(f"gseq {req.gseq} outcome {index}: fill marked to fold with reason "
                                   f"{fill['reason']}, followed by {after}")
            elif end == FILL_END_SEND and folds:
                self.errors.append(f"gseq {req.gseq} outcome {index}: fill marked to send, followed by the "
                                   f"remainder cancel that folds into it")
            elif end not in (FILL_END_OPEN, FILL_END_SEND, FILL_END_FOLD):
                self.errors.append(f"gseq {req.gseq} outcome {index}: fill end {end}")
            if end != FILL_END_FOLD and fill["reason"] != RSN_NONE:
                self.errors.append(f"gseq {req.gseq} outcome {index}: fill carries reason {fill['reason']}")
        if fills:
            self.last_fills.append((req.gseq, fills[-1][1]["fill_end"], fills[-1][1]["reason"]))
            self.fill_marks.append((req.gseq, [fill["fill_end"] for _, fill in fills]))

    async def run(self, reqs, in_prob=1.0, out_prob=1.0, idle_limit=400):
        """Drive requests, check every outcome against the model, return per-request cycles."""
        dut = self.dut
        pending = list(reqs)
        expected = [self.model.process(req) for req in reqs]
        self.sent += len(reqs)
        got = [[] for _ in reqs]
        current = 0
        idle = 0
        accepted = []
        out_cycles = []
        while current < len(reqs):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            idle += 1
            if idle > idle_limit:
                self.errors.append(f"no progress at gseq {reqs[current].gseq}")
                break

            ready = self.rng.random() < out_prob

            # Sample what the rising edge just took
            if self._out_fire:
                outcome = decode_outcome(self._out_word)
                if os.environ.get("BOOK_TRACE"):
                    self.dut._log.info("out %s", {k: v for k, v in outcome.items() if k != "item"})
                if current < len(reqs):
                    got[current].append(outcome)
                    out_cycles.append((self.cycle, outcome["kind"], reqs[current].gseq))
                    idle = 0
                    if outcome["last"]:
                        self.check(reqs[current], expected[current], got[current])
                        current += 1
            if self._in_fire:
                if os.environ.get("BOOK_TRACE"):
                    self.dut._log.info("in %s", pending[0])
                accepted.append(self.cycle)
                pending.pop(0)
                idle = 0

            dut.out_ready_i.value = int(ready)
            self._out_fire = False
            self._in_fire = False
            if int(dut.out_valid_o.value) and ready:
                self._out_fire = True
                self._out_word = dut.out_o.value.to_unsigned()

            offered = bool(pending) and self.rng.random() < in_prob
            dut.in_valid_i.value = int(offered)
            if offered:
                dut.in_i.value = pending[0].encode()
                self._in_fire = bool(int(dut.in_ready_o.value))
        dut.in_valid_i.value = 0
        dut.out_ready_i.value = 0
        self.accept_cycles.extend(accepted)
        self.outcomes.extend(out_cycles)
        return accepted, out_cycles

    _out_fire = False
    _in_fire = False
    _out_word = 0

    def assert_clean(self):
        assert not self.errors, "\n".join(self.errors[:20])
        assert self.checked == self.sent, f"{self.checked} of {self.sent} requests checked"

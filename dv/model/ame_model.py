"""Transaction-level model of Arberth-ME from the sequenced stream to the three output streams."""

from collections import deque
from dataclasses import dataclass, field, replace

from .codes import (EGRESS_DEPTH, MASK32, NUM_INSTR, NUM_ORDERS, NUM_PORTS, WINDOW_TICKS, WIRE_NO_HANDLE, Ev,
                    InstrState, Md, Msg, Oc, OrdType, Rsn, Rtype, Side, StateCmd, Tif)
from .layouts import EventMsg, JournalRecord, MdMsg, OrderMsg, Report, SeqItem, SessionCfg


class ModelError(AssertionError):
    pass


def check(condition, text):
    if not condition:
        raise ModelError(text)


# Report fields that the specification leaves open, per record kind. These are
# not compared; the testbench prints what the design puts there.
OPEN_FIELDS = {
    "accepted": frozenset({"match_or_leaves2", "aggressor", "other_session"}),
    "rejected": frozenset({"leaves", "match_or_leaves2", "aggressor", "other_session"}),
    "rejected_event": frozenset({"instrument", "side", "clordid", "handle", "price", "quantity", "leaves",
                                 "match_or_leaves2", "aggressor", "other_session"}),
    "cancelled": frozenset({"match_or_leaves2", "aggressor", "other_session"}),
    "cancelled_aggressor": frozenset({"match_or_leaves2", "aggressor", "other_session", "handle", "price"}),
    "mass_done": frozenset({"reason", "instrument", "side", "clordid", "handle", "price", "leaves",
                            "match_or_leaves2", "aggressor", "other_session"}),
    "session": frozenset({"instrument", "side", "clordid", "handle", "price", "leaves", "match_or_leaves2",
                          "aggressor", "other_session"}),
    "fill": frozenset({"reason", "other_session"}),
    "fill_self": frozenset({"reason", "aggressor"}),
    "trade": frozenset({"reason"}),
    "state": frozenset({"session", "reason", "side", "clordid", "handle", "leaves", "match_or_leaves2",
                        "aggressor", "other_session"}),
    "disconnected": frozenset({"instrument", "side", "clordid", "handle", "price", "quantity", "leaves",
                               "match_or_leaves2", "aggressor", "other_session"}),
    "md_state": frozenset({"side"}),
}

SESSION_EVENTS = (Ev.PORT_UP, Ev.PORT_DOWN, Ev.PORT_DEAD, Ev.SLOW_CONSUMER, Ev.CMD_KILL_SESSION,
                  Ev.CMD_UNKILL_SESSION)
INSTR_COMMANDS = (Ev.CMD_INSTR_STATE, Ev.CMD_SET_TICK, Ev.CMD_SET_BANDS, Ev.CMD_SET_LIMITS,
                  Ev.CMD_SET_REF_PRICE, Ev.CMD_RECENTER)


@dataclass
class Outcome:
    kind: int
    reason: int = 0
    last: int = 0
    session: int = 0
    instrument: int = 0
    side: int = 0
    clordid: int = 0
    handle_valid: int = 0
    handle: int = 0
    price: int = 0
    quantity: int = 0
    leaves: int = 0
    passive_session: int = 0
    passive_handle: int = 0
    passive_leaves: int = 0
    md_valid: int = 0
    md_side: int = 0
    md_price: int = 0
    md_qty: int = 0
    item: SeqItem = None
    open_fields: str = ""


@dataclass
class Order:
    handle: int
    session: int
    clordid: int
    instrument: int
    side: int
    price: int
    quantity: int
    gseq: int
    open: int = 0
    filled: int = 0
    cancelled: int = 0


@dataclass
class Instrument:
    state: int = InstrState.CLOSED
    halted_from: int = InstrState.CLOSED
    base: int = 0
    tick_shift: int = 0
    static_band: int = 0
    dynamic_band: int = 0
    max_qty: int = 0
    iceberg_shift: int = 0
    ref_price: int = 0
    last_price: int = 0


@dataclass
class Session:
    enabled: bool = False
    killed: bool = False
    expected: int = 0
    cfg: SessionCfg = field(default_factory=SessionCfg)
    window: int = None
    count: int = 0


class FreeList:
    """Handles 0, 1, 2, ... first, then freed handles in the order they were freed."""

    def __init__(self, size=NUM_ORDERS):
        self.size = size
        self.bump = 0
        self.freed = deque()

    def head(self):
        if self.bump < self.size:
            return self.bump
        return self.freed[0] if self.freed else None

    def alloc(self):
        handle = self.head()
        check(handle is not None, "allocation from an empty free list")
        if self.bump < self.size:
            self.bump += 1
        else:
            self.freed.popleft()
        return handle

    def free(self, handle):
        self.freed.append(handle)


def _signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


class Book:
    """Session stage and book engine, one sequenced item at a time."""

    def __init__(self, feat_iceberg=True, feat_auction=True, feat_stp=True, feat_snapshot=True):
        self.feat_iceberg = feat_iceberg
        self.sessions = [Session() for _ in range(NUM_PORTS)]
        self.instruments = [Instrument() for _ in range(NUM_INSTR)]
        self.global_halt = False
        self.free_list = FreeList()
        self.orders = {}  # handle -> resting Order
        self.id_map = {}  # (session, clordid) -> handle
        self.levels = {}  # (instrument, side) -> {price: deque of handles}
        self.history = []  # every accepted Order, for the accounting check
        self.session_rejects = 0
        self.trades = []

    # Session stage

    def session_verdict(self, item, msg):
        sess = self.sessions[item.port]
        if not sess.enabled:
            return Rsn.SESSION_DISABLED
        if sess.killed:
            return Rsn.SESSION_KILLED
        if msg.session_seq < sess.expected:
            return Rsn.SEQ_DUPLICATE
        if msg.session_seq > sess.expected:
            return Rsn.SEQ_GAP
        sess.expected += 1

        window = msg.timestamp >> sess.cfg.throttle_shift
        if window != sess.window:
            sess.window = window
            sess.count = 0
        throttled = sess.cfg.throttle_limit != 0 and sess.count >= sess.cfg.throttle_limit
        sess.count += 1
        if throttled:
            return Rsn.THROTTLED

        is_order = msg.msg_type in (Msg.NEW_ORDER, Msg.REPLACE)
        checks_instrument = msg.msg_type in (Msg.NEW_ORDER, Msg.CANCEL, Msg.REPLACE) or (
            msg.msg_type == Msg.MASS_CANCEL and msg.mc_instr_filter)
        if checks_instrument and msg.instrument >= NUM_INSTR:
            return Rsn.BAD_FIELD
        if msg.reserved != 0 or msg.tif == Tif.RSVD:
            return Rsn.BAD_FIELD
        if is_order and msg.ord_type == OrdType.MARKET and msg.post_only:
            return Rsn.BAD_FIELD
        if is_order and msg.quantity == 0:
            return Rsn.ZERO_QTY

        if msg.msg_type == Msg.NEW_ORDER and msg.orig_or_display != 0 and not self.feat_iceberg:
            return Rsn.FEATURE_ABSENT

        if msg.msg_type == Msg.REPLACE:
            return Rsn.NOT_SUPPORTED
        if msg.msg_type == Msg.NEW_ORDER and (msg.ord_type == OrdType.MARKET or msg.tif in (Tif.IOC, Tif.FOK)
                                              or msg.post_only or msg.orig_or_display != 0):
            return Rsn.NOT_SUPPORTED
        return Rsn.NONE

    # Book helpers

    def side_levels(self, instrument, side):
        return self.levels.setdefault((instrument, side), {})

    def level_qty(self, instrument, side, price):
        queue = self.side_levels(instrument, side).get(price)
        return sum(self.orders[h].open for h in queue) if queue else 0

    def best_price(self, instrument, side):
        prices = self.side_levels(instrument, side).keys()
        if not prices:
            return None
        return max(prices) if side == Side.BUY else min(prices)

    def remove_order(self, order):
        queue = self.side_levels(order.instrument, order.side)[order.price]
        queue.remove(order.handle)
        if not queue:
            del self.side_levels(order.instrument, order.side)[order.price]
        del self.orders[order.handle]
        del self.id_map[(order.session, order.clordid)]
        self.free_list.free(order.handle)

    def best_by_brute_force(self, instrument, side):
        candidates = [o for o in self.orders.values() if o.instrument == instrument and o.side == side]
        if not candidates:
            return None
        sign = -1 if side == Side.BUY else 1
        return min(candidates, key=lambda o: (sign * o.price, o.gseq)).handle

    # Entry point

    def process(self, item):
        outcomes = [Outcome(kind=Oc.INPUT, item=item, session=item.port)]
        if item.is_event:
            self.event(item, EventMsg.unpack(item.payload), outcomes)
        else:
            self.message(item, OrderMsg.unpack(item.payload), outcomes)
        for outcome in outcomes:
            outcome.last = 0
        outcomes[-1].last = 1
        self.check_invariants()
        return outcomes

    def message(self, item, msg, outcomes):
        verdict = self.session_verdict(item, msg)
        if verdict != Rsn.NONE:
            self.session_rejects += 1
            outcomes.append(self.reject(item, msg, verdict))
        elif msg.msg_type == Msg.NEW_ORDER:
            self.new_order(item, msg, outcomes)
        elif msg.msg_type == Msg.CANCEL:
            self.cancel(item, msg, outcomes)
        elif msg.msg_type == Msg.MASS_CANCEL:
            self.mass_cancel(item.port, Rsn.MASS_CANCEL, outcomes,
                             instrument=msg.instrument if msg.mc_instr_filter else None,
                             side=msg.side if msg.mc_side_filter else None)
        else:
            raise ModelError(f"message type {msg.msg_type} passed the session stage")

    def reject(self, item, msg, reason):
        return Outcome(kind=Oc.REJECTED, reason=reason, session=item.port, instrument=msg.instrument % NUM_INSTR,
                       side=msg.side, clordid=msg.clordid, price=msg.price, quantity=msg.quantity,
                       open_fields="rejected")

    def entry_check(self, item, msg):
        instr = self.instruments[msg.instrument]
        if self.global_halt or instr.state not in (InstrState.CONTINUOUS, InstrState.PREOPEN,
                                                   InstrState.VOLATILITY):
            return Rsn.INSTR_STATE
        if msg.price & ((1 << instr.tick_shift) - 1):
            return Rsn.TICK
        if instr.static_band != 0 and abs(msg.price - instr.ref_price) > instr.static_band:
            return Rsn.STATIC_BAND
        if instr.max_qty != 0 and msg.quantity > instr.max_qty:
            return Rsn.MAX_QTY
        if not 0 <= msg.price - instr.base < WINDOW_TICKS:
            return Rsn.WINDOW
        if (item.port, msg.clordid) in self.id_map:
            return Rsn.DUPLICATE_ID
        if instr.state in (InstrState.PREOPEN, InstrState.VOLATILITY):
            opposite = Side.SELL if msg.side == Side.BUY else Side.BUY
            best = self.best_price(msg.instrument, opposite)
            if best is not None and (best <= msg.price if msg.side == Side.BUY else best >= msg.price):
                return Rsn.CALL_PHASE
        return Rsn.NONE

    def new_order(self, item, msg, outcomes):
        reason = self.entry_check(item, msg)
        if reason != Rsn.NONE:
            outcomes.append(self.reject(item, msg, reason))
            return

        instr = self.instruments[msg.instrument]
        session = item.port
        handle = self.free_list.head()
        order = Order(handle=handle, session=session, clordid=msg.clordid, instrument=msg.instrument,
                      side=msg.side, price=msg.price, quantity=msg.quantity, gseq=item.gseq, open=msg.quantity)
        self.history.append(order)
        outcomes.append(Outcome(kind=Oc.ACCEPTED, session=session, instrument=msg.instrument, side=msg.side,
                                clordid=msg.clordid, handle_valid=int(handle is not None), handle=handle or 0,
                                price=msg.price, quantity=msg.quantity, leaves=msg.quantity,
                                open_fields="accepted"))

        # Matching
        opposite = Side.SELL if msg.side == Side.BUY else Side.BUY
        band_reference = instr.last_price
        last_fill_price = None
        breached = False
        while order.open > 0 and instr.state == InstrState.CONTINUOUS:
            best = self.best_price(msg.instrument, opposite)
            if best is None or (best > msg.price if msg.side == Side.BUY else best < msg.price):
                break
            if instr.dynamic_band != 0 and abs(best - band_reference) > instr.dynamic_band:
                breached = True
                break
            passive = self.orders[self.side_levels(msg.instrument, opposite)[best][0]]
            check(passive.handle == self.best_by_brute_force(msg.instrument, opposite),
                  f"gseq {item.gseq}: fill against handle {passive.handle} breaks price-time priority")
            quantity = min(order.open, passive.open)
            order.open -= quantity
            order.filled += quantity
            passive.open -= quantity
            passive.filled += quantity
            if passive.open == 0:
                self.remove_order(passive)
            last_fill_price = best
            self.trades.append((item.gseq, order, passive, best, quantity))
            outcomes.append(Outcome(kind=Oc.FILL, session=session, instrument=msg.instrument, side=msg.side,
                                    clordid=msg.clordid, handle_valid=int(handle is not None),
                                    handle=handle or 0, price=best, quantity=quantity, leaves=order.open,
                                    passive_session=passive.session, passive_handle=passive.handle,
                                    passive_leaves=passive.open, md_valid=1, md_side=opposite, md_price=best,
                                    md_qty=self.level_qty(msg.instrument, opposite, best)))
        if last_fill_price is not None:
            instr.last_price = last_fill_price

        # Remainder
        if order.open == 0:
            return
        # The level total is 32 bits, so a remainder that would overflow it cannot rest
        stopped = Rsn.BAND_BREACH if breached else None
        if stopped is None and self.level_qty(msg.instrument, msg.side, msg.price) + order.open > MASK32:
            stopped = Rsn.LEVEL_TOTAL
        if stopped is not None:
            outcomes.append(Outcome(kind=Oc.CANCELLED, reason=stopped, session=session,
                                    instrument=msg.instrument, side=msg.side, clordid=msg.clordid,
                                    handle_valid=int(handle is not None), handle=handle or 0, price=msg.price,
                                    quantity=order.open, leaves=0, open_fields="cancelled_aggressor"))
            order.cancelled += order.open
            order.open = 0
            return
        check(handle is not None, "resting without a handle is not modelled")
        self.free_list.alloc()
        self.orders[handle] = order
        self.id_map[(session, msg.clordid)] = handle
        self.side_levels(msg.instrument, msg.side).setdefault(msg.price, deque()).append(handle)
        outcomes.append(Outcome(kind=Oc.LEVEL, session=session, handle_valid=1, handle=handle,
                                instrument=msg.instrument, side=msg.side, clordid=msg.clordid, price=msg.price,
                                quantity=order.open, md_valid=1, md_side=msg.side, md_price=msg.price,
                                md_qty=self.level_qty(msg.instrument, msg.side, msg.price)))

    def cancel_outcome(self, order, reason, clordid):
        quantity = order.open
        order.cancelled += quantity
        order.open = 0
        self.remove_order(order)
        return Outcome(kind=Oc.CANCELLED, reason=reason, session=order.session, instrument=order.instrument,
                       side=order.side, clordid=clordid, handle_valid=1, handle=order.handle, price=order.price,
                       quantity=quantity, leaves=0, md_valid=1, md_side=order.side, md_price=order.price,
                       md_qty=self.level_qty(order.instrument, order.side, order.price), open_fields="cancelled")

    def cancel(self, item, msg, outcomes):
        handle = self.id_map.get((item.port, msg.orig_or_display))
        if handle is None:
            outcomes.append(self.reject(item, msg, Rsn.UNKNOWN_ORDER))
            return
        order = self.orders[handle]
        outcomes.append(self.cancel_outcome(order, Rsn.USER_CANCEL, order.clordid))

    def mass_cancel(self, session, reason, outcomes, instrument=None, side=None):
        handles = sorted(h for h, o in self.orders.items()
                         if o.session == session and (instrument is None or o.instrument == instrument)
                         and (side is None or o.side == side))
        for handle in handles:
            outcomes.append(self.cancel_outcome(self.orders[handle], reason, 0))
        outcomes.append(Outcome(kind=Oc.MASS_DONE, session=session, quantity=len(handles), open_fields="mass_done"))

    # Events and commands

    def event(self, item, event, outcomes):
        code = event.code
        if code in SESSION_EVENTS:
            self.session_event(item, event, outcomes)
        elif code in INSTR_COMMANDS:
            self.instrument_command(event, outcomes)
        elif code == Ev.JOURNAL_STALL:
            self.global_halt = True
        elif code == Ev.CMD_RESUME_ALL:
            self.global_halt = False
        elif code == Ev.TICK:
            pass
        else:
            raise ModelError(f"event code {code:#x} is not modelled")

    def session_event(self, item, event, outcomes):
        session = item.port
        sess = self.sessions[session]
        code = event.code
        cancel_reason = None
        if code == Ev.PORT_UP:
            sess.enabled = True
            sess.expected = 1
            sess.cfg = SessionCfg.unpack(event.arg & MASK32)
        elif code in (Ev.PORT_DOWN, Ev.PORT_DEAD):
            sess.enabled = False
            if sess.cfg.cancel_on_disconnect:
                cancel_reason = Rsn.DISCONNECT
        elif code == Ev.SLOW_CONSUMER:
            sess.enabled = False
            cancel_reason = Rsn.DISCONNECT
        elif code == Ev.CMD_KILL_SESSION:
            sess.killed = True
            cancel_reason = Rsn.SESSION_KILL
        elif code == Ev.CMD_UNKILL_SESSION:
            sess.killed = False
        if cancel_reason is not None:
            self.mass_cancel(session, cancel_reason, outcomes)
        outcomes.append(Outcome(kind=Oc.SESSION, session=session, item=item, quantity=code, open_fields="session"))

    def instrument_command(self, event, outcomes):
        def bad(reason=Rsn.BAD_COMMAND):
            outcomes.append(Outcome(kind=Oc.REJECTED, reason=reason, session=0,
                                    instrument=event.instrument % NUM_INSTR, open_fields="rejected_event"))

        if event.instrument >= NUM_INSTR:
            return bad()
        instr = self.instruments[event.instrument]
        code = event.code
        arg = event.arg
        if code == Ev.CMD_INSTR_STATE:
            command = arg
            held = (InstrState.PREOPEN, InstrState.CONTINUOUS, InstrState.VOLATILITY)
            if command == StateCmd.CLOSE:
                instr.state = InstrState.CLOSED
            elif command == StateCmd.PREOPEN and instr.state == InstrState.CLOSED:
                instr.state = InstrState.PREOPEN
            elif command == StateCmd.OPEN and instr.state in (InstrState.CLOSED, InstrState.PREOPEN):
                instr.state = InstrState.CONTINUOUS
            elif command == StateCmd.HALT and instr.state in held:
                instr.halted_from = instr.state
                instr.state = InstrState.HALTED
            elif command == StateCmd.RESUME and instr.state == InstrState.HALTED:
                instr.state = instr.halted_from
            else:
                return bad()
        elif code == Ev.CMD_SET_TICK:
            instr.tick_shift = arg & 0x1F
        elif code == Ev.CMD_SET_BANDS:
            instr.static_band = arg & MASK32
            instr.dynamic_band = (arg >> 32) & MASK32
        elif code == Ev.CMD_SET_LIMITS:
            instr.max_qty = arg & MASK32
            instr.iceberg_shift = (arg >> 32) & 0x1F
        elif code == Ev.CMD_SET_REF_PRICE:
            instr.ref_price = instr.last_price = _signed32(arg)
        elif code == Ev.CMD_RECENTER:
            base = _signed32(arg)
            if base % 64 or instr.state not in (InstrState.HALTED, InstrState.PREOPEN, InstrState.CLOSED):
                return bad()
            if any(o.instrument == event.instrument and not 0 <= o.price - base < WINDOW_TICKS
                   for o in self.orders.values()):
                return bad(Rsn.RECENTER_REFUSED)
            instr.base = base
        outcomes.append(Outcome(kind=Oc.STATE, instrument=event.instrument, quantity=instr.state,
                                price=instr.ref_price, open_fields="state"))

    # Invariants

    def check_invariants(self):
        for instrument, instr in enumerate(self.instruments):
            if instr.state != InstrState.CONTINUOUS:
                continue
            bid = self.best_price(instrument, Side.BUY)
            ask = self.best_price(instrument, Side.SELL)
            check(bid is None or ask is None or bid < ask,
                  f"instrument {instrument} crossed in continuous trading: bid {bid} ask {ask}")
        for order in self.history:
            check(order.quantity == order.filled + order.open + order.cancelled,
                  f"order {order.session}/{order.clordid}: quantity {order.quantity} != filled {order.filled}"
                  f" + open {order.open} + cancelled {order.cancelled}")
        for (instrument, side), prices in self.levels.items():
            for price, queue in prices.items():
                check(queue, "empty level kept")
                for handle in queue:
                    order = self.orders[handle]
                    check(order.open > 0 and order.price == price and order.side == side
                          and order.instrument == instrument, f"level entry {handle} inconsistent")
                    check(self.id_map[(order.session, order.clordid)] == handle, f"map entry {handle} missing")
        check(len(self.id_map) == len(self.orders), "order map and store disagree")


@dataclass
class ExpReport:
    session: int
    report: Report
    ignore: frozenset = frozenset()


class Streams:
    """Turns outcomes into journal records, md messages and execution reports."""

    def __init__(self):
        self.journal_seq = 0
        self.md_seq = 0
        self.match_number = 0

    def journal(self, report, ignore=frozenset(), item=None):
        self.journal_seq += 1
        return JournalRecord(report=replace(report, seq=self.journal_seq & MASK32), item=item, ignore=ignore)

    def md(self, mtype, instrument, side, price, quantity, ignore=frozenset()):
        self.md_seq += 1
        msg = MdMsg(seq=self.md_seq & MASK32, mtype=mtype, instrument=instrument, side=side, price=price,
                    quantity=quantity)
        msg.ignore = ignore
        return msg

    def emit(self, outcomes):
        """Returns (journal records, md messages, reports) where reports are (ExpReport, reopen)."""
        journal, md, reports = [], [], []
        for oc in outcomes:
            handle = oc.handle if oc.handle_valid else WIRE_NO_HANDLE
            ignore = OPEN_FIELDS.get(oc.open_fields, frozenset())
            base = Report(reason=oc.reason, instrument=oc.instrument, side=oc.side, session=oc.session,
                          clordid=oc.clordid, handle=handle, price=oc.price, quantity=oc.quantity,
                          leaves=oc.leaves)

            if oc.kind == Oc.INPUT:
                rtype = Rtype.JNL_INPUT_EVENT if oc.item.is_event else Rtype.JNL_INPUT_MSG
                journal.append(self.journal(Report(rtype=rtype, session=oc.item.port), item=oc.item))

            elif oc.kind == Oc.FILL:
                self.match_number += 1
                passive_side = Side.SELL if oc.side == Side.BUY else Side.BUY
                journal.append(self.journal(replace(base, rtype=Rtype.JNL_TRADE, aggressor=1,
                                                    handle=oc.passive_handle, other_session=oc.passive_session,
                                                    match_or_leaves2=oc.passive_leaves), OPEN_FIELDS["trade"]))
                if oc.passive_session == oc.session:
                    reports.append((ExpReport(oc.session, replace(
                        base, rtype=Rtype.FILL_SELF, handle=oc.passive_handle, other_session=oc.session,
                        match_or_leaves2=oc.passive_leaves), OPEN_FIELDS["fill_self"]), False))
                else:
                    reports.append((ExpReport(oc.session, replace(
                        base, rtype=Rtype.FILL, aggressor=1, match_or_leaves2=self.match_number & MASK32),
                        OPEN_FIELDS["fill"]), False))
                    reports.append((ExpReport(oc.passive_session, replace(
                        base, rtype=Rtype.FILL, aggressor=0, session=oc.passive_session, side=passive_side,
                        clordid=0, handle=oc.passive_handle, leaves=oc.passive_leaves,
                        match_or_leaves2=self.match_number & MASK32), OPEN_FIELDS["fill"]), False))
                md.append(self.md(Md.TRADE, oc.instrument, oc.side, oc.price, oc.quantity))

            elif oc.kind == Oc.STATE:
                journal.append(self.journal(replace(base, rtype=Rtype.JNL_STATE), ignore))
                md.append(self.md(Md.STATE, oc.instrument, 0, oc.price, oc.quantity, OPEN_FIELDS["md_state"]))

            elif oc.kind in (Oc.ACCEPTED, Oc.REJECTED, Oc.CANCELLED, Oc.MASS_DONE, Oc.SESSION):
                rtype = {Oc.ACCEPTED: Rtype.ACCEPTED, Oc.REJECTED: Rtype.REJECTED, Oc.CANCELLED: Rtype.CANCELLED,
                         Oc.MASS_DONE: Rtype.MASS_DONE, Oc.SESSION: Rtype.SESSION}[oc.kind]
                record = replace(base, rtype=rtype)
                journal.append(self.journal(record, ignore))
                if oc.open_fields != "rejected_event":
                    reopen = oc.kind == Oc.SESSION and oc.item.message().code == Ev.PORT_UP
                    reports.append((ExpReport(oc.session, record, ignore), reopen))

            elif oc.kind != Oc.LEVEL:
                raise ModelError(f"outcome kind {oc.kind} is not modelled")

            if oc.md_valid:
                md.append(self.md(Md.LEVEL, oc.instrument, oc.md_side, oc.md_price, oc.md_qty))
        return journal, md, reports


class Egress:
    """Expected report stream of every session, split into epochs at each port-up reopen."""

    def __init__(self):
        self.epochs = [[[]] for _ in range(NUM_PORTS)]

    def push(self, expected, reopen):
        epochs = self.epochs[expected.session]
        if reopen:
            epochs.append([])
        epochs[-1].append(expected)


class Model:
    """Book, streams and egress together, fed with sequenced items in release order."""

    def __init__(self, **features):
        self.book = Book(**features)
        self.streams = Streams()
        self.egress = Egress()
        self.journal = []
        self.md = []
        self.outcomes = []

    def step(self, item):
        outcomes = self.book.process(item)
        journal, md, reports = self.streams.emit(outcomes)
        for expected, reopen in reports:
            self.egress.push(expected, reopen)
        self.outcomes.append(outcomes)
        self.journal.extend(journal)
        self.md.extend(md)
        return outcomes, journal, md, reports

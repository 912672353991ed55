"""Checks on output streams that need no model: invariants and stream comparison."""

from dataclasses import dataclass, field

from .codes import MASK32, WIRE_NO_HANDLE, Ev, InstrState, Msg, OrdType, Rsn, Rtype, Side
from .layouts import Report

# Reasons that a trade record can carry for the aggressor's remainder. A rest refusal (MAP_FULL, LEVEL_FULL,
# LEVEL_TOTAL) is decided after the last trade record has gone and keeps its own record.
REMAINDER_REASONS = frozenset({Rsn.IOC_REMAINDER, Rsn.MARKET_REMAINDER, Rsn.STORE_FULL, Rsn.STP, Rsn.BAND_BREACH})


@dataclass
class TrackedOrder:
    session: int
    clordid: int
    instrument: int
    side: int
    price: int
    quantity: int
    priority: int
    handle: int = None
    open: int = 0
    filled: int = 0
    cancelled: int = 0
    replaced: int = 0
    terminals: int = 0
    market: bool = False
    display: int = 0
    displayed: int = 0

    def show(self):
        self.displayed = min(self.display, self.open) if self.display else self.open


@dataclass
class JournalInvariants:
    """Follows a journal and checks the book invariants from it alone."""

    errors: list = field(default_factory=list)
    next_seq: int = 1
    next_gseq: int = 1
    resting: dict = field(default_factory=dict)  # handle -> TrackedOrder
    orders: list = field(default_factory=list)
    states: dict = field(default_factory=dict)
    current: object = None
    current_msg: object = None
    responses: int = 0
    aggressor: object = None
    priority: int = 0

    def fail(self, text):
        if len(self.errors) < 50:
            self.errors.append(text)

    def next_priority(self):
        self.priority += 1
        return self.priority

    def feed(self, record):
        rep = record.report
        if rep.seq != self.next_seq & MASK32:
            self.fail(f"journal seq {rep.seq}, expected {self.next_seq}")
        self.next_seq = rep.seq + 1
        if record.is_input:
            self.finish_item()
            item = record.item
            if item.gseq != self.next_gseq:
                self.fail(f"gseq {item.gseq}, expected {self.next_gseq}")
            self.next_gseq = item.gseq + 1
            self.current = item
            self.current_msg = item.message()
            self.responses = 0
            self.aggressor = None
            return
        if self.current is None:
            self.fail(f"journal record {rep.seq} before any input record")
            return
        self.outcome(rep)

    def outcome(self, rep):
        gseq = self.current.gseq
        msg = self.current_msg
        if rep.rtype == Rtype.ACCEPTED:
            self.responses += 1
            order = TrackedOrder(session=rep.session, clordid=rep.clordid, instrument=rep.instrument,
                                 side=rep.side, price=rep.price, quantity=rep.quantity, priority=0,
                                 handle=None if rep.handle == WIRE_NO_HANDLE else rep.handle, open=rep.quantity,
                                 market=msg.ord_type == OrdType.MARKET, display=msg.orig_or_display)
            self.orders.append(order)
            self.aggressor = order
        elif rep.rtype == Rtype.REPLACED:
            self.responses += 1
            self.replaced(rep)
        elif rep.rtype == Rtype.REJECTED:
            self.responses += 1
        elif rep.rtype == Rtype.MASS_DONE:
            if not self.current.is_event:
                self.responses += 1
        elif rep.rtype == Rtype.JNL_TRADE:
            self.trade(rep)
        elif rep.rtype == Rtype.CANCELLED:
            if rep.reason == Rsn.USER_CANCEL:
                self.responses += 1
            order = self.resting.pop(rep.handle, None)
            if order is None:
                order = self.aggressor
                if order is None or order.open == 0:
                    self.fail(f"gseq {gseq}: cancel ({rep.reason}) of handle {rep.handle}, which is neither "
                              f"resting nor the open aggressor")
                    return
            if rep.quantity != order.open:
                self.fail(f"gseq {gseq}: cancel of {rep.quantity} but {order.open} open")
            order.cancelled += order.open
            order.open = 0
            order.terminals += 1

    def replaced(self, rep):
        gseq = self.current.gseq
        old = self.resting.pop(rep.handle, None)
        if old is None:
            self.fail(f"gseq {gseq}: replace of handle {rep.handle}, which is not resting")
            return
        order = TrackedOrder(session=rep.session, clordid=rep.clordid, instrument=rep.instrument, side=rep.side,
                             price=rep.price, quantity=rep.quantity, priority=old.priority, handle=rep.handle,
                             open=rep.quantity, display=old.display)
        keep_place = rep.price == old.price and rep.quantity < old.open
        old.replaced += old.open
        old.open = 0
        self.orders.append(order)
        if keep_place:
            order.displayed = min(old.displayed, order.open) if order.display else order.open
            self.resting[rep.handle] = order
        else:
            self.aggressor = order

    def best(self, instrument, side):
        candidates = [o for o in self.resting.values() if o.instrument == instrument and o.side == side]
        if not candidates:
            return None
        sign = -1 if side == Side.BUY else 1
        return min(candidates, key=lambda o: (sign * o.price, o.priority))

    def trade(self, rep):
        gseq = self.current.gseq
        passive = self.resting.get(rep.handle)
        auction = not rep.aggressor
        aggressor = self.best(rep.instrument, Side.BUY) if auction else self.aggressor
        if aggressor is None or passive is None:
            self.fail(f"gseq {gseq}: trade without an aggressor or resting passive {rep.handle}")
            return
        if (passive.session, passive.instrument) != (rep.other_session, rep.instrument) or passive.side == rep.side:
            self.fail(f"gseq {gseq}: trade sides disagree with the resting order {rep.handle}")
        if self.best(rep.instrument, passive.side) is not passive:
            self.fail(f"gseq {gseq}: fill against handle {rep.handle} but another order has priority")
        if auction:
            if rep.clordid != aggressor.handle or aggressor.session != rep.session:
                self.fail(f"gseq {gseq}: uncross trade does not name the best bid")
            if rep.price > aggressor.price or rep.price < passive.price:
                self.fail(f"gseq {gseq}: uncross at {rep.price} outside bid {aggressor.price} ask {passive.price}")
        else:
            if rep.price != passive.price:
                self.fail(f"gseq {gseq}: fill price {rep.price} is not the passive price {passive.price}")
            if not (aggressor.market or (rep.price <= aggressor.price if aggressor.side == Side.BUY
                                         else rep.price >= aggressor.price)):
                self.fail(f"gseq {gseq}: fill at {rep.price} does not cross the limit {aggressor.price}")
        resting = (passive, aggressor) if auction else (passive,)
        for order, leaves, name in ((aggressor, rep.leaves, "aggressor"), (passive, rep.match_or_leaves2, "passive")):
            if order in resting and rep.quantity > order.displayed:
                self.fail(f"gseq {gseq}: fill of {rep.quantity} above the {order.displayed} displayed by {name}")
            order.open -= rep.quantity
            order.filled += rep.quantity
            if order.open != leaves:
                self.fail(f"gseq {gseq}: {name} leaves {leaves}, expected {order.open}")
            if order.open == 0:
                order.terminals += 1
            if order in resting:
                order.displayed -= rep.quantity
                if order.open <= 0:
                    del self.resting[order.handle]
                elif order.displayed <= 0:
                    order.show()
                    order.priority = self.next_priority()
        if rep.reason:
            self.compacted_cancel(rep, aggressor, auction)

    def compacted_cancel(self, rep, aggressor, auction):
        """A trade record with a reason also stands for the cancel of the aggressor's remainder."""
        gseq = self.current.gseq
        if auction or rep.reason not in REMAINDER_REASONS:
            self.fail(f"gseq {gseq}: trade record with reason {rep.reason}"
                      f"{' in an uncross' if auction else ''}")
            return
        if aggressor.open == 0:
            self.fail(f"gseq {gseq}: trade record cancels the remainder of a filled aggressor")
            return
        aggressor.cancelled += aggressor.open
        aggressor.open = 0
        aggressor.terminals += 1

    def finish_item(self):
        if self.current is None:
            return
        gseq = self.current.gseq
        if not self.current.is_event:
            if self.responses != 1:
                self.fail(f"gseq {gseq}: {self.responses} responses to one message")
        order = self.aggressor
        if order is not None and order.open > 0:
            if order.handle is None or order.handle in self.resting:
                self.fail(f"gseq {gseq}: remainder rests under handle {order.handle}, which is taken")
            else:
                order.show()
                order.priority = self.next_priority()
                self.resting[order.handle] = order
        self.check_book()
        self.current = None

    def state(self, rep):
        self.states[rep.instrument] = rep.quantity

    def check_book(self):
        for instrument, state in self.states.items():
            if state != InstrState.CONTINUOUS:
                continue
            bids = [o.price for o in self.resting.values() if o.instrument == instrument and o.side == Side.BUY]
            asks = [o.price for o in self.resting.values() if o.instrument == instrument and o.side == Side.SELL]
            if bids and asks and max(bids) >= min(asks):
                self.fail(f"instrument {instrument} crossed after gseq {self.current.gseq}")

    def finish(self):
        self.finish_item()
        for order in self.orders:
            if order.quantity != order.filled + order.open + order.cancelled + order.replaced:
                self.fail(f"order {order.session}/{order.clordid}: quantity does not add up")
            expected_terminals = 0 if order.open or order.replaced else 1
            if order.terminals != expected_terminals:
                self.fail(f"order {order.session}/{order.clordid}: {order.terminals} terminal reports")
        return self.errors


def expand_compacted(reports):
    """The outcome records of one item, with the cancel that a trade record carries written out after it."""
    expanded = []
    response = None
    for report in reports:
        expanded.append(report)
        if report.rtype in (Rtype.ACCEPTED, Rtype.REPLACED):
            response = report
        if report.rtype == Rtype.JNL_TRADE and report.reason and report.aggressor:
            expanded.append(Report(seq=report.seq, rtype=Rtype.CANCELLED, reason=report.reason,
                                   instrument=report.instrument, side=report.side, session=report.session,
                                   clordid=report.clordid,
                                   handle=response.handle if response else WIRE_NO_HANDLE,
                                   price=response.price if response else 0, quantity=report.leaves))
    return expanded


def check_journal(records):
    checker = JournalInvariants()
    for record in records:
        if record.report.rtype == Rtype.JNL_STATE:
            checker.state(record.report)
        checker.feed(record)
    return checker.finish()


def compare_record(expected, seen, ignore):
    """Field differences between an expected and a seen record, skipping open fields."""
    return expected.diff(seen, ignore=ignore)


@dataclass
class EgressResult:
    errors: list
    undelivered: int
    disconnects: int


def compare_egress(session, seen, epochs, allow_loss):
    """Compare one session's received reports with the model's epochs.

    Every epoch after the first starts with the port-up RPT_SESSION numbered 1.
    Within an epoch we expect the model's reports numbered from 1, possibly cut
    short by a RPT_DISCONNECTED or by the flush of the next reopen when
    allow_loss is set. A RPT_DISCONNECTED stands in for the slow-consumer
    session report, so the epoch must hold one at or after its place.
    """
    errors = []
    segments = [[]]
    for rep in seen:
        if rep.rtype == Rtype.SESSION and rep.seq == 1 and rep.quantity == Ev.PORT_UP:
            segments.append([])
        segments[-1].append(rep)
    if len(segments) != len(epochs):
        errors.append(f"session {session}: {len(segments) - 1} port-up epochs seen, {len(epochs) - 1} expected")
    undelivered = 0
    disconnects = 0
    for number, (segment, epoch) in enumerate(zip(segments, epochs)):
        delivered = 0
        for index, rep in enumerate(segment):
            if rep.rtype == Rtype.DISCONNECTED:
                disconnects += 1
                want = Report(seq=index + 1, rtype=Rtype.DISCONNECTED, reason=Rsn.DISCONNECT, session=session,
                              handle=WIRE_NO_HANDLE)
                if rep != want:
                    errors.append(f"session {session} epoch {number}: bad disconnect record {rep}, differing "
                                  f"{want.diff(rep)}")
                if index != len(segment) - 1:
                    errors.append(f"session {session} epoch {number}: reports after the disconnect")
                if not any(e.report.rtype == Rtype.SESSION and e.report.quantity == Ev.SLOW_CONSUMER
                           for e in epoch[index:]):
                    errors.append(f"session {session} epoch {number}: disconnect at report {index + 1} with no "
                                  f"slow-consumer event from there on")
                break
            if index >= len(epoch):
                errors.append(f"session {session} epoch {number}: unexpected report {rep}")
                break
            expected = epoch[index]
            diff = expected.report.diff(rep, ignore=expected.ignore | {"seq"})
            if rep.seq != index + 1:
                diff.append(("seq", index + 1, rep.seq))
            if diff:
                errors.append(f"session {session} epoch {number} report {index + 1}: "
                              f"expected {expected.report} seen {rep} differing {diff}")
                break
            delivered += 1
        else:
            if delivered < len(epoch) and not allow_loss:
                errors.append(f"session {session} epoch {number}: {len(epoch) - delivered} reports missing, "
                              f"first {epoch[delivered].report}")
        undelivered += len(epoch) - delivered
    return EgressResult(errors, undelivered, disconnects)

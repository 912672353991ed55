"""Transaction-level model of Arberth-ME from the sequenced stream to the three output streams."""

from collections import deque
from dataclasses import dataclass, field, replace

from .codes import (MASK32, NUM_INSTR, NUM_ORDERS, NUM_PORTS, WINDOW_TICKS, WIRE_NO_HANDLE, Ev, InstrState, Md, Msg, Oc,
                    OrdType, Rsn, Rtype, Side, StateCmd, Stp, Tif)
from .layouts import EventMsg, JournalRecord, MdMsg, OrderMsg, Report, SeqItem, SessionCfg
from .structures import NUM_LEVELS, FreeList, LevelDirectory, LevelPool, OrderMap, level_key, map_key

__all__ = ["Book", "FreeList", "Model", "ModelError", "Outcome", "features_value", "tick_interval"]

TICK_FLOOR = 1024


def uncross_choice(bids, asks, reference):
    """Uncross price and volume of crossed level totals (price to total per side), by volume, surplus, market
    pressure, distance to the reference price and then the higher price."""
    low, high = min(asks), max(bids)
    candidates = sorted(p for p in set(bids) | set(asks) if low <= p <= high)
    table = []
    for price in candidates:
        buy = sum(q for p, q in bids.items() if p >= price)
        sell = sum(q for p, q in asks.items() if p <= price)
        table.append((price, buy, sell, min(buy, sell), abs(buy - sell)))
    volume = max(row[3] for row in table)
    table = [row for row in table if row[3] == volume]
    surplus = min(row[4] for row in table)
    table = [row for row in table if row[4] == surplus]
    if all(row[1] > row[2] for row in table):
        table = [max(table)]
    elif all(row[1] < row[2] for row in table):
        table = [min(table)]
    distance = min(abs(row[0] - reference) for row in table)
    table = [row for row in table if abs(row[0] - reference) == distance]
    return max(table)[0], volume


class ModelError(AssertionError):
    pass


def check(condition, text):
    if not condition:
        raise ModelError(text)


def features_value(auction=True, iceberg=True, stp=True, snapshot=True):
    return int(auction) | int(iceberg) << 1 | int(stp) << 2 | int(snapshot) << 3


def tick_interval(register):
    """Interval the timer uses for a TICK_INTERVAL value, 0 when stopped."""
    return max(register, TICK_FLOOR) if register else 0


def tick_stamps(register, before, after):
    """Stamps of the ticks raised while time moves from before to after."""
    interval = tick_interval(register)
    if not interval:
        return []
    return list(range((before // interval + 1) * interval, after + 1, interval))


# Report fields that the specification leaves open, per record kind. These are
# not compared; the testbench prints what the design puts there.
OPEN_FIELDS = {
    "accepted": frozenset({"match_or_leaves2", "aggressor", "other_session"}),
    "replaced": frozenset({"match_or_leaves2", "aggressor", "other_session"}),
    "rejected": frozenset({"leaves", "match_or_leaves2", "aggressor", "other_session"}),
    "rejected_command": frozenset(),
    "cancelled": frozenset({"match_or_leaves2", "aggressor", "other_session"}),
    "mass_done": frozenset({"price", "leaves", "match_or_leaves2", "aggressor", "other_session"}),
    "session": frozenset({"instrument", "side", "clordid", "handle", "price", "leaves", "match_or_leaves2",
                          "aggressor", "other_session"}),
    "fill": frozenset({"reason"}),
    "fill_self": frozenset({"reason"}),
    "trade": frozenset(),
    "state": frozenset({"session", "reason", "side", "clordid", "leaves", "match_or_leaves2", "aggressor",
                        "other_session"}),
}

SESSION_EVENTS = (Ev.PORT_UP, Ev.PORT_DOWN, Ev.PORT_DEAD, Ev.SLOW_CONSUMER, Ev.CMD_KILL_SESSION,
                  Ev.CMD_UNKILL_SESSION)
INSTR_COMMANDS = (Ev.CMD_INSTR_STATE, Ev.CMD_SET_TICK, Ev.CMD_SET_BANDS, Ev.CMD_SET_LIMITS,
                  Ev.CMD_SET_REF_PRICE, Ev.CMD_RECENTER, Ev.CMD_KILL_INSTR)
CALL_PHASES = (InstrState.PREOPEN, InstrState.VOLATILITY)
TAKES_ORDERS = (InstrState.PREOPEN, InstrState.CONTINUOUS, InstrState.VOLATILITY)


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
    auction: bool = False
    remainder: bool = False
    md_list: list = field(default_factory=list)  # (mtype, side, price, quantity) for md-only kinds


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
    replaced: int = 0
    ord_type: int = OrdType.LIMIT
    tif: int = Tif.DAY
    post_only: int = 0
    display: int = 0
    extension: int = None
    displayed: int = 0
    priority: int = 0
    history_index: int = 0

    @property
    def iceberg(self):
        return self.display != 0

    @property
    def market(self):
        return self.ord_type == OrdType.MARKET

    @property
    def hidden(self):
        return self.open - self.displayed

    @property
    def report_price(self):
        return 0 if self.market else self.price


@dataclass
class Level:
    level_id: int
    queue: deque = field(default_factory=deque)
    total: int = 0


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
    vi_ticks: int = 0
    vi_count: int = 0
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


def _signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def opposite(side):
    return Side.SELL if side == Side.BUY else Side.BUY


def crosses(side, limit, price, market=False):
    """Whether an order of this side and limit crosses a level at price."""
    if market:
        return True
    return price <= limit if side == Side.BUY else price >= limit


class Book:
    """Session stage and book engine, one sequenced item at a time."""

    def __init__(self, feat_iceberg=True, feat_auction=True, feat_stp=True, feat_snapshot=True,
                 order_capacity=NUM_ORDERS, level_capacity=NUM_LEVELS):
        self.feat_iceberg = feat_iceberg
        self.feat_auction = feat_auction
        self.feat_stp = feat_stp
        self.feat_snapshot = feat_snapshot
        self.snapshot_next = 0
        self.sessions = [Session() for _ in range(NUM_PORTS)]
        self.instruments = [Instrument() for _ in range(NUM_INSTR)]
        self.global_halt = False
        self.free_list = FreeList(order_capacity)
        self.order_map = OrderMap()
        self.directory = LevelDirectory()
        self.pool = LevelPool(level_capacity)
        self.orders = {}  # main handle -> resting Order
        self.id_map = {}  # (session, clordid) -> main handle
        self.levels = {}  # (instrument, side) -> {price: Level}
        self.history = []  # every accepted Order, for the accounting check
        self.session_rejects = 0
        self.trades = []
        self.priority = 0
        self.steps = 0

    @property
    def features(self):
        return features_value(self.feat_auction, self.feat_iceberg, self.feat_stp, self.feat_snapshot)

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

        new = msg.msg_type == Msg.NEW_ORDER
        replacing = msg.msg_type == Msg.REPLACE
        market = msg.ord_type == OrdType.MARKET
        checks_instrument = msg.msg_type in (Msg.NEW_ORDER, Msg.CANCEL, Msg.REPLACE) or (
            msg.msg_type == Msg.MASS_CANCEL and msg.mc_instr_filter)
        if checks_instrument and msg.instrument >= NUM_INSTR:
            return Rsn.BAD_FIELD
        if msg.reserved != 0 or msg.tif == Tif.RSVD:
            return Rsn.BAD_FIELD
        if new and market and msg.post_only:
            return Rsn.BAD_FIELD
        if new and msg.post_only and msg.tif in (Tif.IOC, Tif.FOK):
            return Rsn.BAD_FIELD
        if new and msg.orig_or_display != 0 and (market or msg.tif != Tif.DAY):
            return Rsn.BAD_FIELD
        if replacing and (market or msg.tif != Tif.DAY or msg.post_only):
            return Rsn.BAD_FIELD
        if (new or replacing) and msg.quantity == 0:
            return Rsn.ZERO_QTY

        if new and msg.orig_or_display != 0 and not self.feat_iceberg:
            return Rsn.FEATURE_ABSENT
        return Rsn.NONE

    # Levels and orders

    def side_levels(self, instrument, side):
        return self.levels.setdefault((instrument, side), {})

    def level(self, instrument, side, price):
        return self.side_levels(instrument, side).get(price)

    def displayed_qty(self, instrument, side, price):
        level = self.level(instrument, side, price)
        return sum(self.orders[h].displayed for h in level.queue) if level else 0


    def best_price(self, instrument, side):
        prices = self.side_levels(instrument, side).keys()
        if not prices:
            return None
        return max(prices) if side == Side.BUY else min(prices)

    def prices_best_first(self, instrument, side):
        return sorted(self.side_levels(instrument, side), reverse=side == Side.BUY)

    def crossed(self, instrument):
        bid = self.best_price(instrument, Side.BUY)
        ask = self.best_price(instrument, Side.SELL)
        return bid is not None and ask is not None and bid >= ask

    def would_cross(self, instrument, side, price, market=False):
        best = self.best_price(instrument, opposite(side))
        return best is not None and crosses(side, price, best, market)

    def level_outcome(self, instrument, side, price):
        quantity = self.displayed_qty(instrument, side, price)
        return Outcome(kind=Oc.LEVEL, instrument=instrument, side=side, price=price, quantity=quantity,
                       md_valid=1, md_side=side, md_price=price, md_qty=quantity)

    def next_priority(self):
        self.priority += 1
        return self.priority

    def best_by_brute_force(self, instrument, side):
        candidates = [o for o in self.orders.values() if o.instrument == instrument and o.side == side]
        if not candidates:
            return None
        sign = -1 if side == Side.BUY else 1
        return min(candidates, key=lambda o: (sign * o.price, o.priority)).handle

    def rest_verdict(self, order):
        """Reason the order cannot rest, checked in the specified order, or None."""
        if order.handle is None:
            return Rsn.STORE_FULL
        if not self.order_map.can_insert(map_key(order.session, order.clordid)):
            return Rsn.MAP_FULL
        level = self.level(order.instrument, order.side, order.price)
        if level is None:
            key = level_key(order.instrument, order.side, order.price)
            if self.pool.ids.head() is None or not self.directory.can_insert(key):
                return Rsn.LEVEL_FULL
            total = 0
        else:
            total = level.total
        if total + order.open > MASK32:
            return Rsn.LEVEL_TOTAL
        return None

    def place(self, order):
        """Puts an order at the tail of its level. Handles and map entry must be in place already."""
        levels = self.side_levels(order.instrument, order.side)
        level = levels.get(order.price)
        if level is None:
            level_id = self.pool.alloc()
            check(self.directory.insert(level_key(order.instrument, order.side, order.price)), "directory full")
            level = levels[order.price] = Level(level_id)
        level.queue.append(order.handle)
        level.total += order.open
        order.displayed = min(order.display, order.open) if order.iceberg else order.open
        order.priority = self.next_priority()

    def unlink(self, order):
        levels = self.side_levels(order.instrument, order.side)
        level = levels[order.price]
        level.queue.remove(order.handle)
        level.total -= order.open
        if not level.queue:
            check(level.total == 0, f"level {order.instrument}/{order.side}/{order.price} empty with a total")
            del levels[order.price]
            self.directory.remove(level_key(order.instrument, order.side, order.price))
            self.pool.free(level.level_id)

    def map_insert(self, order):
        key = (order.session, order.clordid)
        check(self.order_map.insert(map_key(*key)), "map insert after a passed check")
        self.id_map[key] = order.handle

    def map_remove(self, order):
        key = (order.session, order.clordid)
        del self.id_map[key]
        self.order_map.remove(map_key(*key))

    def free_handles(self, order):
        self.free_list.free(order.handle)
        if order.extension is not None:
            self.free_list.free(order.extension)

    def retire(self, order):
        """Takes a resting order out of the book and frees its map entry and handles."""
        self.unlink(order)
        del self.orders[order.handle]
        self.map_remove(order)
        self.free_handles(order)

    def cancel_resting(self, order, reason, clordid):
        quantity = order.open
        self.retire(order)
        order.cancelled += quantity
        order.open = 0
        order.displayed = 0
        return Outcome(kind=Oc.CANCELLED, reason=reason, session=order.session, instrument=order.instrument,
                       side=order.side, clordid=clordid, handle_valid=1, handle=order.handle, price=order.price,
                       quantity=quantity, leaves=0, md_valid=1, md_side=order.side, md_price=order.price,
                       md_qty=self.displayed_qty(order.instrument, order.side, order.price),
                       open_fields="cancelled")


    def cancel_remainder(self, order, reason):
        quantity = order.open
        order.cancelled += quantity
        order.open = 0
        return Outcome(kind=Oc.CANCELLED, reason=reason, session=order.session, instrument=order.instrument,
                       side=order.side, clordid=order.clordid, handle_valid=int(order.handle is not None),
                       handle=order.handle or 0, price=order.report_price, quantity=quantity, leaves=0,
                       open_fields="cancelled", remainder=True)

    def take_fill(self, passive, quantity):
        """Fills a resting order and refreshes or retires it."""
        level = self.level(passive.instrument, passive.side, passive.price)
        passive.open -= quantity
        passive.filled += quantity
        passive.displayed -= quantity
        level.total -= quantity
        if passive.open == 0:
            self.retire(passive)
        elif passive.displayed == 0:
            passive.displayed = min(passive.display, passive.open)
            level.queue.remove(passive.handle)
            level.queue.append(passive.handle)
            passive.priority = self.next_priority()

    def stp_match(self, aggressor, passive):
        if not self.feat_stp:
            return False
        group = self.sessions[aggressor.session].cfg.stp_group
        return group != 0 and self.sessions[passive.session].cfg.stp_group == group

    def stp_action(self, session):
        action = self.sessions[session].cfg.stp_action
        return Stp.CANCEL_AGGRESSOR if action == Stp.RSVD else action

    # Entry point

    def process(self, item):
        first_order = len(self.history)
        first_trade = len(self.trades)
        outcomes = [Outcome(kind=Oc.INPUT, item=item, session=item.port)]
        if item.is_event:
            self.event(item, EventMsg.unpack(item.payload), outcomes)
            request = True
        else:
            request = self.message(item, OrderMsg.unpack(item.payload), outcomes)
        if request:
            self.order_map.relocate(2)
        for outcome in outcomes:
            outcome.last = 0
        outcomes[-1].last = 1
        self.check_invariants(first_order, first_trade)
        return outcomes

    def message(self, item, msg, outcomes):
        """Runs one message and returns whether it reached the book engine."""
        verdict = self.session_verdict(item, msg)
        if verdict != Rsn.NONE:
            self.session_rejects += 1
            outcomes.append(self.reject(item, msg, verdict))
            return False
        if msg.msg_type == Msg.NEW_ORDER:
            self.new_order(item, msg, outcomes)
        elif msg.msg_type == Msg.CANCEL:
            self.cancel(item, msg, outcomes)
        elif msg.msg_type == Msg.REPLACE:
            self.cancel_replace(item, msg, outcomes)
        elif msg.msg_type == Msg.MASS_CANCEL:
            self.mass_cancel(item.port, Rsn.MASS_CANCEL, outcomes,
                             instrument=msg.instrument if msg.mc_instr_filter else None,
                             side=msg.side if msg.mc_side_filter else None, request=msg)
        else:
            raise ModelError(f"message type {msg.msg_type} passed the session stage")
        return True

    def reject(self, item, msg, reason):
        return Outcome(kind=Oc.REJECTED, reason=reason, session=item.port, instrument=msg.instrument,
                       side=msg.side, clordid=msg.clordid, price=msg.price,
                       quantity=msg.quantity, open_fields="rejected")

    def takes_orders(self, instr):
        if self.global_halt or instr.state not in TAKES_ORDERS:
            return False
        return self.feat_auction or instr.state != InstrState.VOLATILITY

    def price_checks(self, instr, price, quantity, market=False):
        if not market and price & ((1 << instr.tick_shift) - 1):
            return Rsn.TICK
        if not market and instr.static_band != 0 and abs(price - instr.ref_price) > instr.static_band:
            return Rsn.STATIC_BAND
        if instr.max_qty != 0 and quantity > instr.max_qty:
            return Rsn.MAX_QTY
        if not market and not 0 <= price - instr.base < WINDOW_TICKS:
            return Rsn.WINDOW
        return Rsn.NONE

    def entry_check(self, item, msg):
        instr = self.instruments[msg.instrument]
        market = msg.ord_type == OrdType.MARKET
        if not self.takes_orders(instr):
            return Rsn.INSTR_STATE
        reason = self.price_checks(instr, msg.price, msg.quantity, market)
        if reason != Rsn.NONE:
            return reason
        if msg.orig_or_display and msg.quantity > msg.orig_or_display << min(instr.iceberg_shift, 8):
            return Rsn.ICEBERG_PEAK
        if (item.port, msg.clordid) in self.id_map:
            return Rsn.DUPLICATE_ID
        if instr.state in CALL_PHASES:
            if market or msg.tif != Tif.DAY:
                return Rsn.CALL_PHASE
            if not self.feat_auction and self.would_cross(msg.instrument, msg.side, msg.price):
                return Rsn.CALL_PHASE
        elif msg.post_only and self.would_cross(msg.instrument, msg.side, msg.price):
            return Rsn.POST_ONLY_CROSS
        return Rsn.NONE

    # New orders

    def new_order(self, item, msg, outcomes):
        reason = self.entry_check(item, msg)
        if reason != Rsn.NONE:
            outcomes.append(self.reject(item, msg, reason))
            return

        market = msg.ord_type == OrdType.MARKET
        order = Order(handle=None, session=item.port, clordid=msg.clordid, instrument=msg.instrument,
                      side=msg.side, price=0 if market else msg.price, quantity=msg.quantity, gseq=item.gseq,
                      open=msg.quantity, ord_type=msg.ord_type, tif=msg.tif, post_only=msg.post_only,
                      display=msg.orig_or_display, history_index=len(self.history))
        if not market and msg.tif == Tif.DAY:
            handles = self.free_list.peek(2 if order.iceberg else 1)
            if handles:
                order.handle = handles[0]
                order.extension = handles[1] if order.iceberg else None
        self.history.append(order)
        outcomes.append(Outcome(kind=Oc.ACCEPTED, session=order.session, instrument=order.instrument,
                                side=order.side, clordid=order.clordid, handle_valid=int(order.handle is not None),
                                handle=order.handle or 0, price=order.report_price, quantity=order.quantity,
                                leaves=order.quantity, open_fields="accepted"))

        if msg.tif == Tif.FOK and self.fok_count(order) < order.quantity:
            outcomes.append(self.cancel_remainder(order, Rsn.FOK_KILL))
            return
        self.run_aggressor(order, outcomes, new=True)

    def within_band(self, instr, reference, price):
        return instr.dynamic_band == 0 or abs(price - reference) <= instr.dynamic_band

    def fok_count(self, order):
        """Read-only pass: what matching would fill, up to the order's quantity."""
        instr = self.instruments[order.instrument]
        reference = instr.last_price
        other = opposite(order.side)
        grouped = self.feat_stp and self.sessions[order.session].cfg.stp_group != 0
        count = 0
        for price in self.prices_best_first(order.instrument, other):
            if not crosses(order.side, order.price, price, order.market):
                break
            if not self.within_band(instr, reference, price):
                break
            level = self.level(order.instrument, other, price)
            if not grouped:
                count += level.total
            else:
                queue = deque([self.orders[h].handle, self.orders[h].displayed, self.orders[h].open]
                              for h in level.queue)
                while queue and count < order.quantity:
                    entry = queue.popleft()
                    handle, displayed, open_qty = entry
                    if self.stp_match(order, self.orders[handle]):
                        if self.stp_action(order.session) != Stp.CANCEL_RESTING:
                            return count
                        continue
                    quantity = min(order.quantity - count, displayed)
                    count += quantity
                    displayed -= quantity
                    open_qty -= quantity
                    if open_qty and not displayed:
                        queue.append([handle, min(self.orders[handle].display, open_qty), open_qty])
                    elif open_qty:
                        queue.appendleft([handle, displayed, open_qty])
            if count >= order.quantity:
                break
        return count

    def run_aggressor(self, order, outcomes, new):
        """Matching and remainder of an accepted order or of a replace that lost its place."""
        instr = self.instruments[order.instrument]
        reference = instr.last_price
        other = opposite(order.side)
        last_fill_price = None
        cause = None
        while order.open > 0 and instr.state == InstrState.CONTINUOUS:
            best = self.best_price(order.instrument, other)
            if best is None or not crosses(order.side, order.price, best, order.market):
                break
            if not self.within_band(instr, reference, best):
                cause = "band"
                instr.state = InstrState.VOLATILITY
                instr.vi_count = 0
                break
            passive = self.orders[self.level(order.instrument, other, best).queue[0]]
            check(passive.handle == self.best_by_brute_force(order.instrument, other),
                  f"fill against handle {passive.handle} breaks price-time priority")
            if self.stp_match(order, passive):
                action = self.stp_action(order.session)
                if action in (Stp.CANCEL_RESTING, Stp.CANCEL_BOTH):
                    outcomes.append(self.cancel_resting(passive, Rsn.STP, 0))
                if action != Stp.CANCEL_RESTING:
                    cause = "stp"
                    break
                continue
            quantity = min(order.open, passive.displayed)
            order.open -= quantity
            order.filled += quantity
            self.take_fill(passive, quantity)
            last_fill_price = best
            self.trades.append((order, passive, best, quantity))
            outcomes.append(Outcome(kind=Oc.FILL, session=order.session, instrument=order.instrument,
                                    side=order.side, clordid=order.clordid,
                                    handle_valid=int(order.handle is not None), handle=order.handle or 0,
                                    price=best, quantity=quantity, leaves=order.open,
                                    passive_session=passive.session, passive_handle=passive.handle,
                                    passive_leaves=passive.open, md_valid=1, md_side=other, md_price=best,
                                    md_qty=self.displayed_qty(order.instrument, other, best)))
        if last_fill_price is not None:
            instr.last_price = last_fill_price

        self.remainder(order, cause, outcomes, new)
        if cause == "band":
            outcomes.append(self.state_outcome(order.instrument))

    def remainder(self, order, cause, outcomes, new):
        if order.open == 0:
            if not new:
                self.free_handles(order)
            return
        if cause == "stp":
            reason = Rsn.STP
        elif cause == "band" and (order.market or order.tif != Tif.DAY or not self.feat_auction):
            reason = Rsn.BAND_BREACH
        elif order.market:
            reason = Rsn.MARKET_REMAINDER
        elif order.tif == Tif.IOC:
            reason = Rsn.IOC_REMAINDER
        else:
            reason = self.rest_verdict(order)
        if reason is None:
            if new:
                check(self.free_list.alloc() == order.handle, "reserved handle moved")
                if order.iceberg:
                    check(self.free_list.alloc() == order.extension, "reserved extension handle moved")
            self.map_insert(order)
            self.orders[order.handle] = order
            self.place(order)
            outcomes.append(self.level_outcome(order.instrument, order.side, order.price))
            return
        outcomes.append(self.cancel_remainder(order, reason))
        if not new:
            self.free_handles(order)

    # Cancels

    def cancel(self, item, msg, outcomes):
        handle = self.id_map.get((item.port, msg.orig_or_display))
        if handle is None:
            outcomes.append(self.reject(item, msg, Rsn.UNKNOWN_ORDER))
            return
        order = self.orders[handle]
        outcomes.append(self.cancel_resting(order, Rsn.USER_CANCEL, order.clordid))

    def mass_cancel(self, session, reason, outcomes, instrument=None, side=None, request=None):
        handles = sorted(h for h, o in self.orders.items()
                         if o.session == session and (instrument is None or o.instrument == instrument)
                         and (side is None or o.side == side))
        for handle in handles:
            outcomes.append(self.cancel_resting(self.orders[handle], reason, 0))

        # The done report repeats the message as sent, and a session event has none
        done = Outcome(kind=Oc.MASS_DONE, reason=reason, session=session, quantity=len(handles),
                       open_fields="mass_done")
        if request is not None:
            done.clordid = request.clordid
            done.instrument = request.instrument
            done.side = request.side
        outcomes.append(done)

    # Cancel-replace

    def replace_check(self, item, msg):
        instr = self.instruments[msg.instrument]
        if not self.takes_orders(instr):
            return Rsn.INSTR_STATE, None
        handle = self.id_map.get((item.port, msg.orig_or_display))
        if handle is None:
            return Rsn.UNKNOWN_ORDER, None
        order = self.orders[handle]
        if (order.instrument, order.side) != (msg.instrument, msg.side):
            return Rsn.BAD_FIELD, None
        reason = self.price_checks(instr, msg.price, msg.quantity)
        if reason != Rsn.NONE:
            return reason, None
        if order.iceberg and msg.quantity > order.display << min(instr.iceberg_shift, 8):
            return Rsn.ICEBERG_PEAK, None
        if msg.clordid != msg.orig_or_display and (item.port, msg.clordid) in self.id_map:
            return Rsn.DUPLICATE_ID, None
        if (instr.state in CALL_PHASES and not self.feat_auction
                and self.would_cross(msg.instrument, msg.side, msg.price)):
            return Rsn.CALL_PHASE, None
        return Rsn.NONE, order

    def cancel_replace(self, item, msg, outcomes):
        reason, order = self.replace_check(item, msg)
        if reason != Rsn.NONE:
            outcomes.append(self.reject(item, msg, reason))
            return

        # The replaced order closes its accounting and a new record takes the new quantity
        self.history[order.history_index] = replace(order, open=0, displayed=0, replaced=order.open)
        keep_place = msg.price == order.price and msg.quantity < order.open
        outcomes.append(Outcome(kind=Oc.REPLACED, session=order.session, instrument=order.instrument,
                                side=order.side, clordid=msg.clordid, handle_valid=1, handle=order.handle,
                                price=msg.price, quantity=msg.quantity, leaves=msg.quantity,
                                open_fields="replaced"))
        self.map_remove(order)
        old_open = order.open
        order.clordid = msg.clordid
        order.quantity = msg.quantity
        order.filled = order.cancelled = order.replaced = 0
        order.gseq = item.gseq
        order.history_index = len(self.history)
        self.history.append(order)

        if keep_place:
            level = self.level(order.instrument, order.side, order.price)
            level.total -= old_open - msg.quantity
            order.open = msg.quantity
            shown = order.displayed
            order.displayed = min(order.displayed, order.open) if order.iceberg else order.open
            if not self.order_map.can_insert(map_key(order.session, order.clordid)):
                # No room in the map for the new ID, so the order cannot stay
                quantity = order.open
                self.unlink(order)
                del self.orders[order.handle]
                self.free_handles(order)
                order.cancelled += quantity
                order.open = order.displayed = 0
                outcomes.append(Outcome(kind=Oc.CANCELLED, reason=Rsn.MAP_FULL, session=order.session,
                                        instrument=order.instrument, side=order.side, clordid=order.clordid,
                                        handle_valid=1, handle=order.handle, price=order.price, quantity=quantity,
                                        leaves=0, md_valid=1, md_side=order.side, md_price=order.price,
                                        md_qty=self.displayed_qty(order.instrument, order.side, order.price),
                                        open_fields="cancelled"))
                return
            self.map_insert(order)
            if order.displayed != shown:
                outcomes.append(self.level_outcome(order.instrument, order.side, order.price))
            return

        old_price = order.price
        self.unlink(order)
        del self.orders[order.handle]
        outcomes.append(self.level_outcome(order.instrument, order.side, old_price))
        order.price = msg.price
        order.open = msg.quantity
        order.displayed = 0
        order.ord_type = OrdType.LIMIT
        order.tif = Tif.DAY
        order.post_only = 0
        self.run_aggressor(order, outcomes, new=False)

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
            self.tick(event.arg & 0xFF, outcomes)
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

    def state_outcome(self, instrument):
        instr = self.instruments[instrument]
        return Outcome(kind=Oc.STATE, instrument=instrument, quantity=instr.state, price=instr.ref_price,
                       open_fields="state")

    def enter_continuous(self, instrument, outcomes):
        if self.crossed(instrument):
            self.uncross(instrument, outcomes)
        self.instruments[instrument].state = InstrState.CONTINUOUS

    def instrument_command(self, event, outcomes):
        def bad(reason=Rsn.BAD_COMMAND):
            outcomes.append(Outcome(kind=Oc.REJECTED, reason=reason, session=0, instrument=event.instrument,
                                    open_fields="rejected_command"))

        if event.instrument >= NUM_INSTR:
            return bad()
        instrument = event.instrument
        instr = self.instruments[instrument]
        code = event.code
        arg = event.arg
        if code == Ev.CMD_INSTR_STATE:
            command = arg & 0x7
            held = (InstrState.PREOPEN, InstrState.CONTINUOUS, InstrState.VOLATILITY)
            if command == StateCmd.CLOSE:
                instr.state = InstrState.CLOSED
            elif command == StateCmd.PREOPEN and instr.state == InstrState.CLOSED:
                instr.state = InstrState.PREOPEN
            elif (command == StateCmd.OPEN and instr.state in (InstrState.CLOSED, InstrState.PREOPEN)
                  and not self.global_halt):
                self.enter_continuous(instrument, outcomes)
            elif command == StateCmd.HALT and instr.state in held:
                instr.halted_from = instr.state
                instr.state = InstrState.HALTED
            elif command == StateCmd.RESUME and instr.state == InstrState.HALTED and not self.global_halt:
                if instr.halted_from == InstrState.CONTINUOUS:
                    self.enter_continuous(instrument, outcomes)
                else:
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
            instr.vi_ticks = (arg >> 40) & 0xFF
        elif code == Ev.CMD_SET_REF_PRICE:
            instr.ref_price = instr.last_price = _signed32(arg)
        elif code == Ev.CMD_RECENTER:
            base = _signed32(arg)
            if base % 64 or instr.state not in (InstrState.HALTED, InstrState.PREOPEN, InstrState.CLOSED):
                return bad()
            if any(o.instrument == instrument and not 0 <= o.price - base < WINDOW_TICKS
                   for o in self.orders.values()):
                return bad(Rsn.RECENTER_REFUSED)
            instr.base = base
        elif code == Ev.CMD_KILL_INSTR:
            self.kill_instrument(instrument, outcomes)
        outcomes.append(self.state_outcome(instrument))

    def kill_instrument(self, instrument, outcomes):
        for side in (Side.BUY, Side.SELL):
            for price in self.prices_best_first(instrument, side):
                for handle in list(self.level(instrument, side, price).queue):
                    outcomes.append(self.cancel_resting(self.orders[handle], Rsn.INSTR_KILL, 0))
        instr = self.instruments[instrument]
        if instr.state != InstrState.HALTED:
            instr.halted_from = instr.state
            instr.state = InstrState.HALTED

    # Ticks

    def tick(self, depth, outcomes):
        if not self.global_halt:
            for instrument, instr in enumerate(self.instruments):
                if instr.state != InstrState.VOLATILITY:
                    continue
                instr.vi_count += 1
                if instr.vi_count >= max(instr.vi_ticks, 1):
                    self.enter_continuous(instrument, outcomes)
                    outcomes.append(self.state_outcome(instrument))
        if self.feat_snapshot and depth:
            self.snapshot(self.snapshot_next, depth, outcomes)
            self.snapshot_next = (self.snapshot_next + 1) % NUM_INSTR

    def snapshot(self, instrument, depth, outcomes):
        instr = self.instruments[instrument]
        messages = [(Md.SNAP_BEGIN, 0, instr.last_price, instr.state)]
        for side in (Side.BUY, Side.SELL):
            for price in self.prices_best_first(instrument, side)[:depth]:
                messages.append((Md.SNAP_LEVEL, side, price, self.displayed_qty(instrument, side, price)))
        messages.append((Md.SNAP_END, 0, 0, len(messages) - 1))
        outcomes.append(Outcome(kind=Oc.SNAPSHOT, instrument=instrument, md_list=messages))

    # Auction uncross

    def uncross_price(self, instrument):
        """Uncross price and volume of a crossed book."""
        bids = {p: lvl.total for p, lvl in self.side_levels(instrument, Side.BUY).items()}
        asks = {p: lvl.total for p, lvl in self.side_levels(instrument, Side.SELL).items()}
        return uncross_choice(bids, asks, self.instruments[instrument].ref_price)

    def uncross(self, instrument, outcomes):
        if not self.feat_auction:
            return
        price, volume = self.uncross_price(instrument)
        remaining = volume
        touched = {Side.BUY: set(), Side.SELL: set()}
        while remaining:
            bid = self.best_price(instrument, Side.BUY)
            ask = self.best_price(instrument, Side.SELL)
            check(bid is not None and ask is not None and bid >= price >= ask, "uncross ran out of crossing levels")
            buy = self.orders[self.level(instrument, Side.BUY, bid).queue[0]]
            sell = self.orders[self.level(instrument, Side.SELL, ask).queue[0]]
            quantity = min(buy.displayed, sell.displayed, remaining)
            remaining -= quantity
            touched[Side.BUY].add(bid)
            touched[Side.SELL].add(ask)
            self.take_fill(buy, quantity)
            self.take_fill(sell, quantity)
            self.trades.append((buy, sell, price, quantity))
            outcomes.append(Outcome(kind=Oc.FILL, auction=True, session=buy.session, instrument=instrument,
                                    side=Side.BUY, clordid=buy.handle, handle_valid=1, handle=buy.handle, price=price,
                                    quantity=quantity, leaves=buy.open, passive_session=sell.session,
                                    passive_handle=sell.handle, passive_leaves=sell.open))
            for side, level_price in ((Side.BUY, bid), (Side.SELL, ask)):
                if self.level(instrument, side, level_price) is None:
                    outcomes.append(self.level_outcome(instrument, side, level_price))
        for side in (Side.BUY, Side.SELL):
            for level_price in sorted(touched[side], reverse=side == Side.BUY):
                if self.level(instrument, side, level_price) is not None:
                    outcomes.append(self.level_outcome(instrument, side, level_price))
        outcomes.append(Outcome(kind=Oc.AUCTION, instrument=instrument, price=price, quantity=volume,
                                md_list=[(Md.AUCTION, 0, price, min(volume, MASK32))]))
        self.instruments[instrument].last_price = price

    # Invariants

    def check_invariants(self, first_order=0, first_trade=0):
        for instrument, instr in enumerate(self.instruments):
            if instr.state == InstrState.CONTINUOUS or not self.feat_auction:
                check(not self.crossed(instrument), f"instrument {instrument} crossed in state {instr.state}")
        # Accounting of the orders this item touched on every item, and a full pass over every
        # order, level and structure every 256 items, so a deep book costs no more per item
        self.steps += 1
        full = self.steps % 256 == 0
        if full:
            touched = self.history + list(self.orders.values())
        else:
            touched = self.history[first_order:] + [o for trade in self.trades[first_trade:] for o in trade[:2]]
        for order in touched:
            check(order.quantity == order.filled + order.open + order.cancelled + order.replaced,
                  f"order {order.session}/{order.clordid}: quantity {order.quantity} != filled {order.filled}"
                  f" + open {order.open} + cancelled {order.cancelled} + replaced {order.replaced}")
        if full:
            self.check_structures()

    def check_structures(self):
        for (instrument, side), prices in self.levels.items():
            for price, level in prices.items():
                check(level.queue, "empty level kept")
                check(level_key(instrument, side, price) in self.directory, "level missing from the directory")
                total = 0
                for handle in level.queue:
                    order = self.orders[handle]
                    check(order.open > 0 and order.price == price and order.side == side
                          and order.instrument == instrument, f"level entry {handle} inconsistent")
                    check(0 < order.displayed <= order.open, f"handle {handle} displays {order.displayed}")
                    check(order.iceberg or order.displayed == order.open, f"handle {handle} hides quantity")
                    check(self.id_map[(order.session, order.clordid)] == handle, f"map entry {handle} missing")
                    total += order.open
                check(total == level.total, f"level {instrument}/{side}/{price} total {level.total} != {total}")
        check(len(self.id_map) == len(self.orders), "order map and store disagree")
        check(all(map_key(*key) in self.order_map for key in self.id_map), "order-ID map lost an entry")
        handles = len(self.orders) + sum(o.extension is not None for o in self.orders.values())
        check(self.free_list.in_use() == handles, "handles in use disagree with the resting orders")


# Remainder cancels that the book decides when it tries to rest the remainder
REST_REFUSALS = frozenset({Rsn.MAP_FULL, Rsn.LEVEL_FULL, Rsn.LEVEL_TOTAL})

REPORT_TYPES = {Oc.ACCEPTED: Rtype.ACCEPTED, Oc.REJECTED: Rtype.REJECTED, Oc.CANCELLED: Rtype.CANCELLED,
                Oc.REPLACED: Rtype.REPLACED, Oc.MASS_DONE: Rtype.MASS_DONE, Oc.SESSION: Rtype.SESSION}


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

    def md(self, mtype, instrument, side, price, quantity):
        self.md_seq += 1
        msg = MdMsg(seq=self.md_seq & MASK32, mtype=mtype, instrument=instrument, side=side, price=price,
                    quantity=quantity)
        msg.journal_count = self.journal_seq
        return msg

    @staticmethod
    def compacts(previous, outcome):
        """Whether the outcome is an aggressor's remainder cancel right after a trade of that aggressor. A rest
        refusal is decided after the trade record has gone, so it keeps its own record."""
        return (previous is not None and previous.kind == Oc.FILL and not previous.auction
                and outcome.kind == Oc.CANCELLED and outcome.remainder
                and outcome.reason not in REST_REFUSALS
                and (outcome.session, outcome.clordid) == (previous.session, previous.clordid))

    def emit(self, outcomes):
        """Returns (journal records, md messages, reports) where reports are (ExpReport, reopen)."""
        journal, md, reports = [], [], []
        previous = None
        for oc in outcomes:
            compacted = self.compacts(previous, oc)
            previous = oc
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
                match = self.match_number & MASK32
                aggressor = int(not oc.auction)
                passive_side = opposite(oc.side)
                journal.append(self.journal(replace(base, rtype=Rtype.JNL_TRADE, aggressor=aggressor,
                                                    handle=oc.passive_handle, other_session=oc.passive_session,
                                                    match_or_leaves2=oc.passive_leaves), OPEN_FIELDS["trade"]))
                if oc.passive_session == oc.session:
                    reports.append((ExpReport(oc.session, replace(
                        base, rtype=Rtype.FILL_SELF, aggressor=aggressor, handle=oc.passive_handle,
                        other_session=oc.session, match_or_leaves2=oc.passive_leaves), OPEN_FIELDS["fill_self"]),
                        False))
                else:
                    reports.append((ExpReport(oc.session, replace(
                        base, rtype=Rtype.FILL, aggressor=aggressor, match_or_leaves2=match),
                        OPEN_FIELDS["fill"]), False))
                    reports.append((ExpReport(oc.passive_session, replace(
                        base, rtype=Rtype.FILL, aggressor=0, session=oc.passive_session, side=passive_side,
                        clordid=oc.clordid if oc.auction else 0, handle=oc.passive_handle,
                        leaves=oc.passive_leaves, match_or_leaves2=match),
                        OPEN_FIELDS["fill"]), False))
                if not oc.auction:
                    md.append(self.md(Md.TRADE, oc.instrument, oc.side, oc.price, oc.quantity))

            elif oc.kind == Oc.STATE:
                journal.append(self.journal(replace(base, rtype=Rtype.JNL_STATE), ignore))
                md.append(self.md(Md.STATE, oc.instrument, 0, oc.price, oc.quantity))

            elif oc.kind in REPORT_TYPES:
                rtype = REPORT_TYPES[oc.kind]
                record = replace(base, rtype=rtype)
                if compacted:
                    # The trade record just written carries this cancel and the cancel takes no number
                    trade = journal[-1]
                    check(trade.report.rtype == Rtype.JNL_TRADE and trade.report.leaves == oc.quantity,
                          "compacted cancel does not follow its trade record")
                    journal[-1] = replace(trade, report=replace(trade.report, reason=oc.reason))
                else:
                    journal.append(self.journal(record, ignore))
                if oc.open_fields != "rejected_command":
                    reopen = oc.kind == Oc.SESSION and oc.item.message().code == Ev.PORT_UP
                    reports.append((ExpReport(oc.session, record, ignore), reopen))

            elif oc.kind in (Oc.AUCTION, Oc.SNAPSHOT):
                for mtype, side, price, quantity in oc.md_list:
                    md.append(self.md(mtype, oc.instrument, side, price, quantity))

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
        self.features = self.book.features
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

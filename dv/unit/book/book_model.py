"""Reference model of the book engine: requests in, outcome records out."""

from collections import deque
from dataclasses import dataclass, field

from model.ame_model import uncross_choice

# Message and event codes
MSG_NEW_ORDER, MSG_CANCEL, MSG_REPLACE, MSG_MASS_CANCEL = 1, 2, 3, 4
EV_TICK, EV_PORT_UP, EV_PORT_DOWN, EV_PORT_DEAD, EV_SLOW_CONSUMER, EV_JOURNAL_STALL = range(1, 7)
CMD_INSTR_STATE, CMD_SET_TICK, CMD_SET_BANDS, CMD_SET_LIMITS = 0x10, 0x11, 0x12, 0x13
CMD_SET_REF_PRICE, CMD_RECENTER, CMD_KILL_INSTR = 0x14, 0x15, 0x16
CMD_KILL_SESSION, CMD_UNKILL_SESSION, CMD_RESUME_ALL = 0x17, 0x18, 0x19
SESSION_EVENTS = {EV_PORT_UP, EV_PORT_DOWN, EV_PORT_DEAD, EV_SLOW_CONSUMER, CMD_KILL_SESSION,
                  CMD_UNKILL_SESSION}
INSTR_COMMANDS = {CMD_INSTR_STATE, CMD_SET_TICK, CMD_SET_BANDS, CMD_SET_LIMITS,
                  CMD_SET_REF_PRICE, CMD_RECENTER, CMD_KILL_INSTR}
STATE_CLOSE, STATE_PREOPEN, STATE_OPEN, STATE_HALT, STATE_RESUME = range(5)

BUY, SELL = 0, 1
CLOSED, PREOPEN, CONTINUOUS, HALTED, VOLATILITY = range(5)

RSN_NONE = 0
RSN_SEQ_GAP, RSN_THROTTLED, RSN_BAD_FIELD = 4, 5, 6
RSN_NOT_SUPPORTED = 9
RSN_INSTR_STATE, RSN_TICK, RSN_STATIC_BAND, RSN_MAX_QTY, RSN_WINDOW = 16, 17, 18, 19, 20
RSN_DUPLICATE_ID, RSN_UNKNOWN_ORDER = 21, 22
RSN_POST_ONLY_CROSS, RSN_ICEBERG_PEAK, RSN_CALL_PHASE = 23, 24, 25
RSN_RECENTER_REFUSED, RSN_BAD_COMMAND = 26, 27
RSN_USER_CANCEL, RSN_IOC_REMAINDER, RSN_FOK_KILL, RSN_MARKET_REMAINDER = 32, 33, 34, 35
RSN_MAP_FULL, RSN_LEVEL_FULL, RSN_LEVEL_TOTAL, RSN_STORE_FULL = 36, 37, 38, 39
RSN_STP = 40
RSN_MASS_CANCEL, RSN_DISCONNECT, RSN_SESSION_KILL, RSN_INSTR_KILL = 41, 42, 43, 44
RSN_BAND_BREACH = 45

OC_INPUT, OC_ACCEPTED, OC_REJECTED, OC_FILL, OC_CANCELLED, OC_REPLACED = 0, 1, 2, 3, 4, 5
OC_MASS_DONE, OC_SESSION, OC_STATE, OC_AUCTION, OC_SNAPSHOT, OC_LEVEL = 6, 7, 8, 9, 10, 11
SNAP_BEGIN, SNAP_LEVEL, SNAP_END = 1, 2, 3

ORD_LIMIT, ORD_MARKET = 0, 1
TIF_DAY, TIF_IOC, TIF_FOK = 0, 1, 2
STP_CANCEL_RESTING, STP_CANCEL_AGGRESSOR, STP_CANCEL_BOTH = 0, 1, 2

WINDOW = 512
QTY_MAX = (1 << 32) - 1

# Fields that carry meaning in each outcome kind; the rest are not compared
COMPARED = {
    OC_INPUT: ("item",),
    OC_ACCEPTED: ("session", "instrument", "side", "clordid", "handle_valid", "handle",
                  "price", "quantity"),
    OC_REJECTED: ("reason", "session", "instrument", "side", "clordid", "handle_valid",
                  "price", "quantity"),
    OC_FILL: ("session", "instrument", "side", "clordid", "handle_valid", "handle", "price",
              "quantity", "leaves", "passive_session", "passive_handle", "passive_leaves",
              "md_valid", "md_side", "md_price", "md_qty"),
    OC_CANCELLED: ("reason", "session", "instrument", "side", "clordid", "handle_valid",
                   "handle", "price", "quantity", "leaves", "md_valid", "md_side", "md_price",
                   "md_qty"),
    OC_REPLACED: ("session", "instrument", "side", "clordid", "handle_valid", "handle", "price",
                  "quantity", "leaves", "md_valid", "md_side", "md_price", "md_qty"),
    OC_LEVEL: ("session", "instrument", "side", "handle", "price", "quantity", "md_valid",
               "md_side", "md_price", "md_qty"),
    OC_MASS_DONE: ("reason", "session", "quantity", "clordid", "instrument", "side"),
    OC_SESSION: ("session", "item"),
    OC_STATE: ("instrument", "quantity", "price"),
    OC_SNAPSHOT: ("snap_part", "instrument", "side", "price", "quantity"),
    OC_AUCTION: ("instrument", "price", "quantity"),
}
# An uncross fill without a level update, and the level updates of the uncross
UNCROSS_FILL = tuple(name for name in COMPARED[OC_FILL] if not name.startswith("md_")) + ("md_valid",)
UNCROSS_LEVEL = ("instrument", "md_valid", "md_side", "md_price", "md_qty")
COMMAND_REJECT = ("reason", "session", "instrument")


@dataclass
class Instrument:
    state: int = CLOSED
    halted_from: int = CLOSED
    base: int = 0
    tick_shift: int = 0
    static_band: int = 0
    dynamic_band: int = 0
    max_qty: int = 0
    iceberg_shift: int = 0
    ref_price: int = 0
    last_price: int = 0
    vi_count: int = 0
    vi_ticks: int = 0


@dataclass
class Order:
    handle: int
    session: int
    clordid: int
    instrument: int
    side: int
    price: int
    qty: int
    ext: int = None
    shown: int = None
    display: int = 0

    def __post_init__(self):
        if self.shown is None:
            self.shown = self.qty


@dataclass
class Level:
    orders: deque = field(default_factory=deque)
    total: int = 0


def s32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


class BookModel:
    def __init__(self, store_cap=16384, map_cap=None, level_cap=4096, feat_auction=True,
                 map_refused=None):
        self.feat_auction = feat_auction
        self.map_refused = map_refused
        self.snap_next = 0
        self.store_cap = store_cap
        self.map_cap = map_cap
        self.level_cap = level_cap
        self.instruments = [Instrument() for _ in range(64)]
        self.halt = False
        self.orders = {}
        self.map = {}
        self.levels = {}
        self.prices = {}
        self.bump = 0
        self.free = deque()
        self.fills = 0
        # STP group and action of each session, from its port-up configuration
        self.stp = [(0, STP_CANCEL_RESTING)] * 8

    # Handles: bump first, then freed handles in the order they were freed
    def free_head(self):
        if self.bump < self.store_cap:
            return self.bump
        return self.free[0] if self.free else None

    def alloc(self):
        if self.bump < self.store_cap:
            self.bump += 1
            return self.bump - 1
        return self.free.popleft()

    def best(self, instrument, side):
        prices = self.prices.get((instrument, side))
        if not prices:
            return None
        return max(prices) if side == BUY else min(prices)

    def map_full(self, clordid):
        """Whether an insert of this ID fails, by count or as one that the stand-in refuses."""
        if self.map_refused is not None and clordid >= self.map_refused:
            return True
        return self.map_cap is not None and len(self.map) >= self.map_cap

    def free_count(self):
        return self.store_cap - self.bump + len(self.free)

    def level_qty(self, key):
        """Displayed quantity of a level, for market data."""
        if key not in self.levels:
            return 0
        return sum(self.orders[h].shown for h in self.levels[key].orders)

    def remove_order(self, order):
        key = (order.instrument, order.side, order.price)
        level = self.levels[key]
        level.orders.remove(order.handle)
        level.total -= order.qty
        if not level.orders:
            del self.levels[key]
            self.prices[key[:2]].discard(key[2])
        del self.orders[order.handle]
        del self.map[(order.session, order.clordid)]
        self.free.append(order.handle)
        if order.ext is not None:
            self.free.append(order.ext)

    def take(self, order, fill):
        """Fill a resting order; an iceberg whose display is used up refreshes to the tail."""
        key = (order.instrument, order.side, order.price)
        level = self.levels[key]
        order.qty -= fill
        order.shown -= fill
        level.total -= fill
        if order.qty == 0:
            self.remove_order(order)
        elif order.shown == 0:
            order.shown = min(order.display, order.qty)
            level.orders.remove(order.handle)
            level.orders.append(order.handle)

    def process(self, req):
        """Outcomes of one book request, as a list of dicts of compared fields."""
        out = [dict(kind=OC_INPUT, item=req.item_key())]
        if req.is_event:
            self.event(req, out)
        elif req.verdict != RSN_NONE:
            out.append(self.order_reject(req.msg, req.port, req.verdict))
        elif req.msg.msg_type == MSG_NEW_ORDER:
            self.new_order(req.msg, req.port, out)
        elif req.msg.msg_type == MSG_CANCEL:
            self.cancel(req.msg, req.port, out)
        elif req.msg.msg_type == MSG_REPLACE:
            self.replace(req.msg, req.port, out)
        elif req.msg.msg_type == MSG_MASS_CANCEL:
            msg = req.msg
            self.mass_cancel(req.port, RSN_MASS_CANCEL, out,
                             msg.instrument if msg.mc_instr_filter else None,
                             msg.side if msg.mc_side_filter else None, msg=msg)
        else:
            out.append(self.order_reject(req.msg, req.port, RSN_NOT_SUPPORTED))
        for record in out:
            record["last"] = 0
        out[-1]["last"] = 1
        return out

    @staticmethod
    def order_reject(msg, port, reason):
        return dict(kind=OC_REJECTED, reason=reason, session=port, instrument=msg.instrument,
                    side=msg.side, clordid=msg.clordid, handle_valid=0,
                    price=s32(msg.price), quantity=msg.quantity)

    def crosses(self, msg, price):
        """Whether the best opposite level crosses the order's limit."""
        best = self.best(msg.instrument, SELL if msg.side == BUY else BUY)
        if best is None:
            return False
        if msg.ord_type == ORD_MARKET:
            return True
        return best <= price if msg.side == BUY else best >= price

    def state_reason(self, msg):
        rec = self.instruments[msg.instrument]
        takes = (CONTINUOUS, PREOPEN, VOLATILITY) if self.feat_auction else (CONTINUOUS, PREOPEN)
        if rec.state not in takes or self.halt:
            return RSN_INSTR_STATE
        return RSN_NONE

    def price_reason(self, msg):
        rec = self.instruments[msg.instrument]
        price = s32(msg.price)
        market = msg.msg_type == MSG_NEW_ORDER and msg.ord_type == ORD_MARKET
        if not market and price & ((1 << rec.tick_shift) - 1):
            return RSN_TICK
        if not market and rec.static_band and abs(price - rec.ref_price) > rec.static_band:
            return RSN_STATIC_BAND
        if rec.max_qty and msg.quantity > rec.max_qty:
            return RSN_MAX_QTY
        if not market and not rec.base <= price <= rec.base + WINDOW - 1:
            return RSN_WINDOW
        return RSN_NONE

    def entry_reason(self, msg, port):
        rec = self.instruments[msg.instrument]
        price = s32(msg.price)
        market = msg.ord_type == ORD_MARKET
        reason = self.state_reason(msg) or self.price_reason(msg)
        if reason:
            return reason
        if msg.orig and msg.quantity > msg.orig << min(rec.iceberg_shift, 8):
            return RSN_ICEBERG_PEAK
        if (port, msg.clordid) in self.map:
            return RSN_DUPLICATE_ID
        cross = self.crosses(msg, price)
        if rec.state != CONTINUOUS:
            limit_day = not market and msg.tif == TIF_DAY
            if not limit_day or (not self.feat_auction and cross):
                return RSN_CALL_PHASE
        elif msg.post_only and cross:
            return RSN_POST_ONLY_CROSS
        return RSN_NONE

    def new_order(self, msg, port, out):
        reason = self.entry_reason(msg, port)
        if reason != RSN_NONE:
            out.append(self.order_reject(msg, port, reason))
            return
        rec = self.instruments[msg.instrument]
        market = msg.ord_type == ORD_MARKET
        price = s32(msg.price)
        if msg.tif == TIF_FOK:
            end_reason = RSN_FOK_KILL
        elif market:
            end_reason = RSN_MARKET_REMAINDER
        elif msg.tif == TIF_IOC:
            end_reason = RSN_IOC_REMAINDER
        else:
            end_reason = RSN_NONE
        iceberg = msg.orig != 0
        handle = self.free_head() if end_reason == RSN_NONE else None
        if iceberg and self.free_count() < 2:
            handle = None
        base = dict(session=port, instrument=msg.instrument, side=msg.side, clordid=msg.clordid,
                    handle_valid=int(handle is not None),
                    handle=handle if handle is not None else 0, price=0 if market else price)
        out.append(dict(base, kind=OC_ACCEPTED, quantity=msg.quantity))
        self.aggress(msg, port, base, handle, end_reason, False, out, display=msg.orig)

    def aggress(self, msg, port, base, handle, end_reason, kept, out, ext=None, display=0):
        """Matching and the remainder of an accepted order, or of a replaced one that runs again.

        A replaced order brings its handles along (ext is an iceberg's extension) and gives them
        back when it does not rest.
        """
        rec = self.instruments[msg.instrument]
        market = msg.msg_type == MSG_NEW_ORDER and msg.ord_type == ORD_MARKET
        price = s32(msg.price)
        remaining = msg.quantity
        reference = rec.last_price
        last_fill = None
        breach = False
        stp_stop = False
        other = SELL if msg.side == BUY else BUY

        # An FOK executes only when what matching would fill in the levels in band that it
        # crosses covers its quantity
        group, action = self.stp[port]
        if msg.tif == TIF_FOK and rec.state == CONTINUOUS:
            available = 0
            for best in sorted(self.prices.get((msg.instrument, other), ()),
                               reverse=other == BUY):
                if not market and (best > price if msg.side == BUY else best < price):
                    break
                if rec.dynamic_band and abs(best - reference) > rec.dynamic_band:
                    break
                level = self.levels[(msg.instrument, other, best)]
                if not group:
                    available += level.total
                    continue
                orders = [self.orders[h] for h in level.orders]
                same = [self.stp[o.session][0] == group for o in orders]
                if action == STP_CANCEL_RESTING:
                    available += sum(o.qty for o, hit in zip(orders, same) if not hit)
                elif True in same:
                    available += sum(o.shown for o in orders[:same.index(True)])
                    break
                else:
                    available += level.total
                if available >= msg.quantity:
                    break
            if available < msg.quantity:
                out.append(dict(base, kind=OC_CANCELLED, reason=RSN_FOK_KILL,
                                quantity=msg.quantity, leaves=0, md_valid=0, md_side=0,
                                md_price=0, md_qty=0))
                return

        # Match while the best opposite level crosses, never for a post-only order
        while rec.state == CONTINUOUS and remaining and not msg.post_only:
            best = self.best(msg.instrument, other)
            if best is None or (not market
                                and (best > price if msg.side == BUY else best < price)):
                break
            if rec.dynamic_band and abs(best - reference) > rec.dynamic_band:
                breach = True
                break
            key = (msg.instrument, other, best)
            passive = self.orders[self.levels[key].orders[0]]
            if group and self.stp[passive.session][0] == group:
                if action in (STP_CANCEL_RESTING, STP_CANCEL_BOTH):
                    out.append(self.cancel_record(passive, RSN_STP, 0))
                if action != STP_CANCEL_RESTING:
                    stp_stop = True
                    break
                continue
            fill = min(remaining, passive.shown)
            remaining -= fill
            passive_after = passive.qty - fill
            self.take(passive, fill)
            self.fills += 1
            last_fill = best
            out.append(dict(base, kind=OC_FILL, price=best, quantity=fill, leaves=remaining,
                            passive_session=passive.session, passive_handle=passive.handle,
                            passive_leaves=passive_after, md_valid=1, md_side=other,
                            md_price=best, md_qty=self.level_qty(key)))

        # Rest the remainder, or cancel it with the first resource that fails
        if remaining:
            key = (msg.instrument, msg.side, price)
            if stp_stop:
                reason = RSN_STP
            elif breach and (not self.feat_auction or end_reason != RSN_NONE):
                reason = RSN_BAND_BREACH
            elif end_reason != RSN_NONE:
                reason = end_reason
            elif handle is None:
                reason = RSN_STORE_FULL
            elif self.map_full(msg.clordid):
                reason = RSN_MAP_FULL
            elif key not in self.levels and len(self.levels) >= self.level_cap:
                reason = RSN_LEVEL_FULL
            elif key in self.levels and self.levels[key].total + remaining > QTY_MAX:
                reason = RSN_LEVEL_TOTAL
            else:
                reason = RSN_NONE
            if reason != RSN_NONE:
                out.append(dict(base, kind=OC_CANCELLED, reason=reason, quantity=remaining,
                                leaves=0, md_valid=0, md_side=0, md_price=0, md_qty=0))
            else:
                if not kept:
                    got = self.alloc()
                    assert got == handle
                    if msg.msg_type == MSG_NEW_ORDER and msg.orig:
                        ext = self.alloc()
                shown = min(display, remaining) if ext is not None else remaining
                self.orders[handle] = Order(handle, port, msg.clordid, msg.instrument, msg.side,
                                            price, remaining, ext, shown, display)
                self.map[(port, msg.clordid)] = handle
                level = self.levels.setdefault(key, Level())
                self.prices.setdefault(key[:2], set()).add(price)
                level.orders.append(handle)
                level.total += remaining
                out.append(dict(kind=OC_LEVEL, session=port, instrument=msg.instrument,
                                side=msg.side, handle=handle, price=price, quantity=remaining,
                                md_valid=1, md_side=msg.side, md_price=price,
                                md_qty=self.level_qty(key)))
            if reason != RSN_NONE and kept:
                self.release(handle, ext)
        elif kept:
            self.release(handle, ext)
        if last_fill is not None:
            rec.last_price = last_fill
        if breach:
            rec.state = VOLATILITY
            rec.vi_count = 0
            out.append(dict(kind=OC_STATE, instrument=msg.instrument, quantity=VOLATILITY,
                            price=rec.ref_price))

    def release(self, handle, ext):
        self.free.append(handle)
        if ext is not None:
            self.free.append(ext)

    def replace(self, msg, port, out):
        reason = self.state_reason(msg)
        handle = self.map.get((port, msg.orig))
        order = self.orders.get(handle)
        if reason == RSN_NONE and order is None:
            reason = RSN_UNKNOWN_ORDER
        if reason == RSN_NONE and (order.instrument != msg.instrument or order.side != msg.side):
            reason = RSN_BAD_FIELD
        if reason == RSN_NONE:
            reason = self.price_reason(msg)
        rec = self.instruments[msg.instrument]
        if (reason == RSN_NONE and order.ext is not None
                and msg.quantity > order.display << min(rec.iceberg_shift, 8)):
            reason = RSN_ICEBERG_PEAK
        if reason == RSN_NONE and msg.clordid != msg.orig and (port, msg.clordid) in self.map:
            reason = RSN_DUPLICATE_ID
        rec = self.instruments[msg.instrument]
        if (reason == RSN_NONE and not self.feat_auction and rec.state != CONTINUOUS
                and self.crosses(msg, s32(msg.price))):
            reason = RSN_CALL_PHASE
        if reason != RSN_NONE:
            out.append(self.order_reject(msg, port, reason))
            return
        price = s32(msg.price)
        key = (order.instrument, order.side, order.price)
        level = self.levels[key]
        replaced = dict(kind=OC_REPLACED, session=port, instrument=msg.instrument, side=msg.side,
                        clordid=msg.clordid, handle_valid=1, handle=handle, price=price,
                        quantity=msg.quantity, leaves=msg.quantity, md_valid=1,
                        md_side=order.side, md_price=order.price)
        del self.map[(port, msg.orig)]

        # Same price and less quantity keeps the place, and a level message goes with the
        # report only when the displayed quantity changes
        if price == order.price and msg.quantity < order.qty:
            level.total -= order.qty - msg.quantity
            shown = order.shown
            order.qty = msg.quantity
            order.shown = min(order.shown, msg.quantity)
            order.clordid = msg.clordid
            # The map is asked after the old ID has left it. A new ID without room cancels
            # the whole order, whose cancel then carries the only level message
            full = msg.clordid != msg.orig and self.map_full(msg.clordid)
            self.map[(port, msg.clordid)] = handle
            if full:
                out.append(dict(replaced, md_valid=0, md_side=0, md_price=0, md_qty=0))
                out.append(self.cancel_record(order, RSN_MAP_FULL, msg.clordid))
            elif order.shown != shown:
                out.append(dict(replaced, md_qty=self.level_qty(key)))
            else:
                out.append(dict(replaced, md_valid=0, md_side=0, md_price=0, md_qty=0))
            return

        # Otherwise out of the level, keeping the handle, and in again as a limit day order
        level.orders.remove(handle)
        level.total -= order.qty
        if not level.orders:
            del self.levels[key]
            self.prices[key[:2]].discard(key[2])
        del self.orders[handle]
        out.append(dict(replaced, md_qty=self.level_qty(key)))
        base = dict(session=port, instrument=msg.instrument, side=msg.side, clordid=msg.clordid,
                    handle_valid=1, handle=handle, price=price)
        self.aggress(msg, port, base, handle, RSN_NONE, True, out, order.ext, order.display)

    def cancel_record(self, order, reason, clordid):
        self.remove_order(order)
        key = (order.instrument, order.side, order.price)
        return dict(kind=OC_CANCELLED, reason=reason, session=order.session,
                    instrument=order.instrument, side=order.side, clordid=clordid,
                    handle_valid=1, handle=order.handle, price=order.price, quantity=order.qty,
                    leaves=0, md_valid=1, md_side=order.side, md_price=order.price,
                    md_qty=self.level_qty(key))

    def cancel(self, msg, port, out):
        handle = self.map.get((port, msg.orig))
        if handle is None:
            out.append(self.order_reject(msg, port, RSN_UNKNOWN_ORDER))
            return
        out.append(self.cancel_record(self.orders[handle], RSN_USER_CANCEL, msg.orig))

    def mass_cancel(self, session, reason, out, instrument=None, side=None, msg=None):
        """The cancels in handle order, then the done report, which repeats the client order ID, instrument and
        side of a mass cancel message and has them zero after a session event."""
        count = 0
        for handle in sorted(self.orders):
            order = self.orders[handle]
            if order.session != session:
                continue
            if instrument is not None and order.instrument != instrument:
                continue
            if side is not None and order.side != side:
                continue
            out.append(self.cancel_record(order, reason, 0))
            count += 1
        out.append(dict(kind=OC_MASS_DONE, reason=reason, session=session, quantity=count,
                        clordid=msg.clordid if msg else 0, instrument=msg.instrument if msg else 0,
                        side=msg.side if msg else 0))

    def event(self, req, out):
        code = req.code
        if code in SESSION_EVENTS:
            if code == EV_PORT_UP:
                self.stp[req.port] = (req.cfg & 0xFF, (req.cfg >> 8) & 3)
            if req.mass_cancel:
                self.mass_cancel(req.port, req.cancel_reason, out)
            out.append(dict(kind=OC_SESSION, session=req.port, item=req.item_key()))
        elif code in INSTR_COMMANDS:
            self.command(req, out)
        elif code == EV_TICK:
            self.tick(req.arg & 0xFF, out)
        elif code == EV_JOURNAL_STALL:
            self.halt = True
        elif code == CMD_RESUME_ALL:
            self.halt = False

    def tick(self, depth, out):
        """Interruption counts and ends, then the snapshot of the next instrument."""
        for instrument, rec in enumerate(self.instruments):
            if rec.state != VOLATILITY or self.halt:
                continue
            rec.vi_count = min(rec.vi_count + 1, 255)
            if rec.vi_count >= rec.vi_ticks:
                price = self.uncross(instrument, out)
                if price is not None:
                    rec.last_price = price
                rec.state = CONTINUOUS
                out.append(dict(kind=OC_STATE, instrument=instrument, quantity=CONTINUOUS,
                                price=rec.ref_price))
        if not depth:
            return
        instrument = self.snap_next
        self.snap_next = (self.snap_next + 1) % 64
        rec = self.instruments[instrument]
        snap = dict(kind=OC_SNAPSHOT, instrument=instrument, side=0)
        out.append(dict(snap, snap_part=SNAP_BEGIN, price=rec.last_price, quantity=rec.state))
        count = 0
        for side in (BUY, SELL):
            prices = sorted(self.prices.get((instrument, side), ()), reverse=side == BUY)
            for price in prices[:depth]:
                out.append(dict(snap, snap_part=SNAP_LEVEL, side=side, price=price,
                                quantity=self.level_qty((instrument, side, price))))
                count += 1
        out.append(dict(snap, snap_part=SNAP_END, price=0, quantity=count))

    def command(self, req, out):
        code, instrument, arg = req.code, req.instrument, req.arg
        reject = dict(kind=OC_REJECTED, reason=RSN_BAD_COMMAND, session=0,
                      instrument=instrument, compare=COMMAND_REJECT)
        if instrument >= 64:
            out.append(reject)
            return
        rec = self.instruments[instrument]
        new = Instrument(**vars(rec))
        ok = True
        if code == CMD_INSTR_STATE:
            action = arg & 7
            if action == STATE_CLOSE:
                new.state = CLOSED
            elif action == STATE_PREOPEN:
                ok = rec.state == CLOSED
                new.state = PREOPEN
            elif action == STATE_OPEN:
                ok = rec.state in (CLOSED, PREOPEN) and not self.halt
                new.state = CONTINUOUS
            elif action == STATE_HALT:
                ok = rec.state in (PREOPEN, CONTINUOUS, VOLATILITY)
                new.state = HALTED
                new.halted_from = rec.state
            elif action == STATE_RESUME:
                ok = rec.state == HALTED and not self.halt
                new.state = rec.halted_from
            else:
                ok = False
        elif code == CMD_KILL_INSTR:
            new.state = HALTED
            new.halted_from = rec.halted_from if rec.state == HALTED else rec.state
            for side in (BUY, SELL):
                for price in sorted(self.prices.get((instrument, side), ()), reverse=side == BUY):
                    for handle in list(self.levels[(instrument, side, price)].orders):
                        out.append(self.cancel_record(self.orders[handle], RSN_INSTR_KILL, 0))
        elif code == CMD_SET_TICK:
            new.tick_shift = arg & 31
        elif code == CMD_SET_BANDS:
            new.static_band = arg & 0xFFFFFFFF
            new.dynamic_band = (arg >> 32) & 0xFFFFFFFF
        elif code == CMD_SET_LIMITS:
            new.max_qty = arg & 0xFFFFFFFF
            new.iceberg_shift = (arg >> 32) & 31
            new.vi_ticks = (arg >> 40) & 0xFF
        elif code == CMD_SET_REF_PRICE:
            new.ref_price = new.last_price = s32(arg)
        elif code == CMD_RECENTER:
            new.base = s32(arg)
            ok = (arg & 63) == 0 and rec.state in (HALTED, PREOPEN, CLOSED)
            if ok and not self.recenter_allowed(instrument, rec.base, new.base):
                out.append(dict(reject, reason=RSN_RECENTER_REFUSED))
                return
        else:
            ok = False
        if not ok:
            out.append(reject)
            return
        if new.state == CONTINUOUS and rec.state != CONTINUOUS:
            price = self.uncross(instrument, out)
            if price is not None:
                new.last_price = price
        self.instruments[instrument] = new
        out.append(dict(kind=OC_STATE, instrument=instrument, quantity=new.state,
                        price=new.ref_price))

    def recenter_allowed(self, instrument, old_base, new_base):
        # Refused when a 64-tick block holding a level leaves the window
        old_block, new_block = old_base >> 6, new_base >> 6
        for side in (BUY, SELL):
            for price in self.prices.get((instrument, side), ()):
                block = price >> 6
                if old_block <= block < old_block + 8 and not new_block <= block < new_block + 8:
                    return False
        return True

    # Auction uncross

    def uncross_price(self, instrument):
        """Price and volume of the uncross, or None when the book is not crossed."""
        bids = {p: self.levels[(instrument, BUY, p)].total for p in self.prices.get((instrument, BUY), ())}
        asks = {p: self.levels[(instrument, SELL, p)].total for p in self.prices.get((instrument, SELL), ())}
        if not bids or not asks or max(bids) < min(asks):
            return None
        return uncross_choice(bids, asks, self.instruments[instrument].ref_price)

    def uncross(self, instrument, out):
        """Executes a crossed book at one price; returns that price, or None."""
        if not self.feat_auction:
            return None
        found = self.uncross_price(instrument)
        if found is None:
            return None
        price, volume = found
        remaining = volume
        last = {}
        while remaining:
            bid, ask = self.best(instrument, BUY), self.best(instrument, SELL)
            assert bid is not None and ask is not None and bid >= price >= ask
            buy = self.orders[self.levels[(instrument, BUY, bid)].orders[0]]
            sell = self.orders[self.levels[(instrument, SELL, ask)].orders[0]]
            fill = min(buy.shown, sell.shown, remaining)
            remaining -= fill
            self.take(buy, fill)
            self.take(sell, fill)
            self.fills += 1
            last = {BUY: bid, SELL: ask}
            bid_gone = (instrument, BUY, bid) not in self.levels
            ask_gone = (instrument, SELL, ask) not in self.levels
            record = dict(kind=OC_FILL, uncross=1, session=buy.session, instrument=instrument,
                          side=BUY, clordid=buy.handle, handle_valid=1, handle=buy.handle,
                          price=price, quantity=fill, leaves=buy.qty,
                          passive_session=sell.session, passive_handle=sell.handle,
                          passive_leaves=sell.qty, md_valid=int(bid_gone or ask_gone),
                          md_side=BUY if bid_gone else SELL, md_price=bid if bid_gone else ask,
                          md_qty=0)
            if not record["md_valid"]:
                record["compare"] = UNCROSS_FILL
            out.append(record)
            if bid_gone and ask_gone:
                out.append(dict(kind=OC_LEVEL, instrument=instrument, md_valid=1, md_side=SELL,
                                md_price=ask, md_qty=0, compare=UNCROSS_LEVEL))
        for side in (BUY, SELL):
            key = (instrument, side, last[side])
            if key in self.levels:
                out.append(dict(kind=OC_LEVEL, instrument=instrument, md_valid=1, md_side=side,
                                md_price=last[side], md_qty=self.level_qty(key),
                                compare=UNCROSS_LEVEL))
        out.append(dict(kind=OC_AUCTION, instrument=instrument, price=price,
                        quantity=min(volume, QTY_MAX)))
        return price

"""Stream invariants that need no model: books, accounting, priority, trades and sequence numbers."""

from dataclasses import dataclass, field

from model.checks import expand_compacted
from model.codes import Ev, InstrState, Md, Msg, OrdType, Rsn, Rtype, Side, Tif

MASK32 = 0xFFFFFFFF
NO_HANDLE = 0xFFFF
REMAINDER_REASONS = (Rsn.IOC_REMAINDER, Rsn.MARKET_REMAINDER, Rsn.FOK_KILL, Rsn.BAND_BREACH, Rsn.STORE_FULL,
                     Rsn.MAP_FULL, Rsn.LEVEL_FULL, Rsn.LEVEL_TOTAL)
# A rest refusal (MAP_FULL, LEVEL_FULL, LEVEL_TOTAL) keeps its own record
TRADE_REASONS = (0, Rsn.IOC_REMAINDER, Rsn.MARKET_REMAINDER, Rsn.BAND_BREACH, Rsn.STORE_FULL, Rsn.STP)


@dataclass
class Order:
    session: int
    clordid: int
    instrument: int
    side: int
    price: object
    quantity: int
    display: int
    handle: object
    gseq: int
    open: int = 0
    shown: int = 0
    filled: int = 0
    cancelled: int = 0
    terminals: int = 0

    def show(self):
        self.shown = min(self.display, self.open) if self.display else self.open


@dataclass
class Invariants:
    """Follows the journal and checks the rules that hold after every sequenced item."""

    errors: list = field(default_factory=list)
    next_seq: int = 1
    next_gseq: int = 1
    levels: dict = field(default_factory=dict)  # (instrument, side) -> {price: [handles in priority order]}
    resting: dict = field(default_factory=dict)  # handle -> Order
    orders: list = field(default_factory=list)
    states: dict = field(default_factory=dict)
    trades: list = field(default_factory=list)

    def fail(self, text):
        if len(self.errors) < 40:
            self.errors.append(text)

    # Book

    def queue(self, order):
        return self.levels.setdefault((order.instrument, order.side), {}).setdefault(order.price, [])

    def rest(self, order):
        order.show()
        self.queue(order).append(order.handle)
        self.resting[order.handle] = order

    def unlink(self, order):
        prices = self.levels[(order.instrument, order.side)]
        prices[order.price].remove(order.handle)
        if not prices[order.price]:
            del prices[order.price]
        del self.resting[order.handle]

    def best(self, instrument, side):
        prices = self.levels.get((instrument, side))
        if not prices:
            return None
        return max(prices) if side == Side.BUY else min(prices)

    def head(self, instrument, side):
        price = self.best(instrument, side)
        return None if price is None else self.resting[self.levels[(instrument, side)][price][0]]

    # Journal

    def feed(self, records):
        group = None
        for record in records:
            report = record.report
            if report.seq != self.next_seq & MASK32:
                self.fail(f"journal number {report.seq}, expected {self.next_seq & MASK32}")
            self.next_seq = report.seq + 1
            if record.is_input:
                if group is not None:
                    self.item(*group)
                if record.item.gseq != self.next_gseq:
                    self.fail(f"global sequence number {record.item.gseq}, expected {self.next_gseq}")
                self.next_gseq = record.item.gseq + 1
                group = (record.item, [])
            elif group is None:
                self.fail(f"journal record {report.seq} before any input record")
            else:
                group[1].append(report)
        if group is not None:
            self.item(*group)
        self.finish()
        return self.errors

    def item(self, item, reports):
        gseq = item.gseq
        msg = item.message()
        self.gseq = gseq
        self.aggressor = None
        self.kept_place = False
        uncross_prices = {}
        responses = 0
        for report in reports:
            if report.rtype == Rtype.JNL_TRADE and (report.reason not in TRADE_REASONS
                                                   or (report.reason and not report.aggressor)):
                self.fail(f"gseq {gseq}: trade record carries reason {report.reason}")
        reports = expand_compacted(reports)
        for report in reports:
            kind = report.rtype
            if kind in (Rtype.ACCEPTED, Rtype.REJECTED, Rtype.REPLACED):
                responses += 1
            if kind == Rtype.MASS_DONE and not item.is_event:
                responses += 1
            if kind == Rtype.CANCELLED and report.reason == Rsn.USER_CANCEL:
                responses += 1

            if kind == Rtype.ACCEPTED:
                self.accept(item, msg, report)
            elif kind == Rtype.REPLACED:
                self.replaced(msg, report)
            elif kind == Rtype.JNL_TRADE:
                if item.is_event:
                    # One tick can end the interruptions of several instruments
                    price = uncross_prices.setdefault(report.instrument, report.price)
                    if report.price != price:
                        self.fail(f"gseq {gseq}: uncross of instrument {report.instrument} fills at {price} "
                                  f"and {report.price}")
                    self.uncross_fill(report)
                else:
                    self.fill(report)
            elif kind == Rtype.CANCELLED:
                self.cancel(msg, report)
            elif kind == Rtype.JNL_STATE:
                self.states[report.instrument] = report.quantity

        if not item.is_event and responses != 1:
            self.fail(f"gseq {gseq}: {responses} responses to one message")
        if not item.is_event and msg.msg_type == Msg.NEW_ORDER and msg.tif == Tif.FOK and self.aggressor:
            killed = [r for r in reports if r.rtype == Rtype.CANCELLED and r.reason == Rsn.FOK_KILL]
            if killed and (len(reports) != 2 or killed[0].quantity != msg.quantity):
                self.fail(f"gseq {gseq}: killed FOK gave {[(Rtype(r.rtype).name, r.quantity) for r in reports]}")
        self.settle_aggressor()
        self.check_crossed()

    def accept(self, item, msg, report):
        if item.is_event or msg.msg_type != Msg.NEW_ORDER:
            self.fail(f"gseq {self.gseq}: accept outside a new order")
            return
        market = msg.ord_type == OrdType.MARKET
        handle = None if report.handle == NO_HANDLE else report.handle
        if (market or msg.tif != Tif.DAY) and handle is not None:
            self.fail(f"gseq {self.gseq}: an order that never rests was given handle {handle}")
        order = Order(session=item.port, clordid=msg.clordid, instrument=msg.instrument, side=msg.side,
                      price=None if market else msg.price, quantity=msg.quantity, display=msg.orig_or_display,
                      handle=handle, gseq=self.gseq, open=msg.quantity)
        self.orders.append(order)
        self.aggressor = order

    def replaced(self, msg, report):
        order = self.resting.get(report.handle)
        if order is None:
            self.fail(f"gseq {self.gseq}: replace of handle {report.handle}, which is not resting")
            return
        keep = report.price == order.price and report.quantity < order.open
        order.clordid = report.clordid
        order.quantity = report.quantity
        order.filled = order.cancelled = 0
        order.open = report.quantity
        order.gseq = self.gseq
        if keep:
            order.shown = min(order.shown, order.open)
            self.kept_place = True
            return
        self.unlink(order)
        order.price = report.price
        order.show()
        self.aggressor = order

    def fill(self, report):
        aggressor = self.aggressor
        passive = self.resting.get(report.handle)
        if aggressor is None or passive is None:
            self.fail(f"gseq {self.gseq}: trade of handle {report.handle} without an aggressor or a resting order")
            return
        head = self.head(passive.instrument, passive.side)
        if head is not passive:
            self.fail(f"gseq {self.gseq}: fill against handle {passive.handle} while handle "
                      f"{head.handle if head else None} is first in price-time priority")
        if (passive.session, passive.instrument) != (report.other_session, report.instrument) \
                or passive.side == report.side or aggressor.side != report.side:
            self.fail(f"gseq {self.gseq}: trade sides do not match the orders")
        if report.price != passive.price:
            self.fail(f"gseq {self.gseq}: fill at {report.price}, resting price {passive.price}")
        if aggressor.price is not None and not (report.price <= aggressor.price if aggressor.side == Side.BUY
                                                else report.price >= aggressor.price):
            self.fail(f"gseq {self.gseq}: fill at {report.price} does not cross the limit {aggressor.price}")
        self.trade(aggressor, passive, report)

    def uncross_fill(self, report):
        buyer = self.head(report.instrument, Side.BUY)
        seller = self.resting.get(report.handle)
        if buyer is None or seller is None:
            self.fail(f"gseq {self.gseq}: uncross trade of handle {report.handle} without two resting orders")
            return
        if seller is not self.head(report.instrument, Side.SELL):
            self.fail(f"gseq {self.gseq}: uncross fill against handle {seller.handle}, not the head of the best ask")
        if report.side != Side.BUY or report.session != buyer.session or report.other_session != seller.session \
                or report.clordid != buyer.handle or report.aggressor:
            self.fail(f"gseq {self.gseq}: uncross trade (side {report.side}, sessions {report.session} and "
                      f"{report.other_session}, buy handle {report.clordid}, aggressor bit {report.aggressor}) does "
                      f"not name the heads of the book, buy handle {buyer.handle}")
        if not seller.price <= report.price <= buyer.price:
            self.fail(f"gseq {self.gseq}: uncross at {report.price} outside {seller.price} to {buyer.price}")
        self.trade(buyer, seller, report)

    def trade(self, aggressor, passive, report):
        quantity = report.quantity
        if quantity == 0 or quantity > passive.shown or quantity > aggressor.open:
            self.fail(f"gseq {self.gseq}: fill of {quantity}, resting shows {passive.shown}, "
                      f"aggressor has {aggressor.open}")
        for order in (aggressor, passive):
            order.open -= quantity
            order.filled += quantity
            if order.open == 0:
                order.terminals += 1
        passive.shown -= quantity
        if aggressor.handle in self.resting:
            aggressor.shown -= quantity
        if report.leaves != aggressor.open or report.match_or_leaves2 != passive.open:
            self.fail(f"gseq {self.gseq}: leaves {report.leaves} and {report.match_or_leaves2}, expected "
                      f"{aggressor.open} and {passive.open}")
        self.trades.append((report.price, quantity, bool(report.aggressor)))
        for order in (passive, aggressor):
            if order.handle not in self.resting or self.resting[order.handle] is not order:
                continue
            if order.open == 0:
                self.unlink(order)
            elif order.shown == 0:
                # Refresh to the tail of the level
                queue = self.queue(order)
                queue.remove(order.handle)
                queue.append(order.handle)
                order.show()

    def cancel(self, msg, report):
        resting = self.resting.get(report.handle)
        aggressor = self.aggressor
        remainder = report.reason in REMAINDER_REASONS or (report.reason == Rsn.STP and report.clordid != 0)
        # A replace that kept its place and found no map room cancels the resting order whole
        if remainder and not self.kept_place:
            order = aggressor
            if order is None:
                self.fail(f"gseq {self.gseq}: remainder cancel ({Rsn(report.reason).name}) without an order")
                return
            if order.handle in self.resting and self.resting[order.handle] is order:
                self.fail(f"gseq {self.gseq}: remainder cancel of an order that rests")
        else:
            order = resting
            if order is None:
                self.fail(f"gseq {self.gseq}: cancel ({Rsn(report.reason).name}) of handle {report.handle}, "
                          f"which is not resting")
                return
            self.unlink(order)
        if report.quantity != order.open:
            self.fail(f"gseq {self.gseq}: cancel of {report.quantity}, {order.open} open")
        order.cancelled += order.open
        order.open = 0
        order.terminals += 1

    def settle_aggressor(self):
        order = self.aggressor
        if order is None or order.open == 0 or self.kept_place:
            return
        if order.handle is None or order.handle in self.resting:
            self.fail(f"gseq {self.gseq}: remainder of {order.open} left without a free handle to rest on")
            return
        if order.price is None:
            self.fail(f"gseq {self.gseq}: market remainder of {order.open} left uncancelled")
            return
        self.rest(order)

    def check_crossed(self):
        for instrument, state in self.states.items():
            if state != InstrState.CONTINUOUS:
                continue
            bid, ask = self.best(instrument, Side.BUY), self.best(instrument, Side.SELL)
            if bid is not None and ask is not None and bid >= ask:
                self.fail(f"gseq {self.gseq}: instrument {instrument} crossed in continuous trading, "
                          f"bid {bid} ask {ask}")

    def finish(self):
        for order in self.orders:
            if order.quantity != order.filled + order.open + order.cancelled:
                self.fail(f"order {order.session}/{order.clordid}: quantity {order.quantity} is not filled "
                          f"{order.filled} + open {order.open} + cancelled {order.cancelled}")
            if order.terminals != (0 if order.open else 1):
                self.fail(f"order {order.session}/{order.clordid}: {order.terminals} terminal outcomes")


def check_trades(journal_trades, md, reports, lossy):
    """Both sides of every trade: the journal, the market data and the two reports (or one self-fill)."""
    errors = []
    # An uncross gives no trade message, so market data carries the trades of aggressors only
    md_trades = [(m.price, m.quantity) for m in md if m.mtype == Md.TRADE]
    if md_trades != [(price, quantity) for price, quantity, aggressor in journal_trades if aggressor]:
        errors.append(f"{len(md_trades)} md trades and {len(journal_trades)} journal trades do not match")
    if lossy:
        return errors
    by_match = {}
    self_fills = 0
    for port, port_reports in enumerate(reports):
        for report in port_reports:
            if report.rtype == Rtype.FILL:
                by_match.setdefault(report.match_or_leaves2, []).append(report)
            elif report.rtype == Rtype.FILL_SELF:
                self_fills += 1
    # The aggressor bit is clear on both sides of an uncross fill
    for number, pair in sorted(by_match.items()):
        if len(pair) != 2 or len({r.side for r in pair}) != 2 or sum(r.aggressor for r in pair) > 1 \
                or len({(r.price, r.quantity, r.instrument) for r in pair}) != 1:
            seen = [(r.session, r.aggressor, r.side, r.price, r.quantity) for r in pair]
            errors.append(f"match {number}: reports {seen} are not the two sides of one trade")
            break
    if len(by_match) + self_fills != len(journal_trades):
        errors.append(f"{len(by_match)} matched pairs and {self_fills} self-fills for {len(journal_trades)} trades")
    return errors


def check_md_numbers(md):
    for index, msg in enumerate(md):
        if msg.seq != (index + 1) & MASK32:
            return [f"md message {index + 1} numbered {msg.seq}"]
    return []


class SnapshotBook:
    """Rebuilds the displayed books from the level stream and checks every snapshot against it."""

    def __init__(self, depth):
        self.depth = depth
        self.book = {}
        self.consumer = {}
        self.errors = []
        self.snapshots = 0
        self.started = set()
        self.bounds = {}  # (instrument, side) -> worst price a consumer knows exactly, None for the whole side

    def top(self, book, instrument, side):
        prices = book.get((instrument, side), {})
        order = sorted(prices, reverse=side == Side.BUY)
        return [(price, prices[price]) for price in order[:self.depth]]

    def feed(self, md):
        pending = None
        for msg in md:
            key = (msg.instrument, msg.side)
            if msg.mtype == Md.LEVEL:
                for book in (self.book, self.consumer):
                    if book is self.consumer and msg.instrument not in self.started:
                        continue
                    prices = book.setdefault(key, {})
                    if msg.quantity:
                        prices[msg.price] = msg.quantity
                    else:
                        prices.pop(msg.price, None)
            elif msg.mtype == Md.SNAP_BEGIN:
                if pending is not None:
                    self.errors.append(f"md {msg.seq}: snapshot begins inside another")
                pending = (msg, [])
            elif msg.mtype == Md.SNAP_LEVEL:
                if pending is None or msg.instrument != pending[0].instrument:
                    self.errors.append(f"md {msg.seq}: snapshot level outside its snapshot")
                else:
                    pending[1].append(msg)
            elif msg.mtype == Md.SNAP_END:
                if pending is None:
                    self.errors.append(f"md {msg.seq}: snapshot end without a begin")
                    continue
                self.snapshot(pending[0], pending[1], msg)
                pending = None
        return self.errors

    def snapshot(self, begin, levels, end):
        self.snapshots += 1
        instrument = begin.instrument
        bids = [(m.price, m.quantity) for m in levels if m.side == Side.BUY]
        asks = [(m.price, m.quantity) for m in levels if m.side == Side.SELL]
        sides = [m.side for m in levels]
        if sides != sorted(sides):
            self.errors.append(f"snapshot of {instrument} at md {begin.seq}: asks before bids")
        if end.quantity != len(levels) or end.instrument != instrument:
            self.errors.append(f"snapshot of {instrument} at md {begin.seq}: end counts {end.quantity}, "
                               f"{len(levels)} levels sent")
        for side, got in ((Side.BUY, bids), (Side.SELL, asks)):
            want = self.top(self.book, instrument, side)
            if got != want:
                self.errors.append(f"snapshot of {instrument} side {side} at md {begin.seq}: {got}, the level "
                                   f"stream gives {want}")
            self.consumer[(instrument, side)] = dict(got)
            self.bounds[(instrument, side)] = got[-1][0] if len(got) == self.depth else None
        self.started.add(instrument)

    def compare_consumer(self):
        """Every level that a snapshot consumer knows holds the quantity of the full stream."""
        errors = []
        for (instrument, side), prices in self.consumer.items():
            full = self.book.get((instrument, side), {})
            for price, quantity in prices.items():
                if full.get(price) != quantity:
                    errors.append(f"instrument {instrument} side {side}: consumer holds {quantity} at {price}, "
                                  f"stream {full.get(price)}")
                    break
            if prices and full:
                best = max if side == Side.BUY else min
                if best(prices) != best(full):
                    errors.append(f"instrument {instrument} side {side}: consumer best {best(prices)}, "
                                  f"stream best {best(full)}")
        return errors


def known_range(side, bound, prices):
    """The levels of prices that lie at or better than bound."""
    if bound is None:
        return dict(prices)
    return {p: q for p, q in prices.items() if (p >= bound if side == Side.BUY else p <= bound)}


def model_displayed(model):
    """Displayed levels of the model's books as {(instrument, side): {price: quantity}}."""
    book = model.book
    if hasattr(book, "displayed_qty"):
        return {key: {price: book.displayed_qty(key[0], key[1], price) for price in prices}
                for key, prices in book.levels.items()}
    result = {}
    for (instrument, side), prices in book.levels.items():
        for price, queue in prices.items():
            if queue:
                shown = sum(getattr(book.orders[h], "displayed", book.orders[h].open) for h in queue)
                result.setdefault((instrument, side), {})[price] = shown
    return result


# Journal ahead of reports and market data

def report_key(report):
    """Fields that tie a report to the journal record of its outcome."""
    kind = report.rtype
    if kind in (Rtype.MASS_DONE, Rtype.SESSION):
        return (report.session, kind, report.quantity)
    if kind == Rtype.REJECTED:
        return (report.session, kind, report.reason, report.clordid, report.quantity)
    return (report.session, kind, report.reason, report.clordid, report.handle, report.quantity)


def journal_outcomes(journal):
    """Outcome records of the seen journal as (report, cycle taken), with compacted cancels written out and
    timed by their trade record, and the trade records alone in match number order."""
    outcomes, trades = [], []
    group = []

    def flush():
        taken = {id(report): edge for report, edge in group}
        last = None
        for report in expand_compacted([report for report, _ in group]):
            last = taken.get(id(report), last)
            outcomes.append((report, last))
        group.clear()

    for record, edge in journal:
        if record.is_input:
            flush()
            continue
        group.append((record.report, edge))
        if record.report.rtype == Rtype.JNL_TRADE:
            trades.append((record.report, edge))
    flush()
    return outcomes, trades


def check_journal_first(journal, reports, md, md_positions):
    """No report and no market data message leaves before the journal has taken the record of its outcome.

    journal holds (record, cycle of its last beat), reports one list a port of (report, cycle of its first beat),
    md (message, cycle of its first beat), and md_positions the number of journal records written before each
    market data message, from the model, or None when the model could not be built.
    """
    errors = []
    outcomes, trades = journal_outcomes(journal)
    by_session = {}
    for report, edge in outcomes:
        if report.rtype not in (Rtype.JNL_TRADE, Rtype.JNL_STATE):
            by_session.setdefault(report.session, []).append((report_key(report), report, edge))

    for port, port_reports in enumerate(reports):
        cursor = 0
        self_cursor = 0
        candidates = by_session.get(port, [])
        for report, edge in port_reports:
            label = f"port {port} report {report.seq} ({Rtype(report.rtype).name})"
            if report.rtype == Rtype.FILL:
                number = report.match_or_leaves2
                if not 1 <= number <= len(trades):
                    errors.append(f"{label} at cycle {edge}: match {number} has no trade record in the journal")
                    continue
                trade, taken = trades[number - 1]
                if port not in (trade.session, trade.other_session) or (trade.price, trade.quantity) != (
                        report.price, report.quantity):
                    errors.append(f"{label}: match {number} is trade record {trade} in the journal")
                    continue
            elif report.rtype == Rtype.FILL_SELF:
                found = None
                while self_cursor < len(trades):
                    trade, taken = trades[self_cursor]
                    self_cursor += 1
                    if (trade.session, trade.other_session, trade.clordid, trade.handle, trade.quantity) == (
                            port, port, report.clordid, report.handle, report.quantity):
                        found = taken
                        break
                if found is None:
                    errors.append(f"{label} at cycle {edge}: no self-fill trade record in the journal")
                    continue
                taken = found
            else:
                # The disconnected report stands in for the slow-consumer event's session report
                key = report_key(report)
                if report.rtype == Rtype.DISCONNECTED:
                    key = (port, Rtype.SESSION, Ev.SLOW_CONSUMER)
                position = next((i for i in range(cursor, len(candidates)) if candidates[i][0] == key), None)
                if position is None:
                    errors.append(f"{label} at cycle {edge}: no journal record of its outcome {key}")
                    continue
                cursor = position + 1
                taken = candidates[position][2]
            if edge <= taken:
                errors.append(f"{label} left at cycle {edge}, its journal record was taken at cycle {taken}")
        if len(errors) > 12:
            break

    if md_positions is None:
        errors.append("market data not checked against the journal, the model was not built")
        return errors
    for index, ((msg, edge), position) in enumerate(zip(md, md_positions)):
        if position == 0:
            continue
        if position > len(journal):
            errors.append(f"md message {index + 1} ({Md(msg.mtype).name}) at cycle {edge}: its outcome is journal "
                          f"record {position}, and the journal holds {len(journal)}")
        elif edge <= journal[position - 1][1]:
            errors.append(f"md message {index + 1} ({Md(msg.mtype).name}) left at cycle {edge}, journal record "
                          f"{position} of its outcome was taken at cycle {journal[position - 1][1]}")
        if len(errors) > 12:
            break
    return errors

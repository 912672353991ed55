"""Top-level pace tests of further fills across short levels and around resting self-trade cancels."""

import pyuvm

from common.ame_tb import rng as seeded
from model.codes import Oc, OrdType, Rsn, Rtype, Side, Stp, Tif
from model.layouts import SessionCfg
from tb_top import BUILD
from tb_top_bounds import FILL_BUDGET, BoundTest, item_outcomes, item_records
from tb_top_pace import BUY, IOC, LIMIT, MARKET, MARKET_IOC, SELL, STP_GROUP, paced_gaps

PACE_FILE = BUILD / "PerfTest" / "move_pace.txt"

# Sessions 0 to 3 have no STP group. Session 5 rests the group's orders, and 4, 6 and 7 sweep with each action.
OTHER_PORTS = (0, 1, 2)
PLAIN_PORT = 3
CANCEL_RESTING_PORT = 4
GROUP_PORT = 5
CANCEL_AGGRESSOR_PORT = 6
CANCEL_BOTH_PORT = 7
CONFIGS = {CANCEL_RESTING_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_RESTING),
           GROUP_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_RESTING),
           CANCEL_AGGRESSOR_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_AGGRESSOR),
           CANCEL_BOTH_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_BOTH)}

# Mirrored prices are reflected about this price, so asks from 190 become bids from 210
MIRROR = 200


def shape(name, side, book, aggressor, price, quantity, fields, fills, cancels=0):
    """One sweep: the resting side's book as (price, quantity, display, session) in time order, the aggressor's
    session, limit price (0 for a market order), quantity and fields, and the trade records and resting
    self-trade cancels it must give."""
    return dict(name=name, side=side, book=book, aggressor=aggressor, price=price, quantity=quantity,
                fields=fields, fills=fills, cancels=cancels)


def mirrored(sweep):
    """The same sweep on the other side of the book."""
    book = [(2 * MIRROR - price, quantity, display, session) for price, quantity, display, session in sweep["book"]]
    price = 2 * MIRROR - sweep["price"] if sweep["price"] else 0
    return dict(sweep, name=f"{sweep['name']}_mirrored", side=BUY if sweep["side"] == SELL else SELL, book=book,
                price=price)


def with_mirrors(*sweeps):
    return tuple(found for sweep in sweeps for found in (sweep, mirrored(sweep)))


def group_of(port):
    return CONFIGS.get(port, SessionCfg()).stp_group


def expected_sweep(sweep):
    """Trades and resting cancels of a sweep worked out from the matching rules alone, as ("fill", price,
    quantity, resting session) and ("cancel", price, quantity, resting session), with the reason of the
    aggressor's remainder cancel (None when nothing is cancelled)."""
    side, port = sweep["side"], sweep["aggressor"]
    market = sweep["fields"].get("ord_type") == OrdType.MARKET
    levels = {}
    for price, quantity, display, session in sweep["book"]:
        shown = min(display, quantity) if display else quantity
        levels.setdefault(price, []).append([shown, quantity - shown, display, session])
    group = group_of(port)
    action = CONFIGS[port].stp_action if group else None

    events = []
    left = sweep["quantity"]
    stopped = False
    for price in sorted(levels, reverse=side == BUY):
        if not market and (price > sweep["price"] if side == SELL else price < sweep["price"]):
            break
        queue = levels[price]
        while queue and left and not stopped:
            shown, hidden, display, session = queue[0]
            if group and group_of(session) == group:
                if action in (Stp.CANCEL_RESTING, Stp.CANCEL_BOTH):
                    events.append(("cancel", price, shown + hidden, session))
                    queue.pop(0)
                stopped = action != Stp.CANCEL_RESTING
                continue
            taken = min(left, shown)
            events.append(("fill", price, taken, session))
            left -= taken
            queue[0][0] -= taken
            if queue[0][0]:
                continue
            queue.pop(0)
            if hidden:
                queue.append([min(display, hidden), hidden - min(display, hidden), display, session])
        if stopped or not left:
            break

    if not left:
        reason = None
    elif stopped:
        reason = Rsn.STP
    elif market:
        reason = Rsn.MARKET_REMAINDER
    elif sweep["fields"].get("tif") == Tif.IOC:
        reason = Rsn.IOC_REMAINDER
    else:
        reason = None
    return events, reason


def describe(sweep):
    kind = "market" if sweep["fields"].get("ord_type") == OrdType.MARKET else f"limit {sweep['price']}"
    tif = "IOC" if sweep["fields"].get("tif") == Tif.IOC else "day"
    orders = ", ".join(f"{quantity}{f' showing {display}' if display else ''} at {price} (session {session})"
                       for price, quantity, display, session in sweep["book"])
    return (f"{Side(sweep['side']).name} side {orders}, swept by a {kind} {tif} "
            f"{Side(BUY if sweep['side'] == SELL else SELL).name} of {sweep['quantity']} from session "
            f"{sweep['aggressor']}")


class MovePaceTest(BoundTest):
    """Rests each book on an instrument of its own, one order after another so that time order is the order
    given, sweeps it with one aggressor, and checks the trades and resting self-trade cancels against our own
    working of the book. Every further trade record must reach the journal port at most 4 cycles after the one
    before, plus 4 for each resting self-trade cancel between the two, with every output ready. The gaps at the
    book output are recorded beside them."""

    FIGURE_FILE = PACE_FILE
    PORTS = tuple(range(8))
    CONFIGS = CONFIGS
    SHAPES = ()

    async def body(self, env):
        self.sweeps = self.draw_sweeps()
        self.INSTRUMENTS = tuple(range(len(self.sweeps)))
        self.late = []
        await super().body(env)

    def draw_sweeps(self):
        return list(self.SHAPES)

    async def scenario(self, env):
        for port in self.PORTS:
            env.gateways[port].gap = (0, 0)
        for instrument, sweep in enumerate(self.sweeps):
            await self.rest_book(env, sweep, instrument)
            await self.sweep(env, sweep, instrument)
        self.summary(env)

    async def rest_book(self, env, sweep, instrument):
        for price, quantity, display, session in sweep["book"]:
            self.order(env, session, sweep["side"], price, quantity, instrument, display=display)
            while env.gateways[session].busy:
                await env.cycles(1)
            await env.cycles(2)
        await env.quiesce()

    async def sweep(self, env, sweep, instrument):
        name, port = sweep["name"], sweep["aggressor"]
        journal_start = len(env.jnl.frames)
        book_start = len(self.outcomes)
        side = BUY if sweep["side"] == SELL else SELL
        clordid = self.order(env, port, side, sweep["price"], sweep["quantity"], instrument, **sweep["fields"])
        while env.gateways[port].busy:
            await env.cycles(1)
        await env.cycles(300)
        await env.quiesce()

        _, records = item_records(env, journal_start, lambda item: not item.is_event and item.port == port
                                  and item.message().clordid == clordid)
        self.check_records(sweep, records)
        journal = []
        for report, frame in records:
            if report.rtype == Rtype.JNL_TRADE:
                journal.append((Oc.FILL, frame.first))
            elif report.rtype == Rtype.CANCELLED and report.session != port and report.reason == Rsn.STP:
                journal.append((Oc.CANCELLED, frame.first))
        book = [(kind, edge) for kind, edge in item_outcomes(self.outcomes, book_start)
                if kind in (Oc.FILL, Oc.CANCELLED)]
        self.measure(env, sweep, journal, book)

    def check_records(self, sweep, records):
        """The trades and resting cancels in order, and the end of the aggressor's remainder."""
        name, port = sweep["name"], sweep["aggressor"]
        want, reason = expected_sweep(sweep)
        seen = []
        for report, _ in records:
            if report.rtype == Rtype.JNL_TRADE:
                seen.append(("fill", report.price, report.quantity, report.other_session))
            elif report.rtype == Rtype.CANCELLED and report.session != port:
                seen.append(("cancel", report.price, report.quantity, report.session))
        self.errors.expect(seen == want, f"{name}: trades and resting cancels {seen}, expected {want}")
        fills = sum(kind == "fill" for kind, *_ in want)
        cancels = sum(kind == "cancel" for kind, *_ in want)
        if sweep["fills"] is not None:
            self.errors.expect((fills, cancels) == (sweep["fills"], sweep["cancels"]),
                               f"{name}: the rules give {fills} fills and {cancels} cancels, the shape "
                               f"{sweep['fills']} and {sweep['cancels']}")

        # A remainder cancel right after a trade folds into that trade's record
        trades = [report for report, _ in records if report.rtype == Rtype.JNL_TRADE]
        own = [report.reason for report, _ in records if report.rtype == Rtype.CANCELLED and report.session == port]
        folded = reason is not None and bool(want) and want[-1][0] == "fill"
        want_end = (int(reason) if folded else 0, [int(reason)] if reason is not None and not folded else [])
        seen_end = (trades[-1].reason if trades else 0, own)
        self.errors.expect(seen_end == want_end, f"{name}: last trade reason and own cancels {seen_end}, "
                                                 f"expected {want_end}")

    def measure(self, env, sweep, journal, book):
        name = sweep["name"]
        for where, outcomes in (("journal", journal), ("book", book)):
            found = paced_gaps(outcomes)
            if not found:
                continue
            excess = [gap - FILL_BUDGET * cancelled for gap, cancelled in found]
            env.log.info("%s: fill gaps %s %s, resting cancels between %s", name,
                         "on the journal" if where == "journal" else "at the book output",
                         [gap for gap, _ in found], [cancelled for _, cancelled in found])
            self.note(env, sweep, where, found, excess)

    def note(self, env, sweep, where, found, excess):
        name = sweep["name"]
        if where == "journal":
            self.figure(f"{name}_journal_cycles_per_fill_worst", max(excess), FILL_BUDGET)
            self.figure(f"{name}_fills", len(found) + 1)
        else:
            self.figure(f"{name}_book_cycles_per_fill_worst", max(excess))

    def summary(self, env):
        pass


# Level moves onto an iceberg head


@pyuvm.test()
class IcebergAfterShortLevelTest(MovePaceTest):
    """Sweeps from a session outside any STP group that leave a short level for a level of one plain order and
    then reach a level headed by an iceberg. The level before the one-order level either ends with a plain order
    that has been read but not yet taken or ends with an iceberg's last slice. A random book of five short levels
    mixing plain orders and an iceberg, swept by a market IOC, follows. Each book is also swept on the other
    side."""

    SHAPES = with_mirrors(
        shape("two_plain_then_one", SELL,
              [(200, 1, 0, 0), (200, 1, 0, 1), (201, 2, 0, 2), (202, 6, 3, 0)],
              PLAIN_PORT, 0, 10, MARKET, 5),
        shape("last_slice_then_one", SELL,
              [(200, 2, 1, 0), (200, 1, 0, 1), (201, 1, 0, 2), (202, 5, 1, 0)],
              PLAIN_PORT, 0, 9, MARKET, 9),
        shape("mixed_short_levels", BUY,
              [(210, 1, 0, 0), (210, 2, 0, 1), (209, 1, 0, 2), (208, 1, 0, 0), (208, 3, 2, 1), (208, 1, 0, 2)],
              PLAIN_PORT, 0, 9, MARKET_IOC, 7),
    )


# Resting self-trade cancels


@pyuvm.test()
class FillBeforeRestingCancelTest(MovePaceTest):
    """A market IOC from a session that cancels resting orders of its group, over asks of 1 at 190 and 2 at 191,
    then at 192 an iceberg of the group and a plain ask. The fill at 191 empties its level ahead of the group's
    iceberg, which is cancelled before the fill at 192. Also swept on the bid side."""

    SHAPES = with_mirrors(
        shape("fill_before_iceberg_cancel", SELL,
              [(190, 1, 0, 0), (191, 2, 0, 1), (192, 6, 4, GROUP_PORT), (192, 1, 0, 2)],
              CANCEL_RESTING_PORT, 0, 60, MARKET_IOC, 3, cancels=1),
    )


@pyuvm.test()
class RestingCancelMoveTest(MovePaceTest):
    """Sweeps from a session that cancels resting orders of its group, where a level move lands on orders of the
    group that are cancelled one after another before the sweep fills on: two plain bids of the group ahead of an
    iceberg at 209 after a bid at 210, taken by a limit IOC, and a level move onto a plain bid of the group and,
    two fills later, a move onto an iceberg of the group, taken by a market sell. Each book is also swept on the
    other side."""

    SHAPES = with_mirrors(
        shape("two_cancels_after_move", BUY,
              [(210, 2, 0, 0), (209, 2, 0, GROUP_PORT), (209, 2, 0, GROUP_PORT), (209, 3, 1, 1)],
              CANCEL_RESTING_PORT, 209, 60, IOC, 4, cancels=2),
        shape("cancels_at_two_moves", BUY,
              [(210, 2, 0, 0), (209, 2, 0, GROUP_PORT), (209, 2, 0, 1), (209, 2, 0, 2), (208, 6, 2, GROUP_PORT),
               (208, 2, 0, 0), (207, 2, 0, 1)],
              CANCEL_RESTING_PORT, 0, 40, MARKET, 5, cancels=2),
    )


# Random short books


def draw_sweep(rng, number):
    """A book of two to six short levels mixing plain orders and icebergs, from sessions outside any group and,
    in half the books, from the group's session, swept by a market, market IOC or limit IOC order from a session
    with no group or with one of the three actions."""
    side = rng.choice((BUY, SELL))
    step = -1 if side == BUY else 1
    with_group = rng.random() < 0.5
    price = MIRROR + rng.randint(-10, 10)
    book = []
    for _ in range(rng.randint(2, 6)):
        for _ in range(rng.choice((1, 1, 2, 2, 3))):
            session = GROUP_PORT if with_group and rng.random() < 0.3 else rng.choice(OTHER_PORTS)
            if rng.random() < 0.4:
                display = rng.randint(1, 3)
                book.append((price, rng.randint(display + 1, 3 * display), display, session))
            else:
                book.append((price, rng.randint(1, 3), 0, session))
        price += step * rng.choice((1, 1, 1, 2, 5))

    aggressor = rng.choice((PLAIN_PORT, PLAIN_PORT, CANCEL_RESTING_PORT, CANCEL_AGGRESSOR_PORT, CANCEL_BOTH_PORT))
    total = sum(quantity for _, quantity, _, _ in book)
    quantity = total + rng.randint(0, 3) if rng.random() < 0.6 else rng.randint(1, total)
    kind = rng.choice(("market", "market_ioc", "ioc"))
    fields = {"market": MARKET, "market_ioc": MARKET_IOC, "ioc": IOC}[kind]
    limit = 0
    if kind == "ioc":
        prices = sorted({price for price, *_ in book}, reverse=side == BUY)
        limit = rng.choice(prices + [prices[-1] + step * 3])
    return shape(f"short_book_{number}", side, book, aggressor, limit, quantity, fields, None)


@pyuvm.test()
class ShortBookPaceRandomTest(MovePaceTest):
    """48 random books of two to six short levels mixing plain orders and icebergs, half of them with orders of
    the aggressors' STP group, swept by market and limit IOC orders from sessions with no group and with each
    of the three actions. Every further fill of every book is held to the same allowance, and each late one is
    logged with its book."""

    BOOKS = 48

    def draw_sweeps(self):
        rng = seeded(type(self).__name__)
        return [draw_sweep(rng, number) for number in range(self.BOOKS)]

    async def body(self, env):
        self.journal_excess = []
        self.book_excess = []
        await super().body(env)

    def note(self, env, sweep, where, found, excess):
        if where == "book":
            self.book_excess += excess
            return
        self.journal_excess += excess
        if max(excess) > FILL_BUDGET:
            self.late.append(sweep["name"])
            env.log.info("%s late on the journal, gaps %s, cancels between %s: %s", sweep["name"],
                         [gap for gap, _ in found], [cancelled for _, cancelled in found], describe(sweep))

    def summary(self, env):
        env.log.info("books with a late fill: %s", self.late)
        self.figure("short_books", len(self.sweeps))
        self.figure("short_books_further_fills", len(self.journal_excess))
        self.figure("short_books_with_late_fills", len(self.late))
        self.figure("short_books_late_fills", sum(excess > FILL_BUDGET for excess in self.journal_excess))
        self.figure("short_books_book_cycles_per_fill_worst", max(self.book_excess, default=0))
        self.figure("short_books_journal_cycles_per_fill_worst", max(self.journal_excess, default=0), FILL_BUDGET)

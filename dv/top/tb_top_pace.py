"""Top-level pace tests of sweeps over short levels, icebergs and self-trade stops."""

import os

import pyuvm

from model.codes import Oc, OrdType, Rsn, Rtype, Side, Stp, Tif
from model.layouts import SessionCfg
from tb_top import BUILD, wait_sent
from tb_top_bounds import FILL_BUDGET, BoundTest, item_outcomes, item_records

BUY, SELL = Side.BUY, Side.SELL
# Both builds run these tests side by side, so each writes a figure file of its own
PACE_FILE = BUILD / "PerfTest" / f"pace_{os.environ.get('AME_FEATURES', '1111')}.txt"
STP_GROUP = 5

# Who sends a book entry: a session outside any STP group, a session of the aggressors' group, or a session
# outside the group that hits the book with an opposite order before the measured sweep
OTHER, GROUP, HIT = "other", "group", "hit"

OTHER_PORTS = (0, 1, 2)
HIT_PORT = 3
CANCEL_RESTING_PORT = 4
CANCEL_BOTH_PORT = 5
GROUP_PORT = 6
CANCEL_AGGRESSOR_PORT = 7
STP_CONFIGS = {CANCEL_RESTING_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_RESTING),
               CANCEL_BOTH_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_BOTH),
               GROUP_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_RESTING),
               CANCEL_AGGRESSOR_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_AGGRESSOR)}

LIMIT = {}
IOC = dict(tif=Tif.IOC)
MARKET = dict(ord_type=OrdType.MARKET)
MARKET_IOC = dict(ord_type=OrdType.MARKET, tif=Tif.IOC)


def shape(name, instrument, side, book, aggressor, price, quantity, fields, fills, cancels=0, last_reason=None):
    """One sweep: the book as (price, quantity, display, who) in time order on the resting side, the aggressor's
    port, price, quantity and fields, and the trade records and resting self-trade cancels it must give."""
    return dict(name=name, instrument=instrument, side=side, book=book, aggressor=aggressor, price=price,
                quantity=quantity, fields=fields, fills=fills, cancels=cancels, last_reason=last_reason)


def plain(price, quantity=2, who=OTHER):
    return (price, quantity, 0, who)


def iceberg(price, quantity, display, who=OTHER):
    return (price, quantity, display, who)


def hit(price, quantity):
    return (price, quantity, 0, HIT)


def paced_gaps(outcomes):
    """(gap, cancels) of every further fill in a list of (kind, edge): the cycles since the fill before it and the
    resting cancels between the two."""
    found = []
    last = None
    cancels = 0
    for kind, edge in outcomes:
        if kind == Oc.CANCELLED:
            cancels += 1
        elif kind == Oc.FILL:
            if last is not None:
                found.append((edge - last, cancels))
            last = edge
            cancels = 0
    return found


class PaceTest(BoundTest):
    """Rests each book on an instrument of its own, sweeps it with one aggressor and checks the trade records and
    self-trade cancels of the sweep. Every further fill must reach the journal port at most 4 cycles after the
    fill before it, plus 4 for each resting self-trade cancel between the two, with every output ready. The gaps
    at the book output are recorded too, without a target, because the figure is taken on the journal port."""

    FIGURE_FILE = PACE_FILE
    PORTS = tuple(range(8))
    SHAPES = ()

    async def body(self, env):
        self.INSTRUMENTS = tuple(sweep["instrument"] for sweep in self.SHAPES)
        await super().body(env)

    async def scenario(self, env):
        self.worst = []
        for sweep in self.SHAPES:
            await self.rest_book(env, sweep)
            await self.sweep(env, sweep)
        env.log.info("%s: worst gap less the cancel allowance on the journal port %d cycles",
                     type(self).__name__, max(self.worst, default=0))

    async def rest_book(self, env, sweep):
        opposite = BUY if sweep["side"] == SELL else SELL
        for index, (price, quantity, display, who) in enumerate(sweep["book"]):
            if who == HIT:
                await self.rest(env, HIT_PORT, opposite, price, quantity, sweep["instrument"])
                continue
            port = GROUP_PORT if who == GROUP else OTHER_PORTS[index % len(OTHER_PORTS)]
            await self.rest(env, port, sweep["side"], price, quantity, sweep["instrument"], display=display)
        await env.quiesce()

    async def sweep(self, env, sweep):
        name, port = sweep["name"], sweep["aggressor"]
        journal_start = len(env.jnl.frames)
        book_start = len(self.outcomes)
        side = BUY if sweep["side"] == SELL else SELL
        clordid = self.order(env, port, side, sweep["price"], sweep["quantity"], sweep["instrument"],
                             **sweep["fields"])
        await wait_sent(env, (port,))
        await env.cycles(300)
        await env.quiesce()

        _, records = item_records(env, journal_start, lambda item: not item.is_event and item.port == port
                                  and item.message().clordid == clordid)
        journal = []
        for report, frame in records:
            if report.rtype == Rtype.JNL_TRADE:
                journal.append((Oc.FILL, frame.first))
            elif report.rtype == Rtype.CANCELLED and report.session != port and report.reason == Rsn.STP:
                journal.append((Oc.CANCELLED, frame.first))
        trades = [report for report, _ in records if report.rtype == Rtype.JNL_TRADE]
        cancels = sum(kind == Oc.CANCELLED for kind, _ in journal)
        book = [(kind, edge) for kind, edge in item_outcomes(self.outcomes, book_start)
                if kind in (Oc.FILL, Oc.CANCELLED)]

        # Functional checks beyond the model
        book_fills = sum(kind == Oc.FILL for kind, _ in book)
        self.errors.expect(len(trades) == sweep["fills"] and book_fills == sweep["fills"],
                           f"{name}: {len(trades)} trade records and {book_fills} fills at the book output, "
                           f"expected {sweep['fills']}")
        self.errors.expect(cancels == sweep["cancels"], f"{name}: {cancels} resting self-trade cancels, expected "
                                                        f"{sweep['cancels']}")
        if sweep["last_reason"] is not None:
            seen = trades[-1].reason if trades else None
            self.errors.expect(seen == sweep["last_reason"], f"{name}: last trade record carries reason {seen}, "
                                                             f"expected {int(sweep['last_reason'])}")
        if len(trades) < 2:
            return

        for where, outcomes in (("journal", journal), ("book", book)):
            found = paced_gaps(outcomes)
            excess = [gap - FILL_BUDGET * cancelled for gap, cancelled in found]
            env.log.info("%s: fill gaps %s %s, resting cancels between %s", name,
                         "on the journal" if where == "journal" else "at the book output",
                         [gap for gap, _ in found], [cancelled for _, cancelled in found])
            if where == "journal":
                self.figure(f"pace_{name}_journal_cycles_per_fill_worst", max(excess), FILL_BUDGET)
                self.figure(f"pace_{name}_journal_last_fill_gap", excess[-1], FILL_BUDGET)
                self.worst.append(max(excess))
            else:
                self.figure(f"pace_{name}_book_cycles_per_fill_worst", max(excess))
        self.figure(f"pace_{name}_fills", len(trades))


# Self-trade stops


@pyuvm.test()
class StpIcebergStopTest(PaceTest):
    """Market IOC sells from a session that cancels itself on a self-trade, over bids of 2 lots from other
    sessions, stopped by an order of its own group: an iceberg heading the next level, an iceberg behind the last
    bid filled in its level, a plain bid that an iceberg refreshes behind, and a plain bid heading the level after
    an iceberg filled out in two slices."""

    CONFIGS = STP_CONFIGS
    SHAPES = (
        shape("stop_iceberg_next_level", 0, BUY,
              [plain(price) for price in range(210, 202, -1)] + [iceberg(202, 6, 2, GROUP)],
              CANCEL_AGGRESSOR_PORT, 0, 40, MARKET_IOC, 8, last_reason=Rsn.STP),
        shape("stop_iceberg_in_level", 1, BUY,
              [plain(price) for price in range(210, 202, -1)] + [iceberg(203, 6, 2, GROUP)],
              CANCEL_AGGRESSOR_PORT, 0, 40, MARKET_IOC, 8, last_reason=Rsn.STP),
        shape("stop_behind_refreshed_iceberg", 2, BUY,
              [plain(price) for price in range(210, 204, -1)] + [iceberg(204, 4, 2), plain(204, 2, GROUP)],
              CANCEL_AGGRESSOR_PORT, 0, 40, MARKET_IOC, 7, last_reason=Rsn.STP),
        shape("stop_after_iceberg_level", 3, BUY,
              [plain(price) for price in range(210, 204, -1)] + [iceberg(204, 4, 2), plain(203, 2, GROUP)],
              CANCEL_AGGRESSOR_PORT, 0, 40, MARKET_IOC, 8, last_reason=Rsn.STP),
    )


@pyuvm.test()
class StpDeepLevelStopTest(PaceTest):
    """Sells stopped by a bid of their own group that heads the level after levels of two and of three orders,
    for an aggressor that cancels itself and one that cancels both, with market and limit IOC aggressors."""

    CONFIGS = STP_CONFIGS
    SHAPES = (
        shape("stop_after_two", 4, BUY,
              [plain(210), plain(209), plain(209), plain(208), plain(208), plain(207, 2, GROUP)],
              CANCEL_AGGRESSOR_PORT, 0, 40, MARKET_IOC, 5, last_reason=Rsn.STP),
        shape("stop_after_three", 5, BUY,
              [plain(210), plain(210), plain(210), plain(209), plain(209), plain(209), plain(208, 2, GROUP)],
              CANCEL_AGGRESSOR_PORT, 200, 40, IOC, 6, last_reason=Rsn.STP),
        shape("stop_after_three_cancel_both", 6, BUY,
              [plain(210), plain(210), plain(210), plain(209), plain(209), plain(209), plain(208, 2, GROUP)],
              CANCEL_BOTH_PORT, 0, 40, MARKET_IOC, 6, cancels=1, last_reason=Rsn.NONE),
        shape("stop_behind_three_cancel_both", 7, BUY,
              [plain(210), plain(209), plain(209), plain(209), plain(209, 2, GROUP)],
              CANCEL_BOTH_PORT, 0, 40, MARKET_IOC, 4, cancels=1, last_reason=Rsn.NONE),
    )


@pyuvm.test()
class StpAskStopTest(PaceTest):
    """Buys from sessions of one STP group over asks of one order a level, stopped by an ask of their group that
    heads the level after the last one filled, so that the stop sits two levels ahead of the fill before the last.
    A market IOC and a limit IOC cancel themselves, and a market IOC cancels both."""

    CONFIGS = STP_CONFIGS
    SHAPES = (
        shape("ask_stop_market", 8, SELL, [plain(price) for price in range(190, 198)] + [plain(198, 2, GROUP)],
              CANCEL_AGGRESSOR_PORT, 0, 40, MARKET_IOC, 8, last_reason=Rsn.STP),
        shape("ask_stop_limit", 9, SELL, [plain(price) for price in range(190, 198)] + [plain(198, 2, GROUP)],
              CANCEL_AGGRESSOR_PORT, 205, 40, IOC, 8, last_reason=Rsn.STP),
        shape("ask_stop_cancel_both", 10, SELL, [plain(price) for price in range(190, 198)] + [plain(198, 2, GROUP)],
              CANCEL_BOTH_PORT, 0, 40, MARKET_IOC, 8, cancels=1, last_reason=Rsn.NONE),
        shape("ask_stop_iceberg_head", 11, SELL,
              [plain(price, 1) for price in range(190, 194)] + [iceberg(194, 4, 1, GROUP)],
              CANCEL_AGGRESSOR_PORT, 0, 40, MARKET_IOC, 4, last_reason=Rsn.STP),
    )


@pyuvm.test()
class StpRestingMoveTest(PaceTest):
    """Sweeps by a session that cancels the resting order on a self-trade, where a level move lands on orders of
    its group, plain and iceberg, that are cancelled before the sweep fills on. The cancels sit right after the
    move and between fills of the new level."""

    CONFIGS = STP_CONFIGS
    SHAPES = (
        shape("resting_bids", 12, BUY,
              [plain(210), plain(209, 2, GROUP), plain(209), plain(209), iceberg(208, 6, 2, GROUP), plain(208),
               plain(207)],
              CANCEL_RESTING_PORT, 0, 40, MARKET, 5, cancels=2),
        shape("resting_asks", 13, SELL,
              [plain(190, 1), iceberg(191, 4, 2, GROUP), iceberg(191, 4, 2), plain(192, 1, GROUP),
               plain(192, 1, GROUP), plain(192, 1)],
              CANCEL_RESTING_PORT, 192, 40, IOC, 4, cancels=3),
        shape("resting_between_icebergs", 14, SELL,
              [iceberg(190, 2, 1), plain(191, 1, GROUP), iceberg(191, 3, 1), plain(191, 1, GROUP), plain(192, 1)],
              CANCEL_RESTING_PORT, 0, 40, MARKET_IOC, 6, cancels=2),
    )


# Level moves onto icebergs


@pyuvm.test()
class IcebergMoveTest(PaceTest):
    """Sweeps that leave levels of one, two and three plain orders for a level headed by an iceberg, on both
    sides, with limit, limit IOC and market aggressors."""

    SHAPES = (
        shape("bids_one_market", 15, BUY, [plain(210), iceberg(209, 6, 2), plain(208)],
              CANCEL_AGGRESSOR_PORT, 0, 10, MARKET, 5),
        shape("bids_two_limit", 16, BUY, [plain(210, 1), plain(210, 1), iceberg(209, 6, 2)],
              CANCEL_AGGRESSOR_PORT, 209, 8, LIMIT, 5),
        shape("bids_three_market", 17, BUY, [plain(210, 1), plain(210, 1), plain(210, 1), iceberg(209, 4, 2),
                                             plain(209, 1)],
              CANCEL_AGGRESSOR_PORT, 0, 8, MARKET, 6),
        shape("asks_one_limit", 18, SELL, [plain(190), iceberg(191, 6, 2), iceberg(192, 4, 1)],
              CANCEL_AGGRESSOR_PORT, 192, 12, LIMIT, 8),
        shape("asks_two_market", 19, SELL, [plain(190, 1), plain(190, 1), iceberg(191, 3, 1), plain(192, 1)],
              CANCEL_AGGRESSOR_PORT, 0, 6, MARKET, 6),
        shape("asks_three_ioc", 20, SELL, [plain(190, 1), plain(190, 1), plain(190, 1), iceberg(191, 4, 2),
                                           plain(191)],
              CANCEL_AGGRESSOR_PORT, 191, 9, IOC, 6),
    )


@pyuvm.test()
class RefreshedIcebergMoveTest(PaceTest):
    """Level moves onto an iceberg whose extension was refreshed by an earlier fill, before the better levels were
    rested: an iceberg alone in its level, and an iceberg refreshed behind another, after levels of one and of two
    plain orders."""

    SHAPES = (
        shape("refreshed_alone_asks", 21, SELL, [iceberg(191, 6, 2), hit(191, 2), plain(190, 1)],
              CANCEL_AGGRESSOR_PORT, 0, 5, MARKET, 3),
        shape("refreshed_behind_bids", 22, BUY,
              [iceberg(209, 6, 2), iceberg(209, 4, 2), hit(209, 2), plain(210, 1)],
              CANCEL_AGGRESSOR_PORT, 209, 9, LIMIT, 5),
        shape("refreshed_after_two_bids", 23, BUY,
              [iceberg(209, 6, 2), iceberg(209, 4, 2), hit(209, 2), plain(210, 1), plain(210, 1)],
              CANCEL_AGGRESSOR_PORT, 0, 10, MARKET_IOC, 6),
        shape("refreshed_twice_asks", 24, SELL,
              [iceberg(191, 7, 2), hit(191, 2), hit(191, 2), plain(190, 1), plain(190, 1)],
              CANCEL_AGGRESSOR_PORT, 191, 5, IOC, 4),
    )


@pyuvm.test()
class ShortLevelChainTest(PaceTest):
    """Chains of levels of one order each that alternate plain orders and icebergs, dense on both sides and
    spread over several leaf words on the ask side, each swept whole by one aggressor."""

    SHAPES = (
        shape("chain_asks", 25, SELL,
              [plain(190, 1), iceberg(191, 3, 1), plain(192, 2), iceberg(193, 4, 2), plain(194, 1),
               iceberg(195, 2, 1), plain(196, 1), iceberg(197, 3, 1)],
              CANCEL_AGGRESSOR_PORT, 0, 17, MARKET, 14),
        shape("chain_bids", 26, BUY,
              [iceberg(210, 2, 1), plain(209, 1), iceberg(208, 3, 1), plain(207, 2), iceberg(206, 4, 2),
               plain(205, 1), iceberg(204, 2, 1), plain(203, 1)],
              CANCEL_AGGRESSOR_PORT, 203, 16, LIMIT, 13),
        shape("chain_sparse_asks", 27, SELL,
              [plain(190, 1), iceberg(200, 2, 1), plain(231, 1), iceberg(290, 2, 1), plain(340, 1)],
              CANCEL_AGGRESSOR_PORT, 0, 7, MARKET_IOC, 7),
    )


# Plain levels, also in the build without icebergs and STP


@pyuvm.test()
class GapLastFillTest(PaceTest):
    """Limit sweeps whose last fill empties a level while the next level lies across a run of empty price slots,
    either beyond the limit or inside it, on both sides and with IOC and day aggressors, and one-lot levels each
    in a leaf word of its own."""

    SHAPES = (
        shape("gap_beyond_limit_bids", 28, BUY, [plain(price) for price in range(210, 202, -1)] + [plain(150)],
              CANCEL_AGGRESSOR_PORT, 180, 40, IOC, 8, last_reason=Rsn.IOC_REMAINDER),
        shape("gap_inside_limit_bids", 29, BUY, [plain(210), plain(209), plain(208), plain(140), plain(60)],
              CANCEL_AGGRESSOR_PORT, 100, 40, IOC, 4, last_reason=Rsn.IOC_REMAINDER),
        shape("gap_beyond_limit_asks", 30, SELL, [plain(price) for price in range(190, 198)] + [plain(260)],
              CANCEL_AGGRESSOR_PORT, 250, 40, IOC, 8, last_reason=Rsn.IOC_REMAINDER),
        shape("gap_inside_limit_asks", 31, SELL, [plain(190), plain(191), plain(255), plain(256), plain(320)],
              CANCEL_AGGRESSOR_PORT, 300, 40, IOC, 4, last_reason=Rsn.IOC_REMAINDER),
        shape("gap_beyond_limit_day", 32, BUY, [plain(price) for price in range(210, 202, -1)] + [plain(150)],
              CANCEL_AGGRESSOR_PORT, 180, 40, LIMIT, 8, last_reason=Rsn.NONE),
        shape("gap_word_moves_bids", 36, BUY, [plain(price, 1) for price in (450, 380, 300, 230, 150, 70, 5)],
              CANCEL_AGGRESSOR_PORT, 60, 20, IOC, 6, last_reason=Rsn.IOC_REMAINDER),
        shape("gap_word_moves_asks", 37, SELL,
              [plain(price, 1) for price in (10, 80, 150, 220, 290, 360, 430, 500)],
              CANCEL_AGGRESSOR_PORT, 440, 20, IOC, 7, last_reason=Rsn.IOC_REMAINDER),
    )


@pyuvm.test()
class PlainLevelMoveTest(PaceTest):
    """Sweeps over plain levels of one, two and three orders in changing order, dense and spread, on both sides,
    with limit and market aggressors."""

    SHAPES = (
        shape("plain_bids_one_two_three", 33, BUY,
              [plain(210, 1), plain(209, 1), plain(209, 1), plain(208, 1), plain(208, 1), plain(208, 1),
               plain(207, 1), plain(206, 1), plain(206, 1)],
              CANCEL_AGGRESSOR_PORT, 0, 9, MARKET, 9),
        shape("plain_asks_three_one_two", 34, SELL,
              [plain(190, 1), plain(190, 1), plain(190, 1), plain(191, 1), plain(192, 1), plain(192, 1),
               plain(193, 1), plain(194, 1), plain(194, 1), plain(194, 1)],
              CANCEL_AGGRESSOR_PORT, 194, 10, LIMIT, 10),
        shape("plain_asks_spread", 35, SELL,
              [plain(190, 1), plain(191, 1), plain(191, 1), plain(250, 1), plain(330, 1), plain(330, 1),
               plain(331, 1)],
              CANCEL_AGGRESSOR_PORT, 0, 7, MARKET_IOC, 7),
    )

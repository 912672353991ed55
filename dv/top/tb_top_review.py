"""Top-level tests of the failing cases of the closure review."""

import pyuvm

from model.codes import OrdType, Oc, Rsn, Rtype, Side, Stp, Tif
from model.layouts import SessionCfg
from tb_top import BUILD, wait_sent
from tb_top_bounds import BoundTest, UncrossGapTest, item_outcomes, item_records

BUY, SELL = Side.BUY, Side.SELL
REVIEW_FILE = BUILD / "PerfTest" / "review.txt"
STP_GROUP = 5


@pyuvm.test()
class StpStopLastFillTest(BoundTest):
    """Market IOC sells of 74 from a session whose STP action cancels the aggressor, over eight bid levels of 2 lots
    from other sessions. The sweep is stopped by a bid of the aggressor's own STP group, at the head of the next
    level and then behind the last order filled in the same level. The last trade record must carry the STP
    cancel of the remainder, and every further fill, the last one included, must come at most 4 cycles after the
    one before, at the book output and on the journal port."""

    FIGURE_FILE = REVIEW_FILE
    PORTS = tuple(range(8))
    INSTRUMENTS = (0,)
    AGGRESSOR = 7
    RESTING = tuple(range(7))
    CONFIGS = {AGGRESSOR: SessionCfg(stp_group=STP_GROUP, stp_action=Stp.CANCEL_AGGRESSOR)}

    async def scenario(self, env):
        # (name, prices of the other sessions' bids best first, price of the own group's bid)
        shapes = (("next_level_head", tuple(range(31, 23, -1)), 23),
                  ("same_level_behind", tuple(range(31, 23, -1)), 24))
        for name, prices, own_price in shapes:
            for index, price in enumerate(prices):
                self.order(env, self.RESTING[index % len(self.RESTING)], BUY, price, 2, 0)
            await wait_sent(env, self.RESTING)
            await env.quiesce()
            own = self.order(env, self.AGGRESSOR, BUY, own_price, 2, 0)
            await wait_sent(env, (self.AGGRESSOR,))
            await env.quiesce()

            await self.sweep(env, name, len(prices))

            self.cancel(env, self.AGGRESSOR, own, 0)
            await self.settle(env, (self.AGGRESSOR,))

    async def sweep(self, env, name, fills):
        journal_start = len(env.jnl.frames)
        book_start = len(self.outcomes)
        clordid = self.order(env, self.AGGRESSOR, SELL, 0, 74, 0, ord_type=OrdType.MARKET, tif=Tif.IOC)
        await wait_sent(env, (self.AGGRESSOR,))
        await env.cycles(300)
        await env.quiesce()

        _, records = item_records(env, journal_start, lambda item: not item.is_event and item.port == self.AGGRESSOR
                                  and item.message().clordid == clordid)
        trades = [(report, frame.first) for report, frame in records if report.rtype == Rtype.JNL_TRADE]
        cancels = [report for report, _ in records if report.rtype == Rtype.CANCELLED]
        book_fills = [edge for kind, edge in item_outcomes(self.outcomes, book_start) if kind == Oc.FILL]

        # Functional checks
        self.errors.expect(len(trades) == fills and len(book_fills) == fills,
                           f"{name}: {len(trades)} trade records and {len(book_fills)} fills at the book output, "
                           f"expected {fills}")
        self.errors.expect(bool(trades) and trades[-1][0].reason == Rsn.STP,
                           f"{name}: last trade record carries reason {trades[-1][0].reason if trades else None}, "
                           f"expected {int(Rsn.STP)}")
        self.errors.expect(not cancels, f"{name}: {len(cancels)} cancel records, the STP cancel should fold")
        if len(trades) < 2 or len(book_fills) < 2:
            return

        self.fill_figures(env, f"stp_stop_{name}", [edge for _, edge in trades], book_fills)


@pyuvm.test()
class UncrossIcebergEndsTest(UncrossGapTest):
    """An uncross of eight one-lot icebergs, each showing its whole quantity, at one bid price against eight such
    icebergs at one ask price. Every fill ends the iceberg at the head of each side, and the order behind each head
    is an iceberg not yet read, so each fill frees four handles and the heads take on two main records and two
    extensions. The fills must still come at most 4 cycles apart."""

    FIGURE_FILE = REVIEW_FILE
    BIDS = ((300, 1, 1),) * 8
    ASKS = ((200, 1, 1),) * 8

    async def scenario(self, env):
        await self.preopen(env, (self.INSTRUMENT,), reference=self.REFERENCE)
        await self.call_book(env)
        await self.uncross(env, "uncross_iceberg_ends")


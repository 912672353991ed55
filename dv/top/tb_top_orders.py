"""Top-level tests of the continuous order types, self-trade prevention, cancel-replace and icebergs."""

import pyuvm

from model.codes import Ev, Md, Msg, OrdType, StateCmd, Tif
from model.layouts import SessionCfg
from tb_book import (ACCEPT, BookTest, Rsn, Rtype, Side, arg_bands, arg_limits, cancelled, md_messages,
                     port_reports, reject, replaced)

BUY, SELL = Side.BUY, Side.SELL
STP_GROUP = 9


@pyuvm.test()
class OrderTypeTest(BookTest):
    """Market, IOC, FOK and post-only orders with their remainders, and the field rules of each type."""

    INSTRUMENTS = (1,)

    async def scenario(self, env):
        instr = 1
        for price in (201, 202, 203):
            self.order(env, 1, SELL, price, 5, instr)
        await self.settle(env)

        # Market orders, one used up and one with a remainder
        ids = self.market(env, 0, BUY, 7, instr)
        self.expect(0, ids, [ACCEPT], [(201, 5), (202, 2)])
        ids = self.market(env, 0, BUY, 20, instr)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.MARKET_REMAINDER)], [(202, 3), (203, 5)])
        await self.settle(env)

        # IOC
        for price in (205, 206):
            self.order(env, 1, SELL, price, 4, instr)
        await self.settle(env)
        ids = self.ioc(env, 0, BUY, 205, 6, instr)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.IOC_REMAINDER)], [(205, 4)])
        ids = self.ioc(env, 0, BUY, 204, 3, instr)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.IOC_REMAINDER)], [])
        await self.settle(env)

        # FOK
        ids = self.fok(env, 0, BUY, 206, 4, instr)
        self.expect(0, ids, [ACCEPT], [(206, 4)])
        ids = self.fok(env, 0, BUY, 206, 1, instr)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [])
        await self.settle(env)

        # Post-only
        self.order(env, 1, SELL, 210, 3, instr)
        await self.settle(env)
        ids = self.post_only(env, 0, BUY, 210, 2, instr)
        self.expect(0, ids, [reject(Rsn.POST_ONLY_CROSS)])
        ids = self.post_only(env, 0, BUY, 209, 2, instr)
        self.expect(0, ids, [ACCEPT], [])
        await self.settle(env)
        ids = self.post_only(env, 1, SELL, 209, 1, instr)
        self.expect(1, ids, [reject(Rsn.POST_ONLY_CROSS)])
        ids = self.post_only(env, 1, SELL, 211, 1, instr)
        self.expect(1, ids, [ACCEPT], [])
        await self.settle(env)

        # Market sells into the post-only bid, then into an empty side
        ids = self.market(env, 2, SELL, 1, instr)
        self.expect(2, ids, [ACCEPT], [(209, 1)])
        ids = self.market(env, 2, SELL, 5, instr)
        self.expect(2, ids, [ACCEPT, cancelled(Rsn.MARKET_REMAINDER)], [(209, 1)])
        ids = self.market(env, 2, SELL, 3, instr)
        self.expect(2, ids, [ACCEPT, cancelled(Rsn.MARKET_REMAINDER)], [])
        await self.settle(env)

        # A market order's price field is not read
        ids = self.order(env, 2, BUY, 123457, 1, instr, ord_type=OrdType.MARKET)
        self.expect(2, ids, [ACCEPT], [(210, 1)])

        # Market IOC and market FOK
        ids = self.market(env, 2, BUY, 9, instr, tif=Tif.IOC)
        self.expect(2, ids, [ACCEPT, cancelled(Rsn.MARKET_REMAINDER)], [(210, 2), (211, 1)], note="market IOC")
        ids = self.market(env, 2, SELL, 9, instr, tif=Tif.FOK)
        self.expect(2, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [])
        await self.settle(env)

        # Field rules of the order types
        for fields in (dict(ord_type=OrdType.MARKET, post_only=1), dict(post_only=1, tif=Tif.IOC),
                       dict(post_only=1, tif=Tif.FOK), dict(ord_type=OrdType.MARKET, display=2),
                       dict(tif=Tif.IOC, display=2), dict(tif=Tif.FOK, display=2),
                       dict(tif=Tif.RSVD)):
            ids = self.order(env, 3, BUY, 190, 5, instr, **fields)
            self.expect(3, ids, [reject(Rsn.BAD_FIELD)], note=str(fields))
        await self.settle(env)


@pyuvm.test()
class FokTest(BookTest):
    """FOK for exactly the quantity over several levels, and one more, plain, with an iceberg and with STP groups."""

    PORTS = (0, 1, 2, 3, 4, 5, 6)
    CONFIGS = {3: SessionCfg(stp_group=7), 4: SessionCfg(stp_group=7, stp_action=0),
               5: SessionCfg(stp_group=7, stp_action=1), 6: SessionCfg(stp_group=7, stp_action=2)}
    INSTRUMENTS = (2, 3, 4, 5, 6, 7)

    async def killed_then_filled(self, env, port, build, price, exact, fills, instr, kinds=(ACCEPT,), side=BUY):
        """Killed one above the exact quantity, then the unchanged book gives the exact fill."""
        await build()
        ids = self.fok(env, port, side, price, exact + 1, instr)
        self.expect(port, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [], note="one above")
        await self.settle(env)
        ids = self.fok(env, port, side, price, exact, instr)
        self.expect(port, ids, list(kinds), fills, note="exact")
        await self.settle(env)

    async def scenario(self, env):
        # Three levels on two sessions
        async def plain():
            self.order(env, 1, SELL, 201, 3, 2)
            self.order(env, 2, SELL, 202, 4, 2)
            self.order(env, 1, SELL, 203, 5, 2)
            await self.settle(env)
        await self.killed_then_filled(env, 0, plain, 203, 12, [(201, 3), (202, 4), (203, 5)], 2)

        # A limit short of the last level
        await plain()
        ids = self.fok(env, 0, BUY, 202, 8, 2)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [])
        ids = self.market(env, 0, BUY, 12, 2, tif=Tif.FOK)
        self.expect(0, ids, [ACCEPT], [(201, 3), (202, 4), (203, 5)], note="market FOK")
        await self.settle(env)

        # An iceberg on the path, its hidden quantity counted
        async def iceberg():
            self.order(env, 1, SELL, 201, 3, 3)
            self.order(env, 2, SELL, 202, 10, 3, display=2)
            self.order(env, 1, SELL, 202, 2, 3)
            self.order(env, 2, SELL, 203, 4, 3)
            await self.settle(env)
        await self.killed_then_filled(env, 0, iceberg, 203, 19, [(201, 3)] + [(202, 2)] * 6 + [(203, 4)], 3)

        # An order of the same STP group on the path, per action of the aggressor
        def group_book(instr):
            async def build():
                self.order(env, 1, SELL, 201, 3, instr)
                self.order(env, 3, SELL, 202, 4, instr)
                self.order(env, 1, SELL, 203, 5, instr)
                await self.settle(env)
            return build
        await self.killed_then_filled(env, 4, group_book(4), 203, 8, [(201, 3), (203, 5)], 4,
                                      kinds=(ACCEPT, cancelled(Rsn.STP)))
        await self.killed_then_filled(env, 5, group_book(5), 203, 3, [(201, 3)], 5)
        await self.killed_then_filled(env, 6, group_book(7), 203, 3, [(201, 3)], 7)

        # A band that the last level would break if the reference followed the fills
        await self.command(env, Ev.CMD_SET_BANDS, 6, arg_bands(dynamic=3))
        await env.cycles(40)

        async def banded():
            self.order(env, 1, SELL, 197, 3, 6)
            self.order(env, 2, SELL, 200, 4, 6)
            self.order(env, 1, SELL, 203, 5, 6)
            await self.settle(env)
        await self.killed_then_filled(env, 0, banded, 203, 12, [(197, 3), (200, 4), (203, 5)], 6)

        # The sell side
        async def bids():
            self.order(env, 1, BUY, 199, 2, 2)
            self.order(env, 1, BUY, 198, 2, 2)
            self.order(env, 1, BUY, 198, 9, 2, display=4)
            await self.settle(env)
        await self.killed_then_filled(env, 0, bids, 198, 13, [(199, 2), (198, 2), (198, 4), (198, 4), (198, 1)],
                                      2, side=SELL)


@pyuvm.test()
class StpTest(BookTest):
    """Each self-trade action against a plain order, own-session trades, group 0 self-fills and other groups."""

    PORTS = tuple(range(8))
    CONFIGS = {0: SessionCfg(stp_group=STP_GROUP, stp_action=0), 1: SessionCfg(stp_group=STP_GROUP, stp_action=1),
               2: SessionCfg(stp_group=STP_GROUP, stp_action=2), 3: SessionCfg(stp_group=STP_GROUP, stp_action=3),
               4: SessionCfg(stp_group=STP_GROUP), 7: SessionCfg(stp_group=8)}
    INSTRUMENTS = (10, 11, 12, 13, 14, 15, 16)

    async def scenario(self, env):
        outcomes = {
            0: ([ACCEPT, cancelled(Rsn.STP)], [(201, 2), (202, 4)]),
            1: ([ACCEPT, cancelled(Rsn.STP)], [(201, 2)]),
            2: ([ACCEPT, cancelled(Rsn.STP), cancelled(Rsn.STP)], [(201, 2)]),
            3: ([ACCEPT, cancelled(Rsn.STP)], [(201, 2)]),
        }
        for port, (kinds, fills) in outcomes.items():
            instr = 10 + port
            await self.rest(env, 5, SELL, 201, 2, instr)
            await self.rest(env, 4, SELL, 201, 3, instr)
            self.order(env, 5, SELL, 202, 4, instr)
            await self.settle(env)
            ids = self.order(env, port, BUY, 202, 10, instr)
            self.expect(port, ids, kinds, fills, note=f"action {port}")
            await self.settle(env)

        # The aggressor's own resting order
        self.order(env, 0, SELL, 201, 2, 14)
        await self.settle(env)
        ids = self.order(env, 0, BUY, 201, 3, 14)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.STP)], [])

        # Group 0 trades with itself as a self-fill, other groups trade
        self.order(env, 5, SELL, 201, 2, 15)
        self.order(env, 7, SELL, 201, 2, 16)
        await self.settle(env)
        ids = self.order(env, 5, BUY, 201, 3, 15)
        self.expect(5, ids, [ACCEPT], [(201, 2)])
        ids = self.order(env, 0, BUY, 201, 2, 16)
        self.expect(0, ids, [ACCEPT], [(201, 2)])
        await self.settle(env)

    def check(self, env):
        selfs = [r for r in port_reports(env, 5) if r.rtype == Rtype.FILL_SELF]
        self.errors.expect(len(selfs) == 1, f"{len(selfs)} self-fill reports on port 5, expected one")
        stp = [r for r in port_reports(env, 4) if r.rtype == Rtype.CANCELLED and r.reason == Rsn.STP]
        self.errors.expect(len(stp) == 2 and all(r.clordid == 0 and r.quantity == 3 for r in stp),
                           f"resting STP cancels on port 4: {[(r.clordid, r.quantity) for r in stp]}")


@pyuvm.test()
class StpRefreshTest(BookTest):
    """STP next to an iceberg that refreshes at the tail within the sweep, an iceberg of the group, and the FOK pass."""

    PORTS = (0, 1, 2, 4, 5, 6)
    CONFIGS = {0: SessionCfg(stp_group=STP_GROUP, stp_action=0), 1: SessionCfg(stp_group=STP_GROUP, stp_action=1),
               2: SessionCfg(stp_group=STP_GROUP, stp_action=2), 4: SessionCfg(stp_group=STP_GROUP)}
    INSTRUMENTS = tuple(range(20, 32))

    async def refresh_layout(self, env, instr):
        """Other-group iceberg X (6, shows 2), same-group S (3), other-group P (4), all at 201."""
        await self.rest(env, 5, SELL, 201, 6, instr, display=2)
        await self.rest(env, 4, SELL, 201, 3, instr)
        self.order(env, 6, SELL, 201, 4, instr)
        await self.settle(env)

    async def group_iceberg_layout(self, env, instr):
        """Other-group P (2), same-group iceberg I (6, shows 2), other-group Q (3), all at 201."""
        await self.rest(env, 6, SELL, 201, 2, instr)
        await self.rest(env, 4, SELL, 201, 6, instr, display=2)
        self.order(env, 5, SELL, 201, 3, instr)
        await self.settle(env)

    async def scenario(self, env):
        stp = cancelled(Rsn.STP)

        # Limit aggressors
        refresh = {0: ([ACCEPT, stp], [(201, 2), (201, 4), (201, 2), (201, 2)]),
                   1: ([ACCEPT, stp], [(201, 2)]),
                   2: ([ACCEPT, stp, stp], [(201, 2)])}
        for port, (kinds, fills) in refresh.items():
            await self.refresh_layout(env, 20 + port)
            ids = self.order(env, port, BUY, 201, 20, 20 + port)
            self.expect(port, ids, kinds, fills, note=f"refresh layout, action {port}")
            await self.settle(env)
        grouped = {0: ([ACCEPT, stp], [(201, 2), (201, 3)]),
                   1: ([ACCEPT, stp], [(201, 2)]),
                   2: ([ACCEPT, stp, stp], [(201, 2)])}
        for port, (kinds, fills) in grouped.items():
            await self.group_iceberg_layout(env, 23 + port)
            ids = self.order(env, port, BUY, 201, 20, 23 + port)
            self.expect(port, ids, kinds, fills, note=f"group iceberg, action {port}")
            await self.settle(env)

        # The FOK pass counts what matching would fill
        passes = {0: (10, [ACCEPT, stp], [(201, 2), (201, 4), (201, 2), (201, 2)]),
                  1: (2, [ACCEPT], [(201, 2)]),
                  2: (2, [ACCEPT], [(201, 2)])}
        for port, (exact, kinds, fills) in passes.items():
            instr = 26 + port
            await self.refresh_layout(env, instr)
            ids = self.fok(env, port, BUY, 201, exact + 1, instr)
            self.expect(port, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [], note=f"FOK one above, action {port}")
            await self.settle(env)
            ids = self.fok(env, port, BUY, 201, exact, instr)
            self.expect(port, ids, kinds, fills, note=f"FOK exact, action {port}")
            await self.settle(env)
        await self.group_iceberg_layout(env, 29)
        ids = self.fok(env, 0, BUY, 201, 6, 29)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [], note="FOK over a group iceberg, one above")
        await self.settle(env)
        ids = self.fok(env, 0, BUY, 201, 5, 29)
        self.expect(0, ids, [ACCEPT, stp], [(201, 2), (201, 3)], note="FOK over a group iceberg, exact")
        await self.settle(env)

    def check(self, env):
        # A group iceberg is cancelled whole, hidden quantity included
        for instr in (23, 25):
            cancels = [r for g in self.groups for r in g.records
                       if r.rtype == Rtype.CANCELLED and r.reason == Rsn.STP and r.instrument == instr
                       and r.session == 4]
            self.errors.expect([r.quantity for r in cancels] == [6],
                               f"instrument {instr}: group iceberg cancelled {[r.quantity for r in cancels]}")


@pyuvm.test()
class ReplaceTest(BookTest):
    """Cancel-replace: priority kept or lost, matching on a price change, replaces of ended orders, field rules."""

    INSTRUMENTS = (30, 31, 32, 33, 34, 35, 36)

    async def scenario(self, env):
        # Decrease at the same price keeps priority
        first = await self.rest(env, 1, SELL, 205, 5, 30)
        self.order(env, 2, SELL, 205, 5, 30)
        await self.settle(env)
        decreased = self.replace(env, 1, first, SELL, 205, 3, 30)
        self.expect(1, decreased, [replaced()], [])
        await self.settle(env)
        ids = self.order(env, 0, BUY, 205, 4, 30)
        self.expect(0, ids, [ACCEPT], [(205, 3), (205, 1)], note="behind a decrease")
        await self.settle(env)

        # Increase and equal quantity lose it
        for instr, quantity in ((31, 7), (33, 5)):
            first = await self.rest(env, 1, SELL, 206, 5, instr)
            self.order(env, 2, SELL, 206, 5, instr)
            await self.settle(env)
            ids = self.replace(env, 1, first, SELL, 206, quantity, instr)
            self.expect(1, ids, [replaced()], [])
            await self.settle(env)
            ids = self.order(env, 0, BUY, 206, 6, instr)
            self.expect(0, ids, [ACCEPT], [(206, 5), (206, 1)], note=f"replace to {quantity}")
            await self.settle(env)

        # A price change matches, and the fills carry the new client order ID
        self.order(env, 3, BUY, 203, 3, 32)
        moved = self.order(env, 1, SELL, 207, 5, 32)
        await self.settle(env)
        ids = self.replace(env, 1, moved, SELL, 203, 5, 32)
        self.expect(1, ids, [replaced()], [(203, 3)])
        await self.settle(env)
        ids = self.order(env, 0, BUY, 203, 2, 32)
        self.expect(0, ids, [ACCEPT], [(203, 2)], note="against the replaced remainder")

        # After a partial fill, a quantity between the open and the original quantity loses priority
        first = await self.rest(env, 1, SELL, 211, 6, 34)
        self.order(env, 2, SELL, 211, 5, 34)
        await self.settle(env)
        self.order(env, 0, BUY, 211, 2, 34)
        await self.settle(env)
        ids = self.replace(env, 1, first, SELL, 211, 5, 34)
        self.expect(1, ids, [replaced()], [])
        await self.settle(env)
        ids = self.order(env, 0, BUY, 211, 6, 34)
        self.expect(0, ids, [ACCEPT], [(211, 5), (211, 1)], note="after a partial fill")
        await self.settle(env)

        # Replaces of ended orders
        ids = self.replace(env, 1, decreased, SELL, 205, 1, 30)
        self.expect(1, ids, [reject(Rsn.UNKNOWN_ORDER)], note="filled order")
        gone = self.order(env, 1, SELL, 220, 2, 30)
        await self.settle(env)
        self.cancel(env, 1, gone, 30)
        await self.settle(env)
        ids = self.replace(env, 1, gone, SELL, 220, 1, 30)
        self.expect(1, ids, [reject(Rsn.UNKNOWN_ORDER)], note="cancelled order")
        await self.settle(env)

        # Field and entry rules
        live = self.order(env, 1, SELL, 221, 2, 30)
        other = self.order(env, 1, SELL, 222, 2, 30)
        await self.settle(env)
        rows = [
            (dict(side=BUY), Rsn.BAD_FIELD),
            (dict(instrument=31), Rsn.BAD_FIELD),
            (dict(clordid=other), Rsn.DUPLICATE_ID),
            (dict(tif=Tif.IOC), Rsn.BAD_FIELD),
            (dict(tif=Tif.FOK), Rsn.BAD_FIELD),
            (dict(post_only=1), Rsn.BAD_FIELD),
            (dict(ord_type=OrdType.MARKET), Rsn.BAD_FIELD),
            (dict(quantity=0), Rsn.ZERO_QTY),
            (dict(price=700), Rsn.WINDOW),
        ]
        for fields, reason in rows:
            values = dict(side=SELL, price=221, quantity=1, instrument=30)
            values.update(fields)
            ids = self.replace(env, 1, live, values.pop("side"), values.pop("price"), values.pop("quantity"),
                               values.pop("instrument"), **values)
            self.expect(1, ids, [reject(reason)], msg_type=Msg.REPLACE, note=str(fields))
        await self.settle(env)
        ids = self.replace(env, 1, live, SELL, 221, 1, 30, clordid=live)
        self.expect(1, ids, [replaced()], msg_type=Msg.REPLACE, note="same client order ID")
        await self.settle(env)

        # Icebergs: a decrease below the display keeps the place, and the peak rule
        await self.command(env, Ev.CMD_SET_LIMITS, 36, arg_limits(iceberg_shift=1))
        await env.cycles(40)
        iceberg = await self.rest(env, 1, SELL, 212, 10, 35, display=4)
        self.order(env, 2, SELL, 212, 3, 35)
        small = self.order(env, 1, SELL, 214, 8, 36, display=4)
        await self.settle(env)
        ids = self.replace(env, 1, iceberg, SELL, 212, 3, 35)
        self.expect(1, ids, [replaced()], [])
        ids = self.replace(env, 1, small, SELL, 214, 9, 36)
        self.expect(1, ids, [reject(Rsn.ICEBERG_PEAK)], msg_type=Msg.REPLACE)
        await self.settle(env)
        ids = self.replace(env, 1, small, SELL, 215, 8, 36)
        self.expect(1, ids, [replaced()], msg_type=Msg.REPLACE, note="iceberg to a new price")
        await self.settle(env)
        ids = self.order(env, 0, BUY, 212, 4, 35)
        self.expect(0, ids, [ACCEPT], [(212, 3), (212, 1)], note="behind a decreased iceberg")
        await self.settle(env)

        # A halted instrument refuses replaces
        await self.command(env, Ev.CMD_INSTR_STATE, 30, StateCmd.HALT)
        await env.cycles(40)
        ids = self.replace(env, 1, other, SELL, 222, 1, 30)
        self.expect(1, ids, [reject(Rsn.INSTR_STATE)], msg_type=Msg.REPLACE)
        await self.settle(env)
        await self.command(env, Ev.CMD_INSTR_STATE, 30, StateCmd.RESUME)
        await env.cycles(40)


@pyuvm.test()
class ReplaceRaceTest(BookTest):
    """A replace and a fill of the same order arrive from two ports a nanosecond apart, in both orders."""

    INSTRUMENTS = tuple(range(40, 52))

    async def scenario(self, env):
        cases = []
        for aggressor in (5, 2):
            for kind, price, quantity in (("decrease", 210, 3), ("increase", 210, 8), ("price", 211, 5)):
                for replace_first in (True, False):
                    cases.append((aggressor, kind, price, quantity, replace_first))
        for index, (aggressor, kind, price, quantity, replace_first) in enumerate(cases):
            instr = 40 + index % 12
            resting = self.order(env, 1, SELL, 210, 5, instr)
            await self.settle(env)
            stamp = env.time.now + 600
            replace_stamp, fill_stamp = (stamp, stamp + 1) if replace_first else (stamp + 1, stamp)
            rid = self.replace(env, 1, resting, SELL, price, quantity, instr, timestamp=replace_stamp)
            aid = self.order(env, 0, BUY, 210, aggressor, instr, timestamp=fill_stamp)
            note = f"{kind}, {'replace' if replace_first else 'fill'} first, aggressor {aggressor}"
            self.expect(1, rid, [self.replace_outcome(aggressor, kind, replace_first)], msg_type=Msg.REPLACE,
                        note=note)
            self.expect(0, aid, [ACCEPT], self.race_fills(aggressor, kind, quantity, replace_first), note=note)
            await self.settle(env, cycles=400)

    @staticmethod
    def replace_outcome(aggressor, kind, replace_first):
        if not replace_first and aggressor == 5:
            return reject(Rsn.UNKNOWN_ORDER)
        return replaced()

    @staticmethod
    def race_fills(aggressor, kind, quantity, replace_first):
        if not replace_first:
            return [(210, aggressor)]
        if kind == "price":
            return []
        return [(210, min(aggressor, quantity))]


@pyuvm.test()
class IcebergTest(BookTest):
    """Icebergs rest, refresh at the tail, show only the display, hold values near 2^32 - 1 and take two handles."""

    INSTRUMENTS = (60, 61, 62, 63)

    async def scenario(self, env):
        # Rest and refresh behind a plain order
        iceberg = await self.rest(env, 1, SELL, 210, 10, 60, display=3)
        self.order(env, 2, SELL, 210, 2, 60)
        await self.settle(env)
        ids = self.order(env, 0, BUY, 210, 3, 60)
        self.expect(0, ids, [ACCEPT], [(210, 3)])
        await self.settle(env)
        ids = self.order(env, 0, BUY, 210, 4, 60)
        self.expect(0, ids, [ACCEPT], [(210, 2), (210, 2)], note="plain order first after the refresh")
        await self.settle(env)
        self.iceberg_cancel = self.cancel(env, 1, iceberg, 60)
        await self.settle(env)

        # Quantities near 2^32 - 1 with a display above 2^19
        await self.command(env, Ev.CMD_SET_LIMITS, 61, arg_limits(iceberg_shift=13))
        await env.cycles(40)
        display = 0x1000001
        big = self.order(env, 1, SELL, 220, 0xFFFFFFFF, 61, display=display)
        await self.settle(env)
        ids = self.order(env, 2, SELL, 220, 1, 61)
        self.expect(2, ids, [ACCEPT, cancelled(Rsn.LEVEL_TOTAL)], [], note="level total full of hidden quantity")
        await self.settle(env)
        ids = self.order(env, 0, BUY, 220, display, 61)
        self.expect(0, ids, [ACCEPT], [(220, display)])
        await self.settle(env)
        ids = self.order(env, 0, BUY, 220, display + 2, 61)
        self.expect(0, ids, [ACCEPT], [(220, display), (220, 2)])
        await self.settle(env)
        self.big_cancel = self.cancel(env, 1, big, 61)
        self.big_left = 0xFFFFFFFF - 2 * display - 2
        await self.settle(env)

        # The peak rule, with the shift held at 8 and computed without overflow
        rows = [(2, 4, 16, 0), (2, 4, 17, Rsn.ICEBERG_PEAK), (2, 9, 5, 0), (31, 0x40000000, 0xFFFFFFFF, 0),
                (8, 3, 768, 0), (8, 3, 769, Rsn.ICEBERG_PEAK), (30, 3, 768, 0), (30, 3, 769, Rsn.ICEBERG_PEAK),
                (0, 4, 5, Rsn.ICEBERG_PEAK), (0, 4, 4, 0), (0, 0xFFFFFFFF, 5, 0), (8, 0x1000000, 0xFFFFFFFF, 0),
                (8, 0xFFFFFF, 0xFFFFFFFF, Rsn.ICEBERG_PEAK), (4, 0x10000000, 0xFFFFFFFF, 0)]
        for index, (shift, shown, quantity, reason) in enumerate(rows):
            await self.command(env, Ev.CMD_SET_LIMITS, 62, arg_limits(iceberg_shift=shift))
            await env.cycles(30)
            ids = self.order(env, 1, SELL, 300 + index, quantity, 62, display=shown)
            self.expect(1, ids, [reject(reason) if reason else ACCEPT], [],
                        note=f"shift {shift} display {shown:#x} quantity {quantity:#x}")
            await self.settle(env, cycles=40)

        # Handles: a plain order, an iceberg taking two, a plain order
        self.handle_ids = [self.order(env, 3, SELL, 230, 1, 63), self.order(env, 3, SELL, 231, 5, 63, display=1),
                           self.order(env, 3, SELL, 232, 1, 63)]
        await self.settle(env)
        self.cancel(env, 3, self.handle_ids[1], 63)
        await self.settle(env)

    def check(self, env):
        levels = [m.quantity for m in md_messages(env)
                  if m.mtype == Md.LEVEL and m.instrument == 60 and m.price == 210 and m.side == SELL]
        self.errors.expect(levels == [3, 5, 5, 3, 1, 0], f"displayed quantity at 210: {levels}, expected "
                                                          f"[3, 5, 5, 3, 1, 0]")
        cancel = self.group(1, self.iceberg_cancel, Msg.CANCEL)
        quantities = [r.quantity for r in cancel.of(Rtype.CANCELLED)] if cancel else None
        self.errors.expect(quantities == [5], f"iceberg cancel quantities {quantities}, expected [5]")
        cancel = self.group(1, self.big_cancel, Msg.CANCEL)
        quantities = [r.quantity for r in cancel.of(Rtype.CANCELLED)] if cancel else None
        self.errors.expect(quantities == [self.big_left], f"large iceberg cancel {quantities}, expected "
                                                          f"[{self.big_left}]")
        handles = []
        for clordid in self.handle_ids:
            group = self.group(3, clordid, Msg.NEW_ORDER)
            accepts = group.of(Rtype.ACCEPTED) if group else []
            handles.append(accepts[0].handle if accepts else None)
        self.errors.expect(None not in handles and handles[1] == handles[0] + 1 and handles[2] == handles[0] + 3,
                           f"handles of plain, iceberg, plain: {handles}")


@pyuvm.test()
class SweepWindowTest(BookTest):
    """Market orders sweep one lot at each of the 512 ticks of the window, both ways, and the book is rebuilt."""

    PORTS = (0, 1, 2, 3, 4)
    INSTRUMENTS = (5,)

    async def fill_side(self, env, side, instr):
        for price in range(512):
            self.order(env, 1 + price % 4, side, price, 1, instr)
        await self.settle(env, (1, 2, 3, 4), cycles=200)

    async def scenario(self, env):
        instr = 5
        for port in (1, 2, 3, 4):
            env.gateways[port].gap = (0, 2)
        await self.fill_side(env, SELL, instr)
        ids = self.market(env, 0, BUY, 512, instr)
        self.expect(0, ids, [ACCEPT], [(price, 1) for price in range(512)], note="buy sweep")
        await self.settle(env, cycles=400)
        ids = self.market(env, 0, BUY, 1, instr)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.MARKET_REMAINDER)], [])

        await self.fill_side(env, BUY, instr)
        ids = self.market(env, 0, SELL, 513, instr)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.MARKET_REMAINDER)], [(price, 1) for price in range(511, -1, -1)],
                    note="sell sweep")
        await self.settle(env, cycles=400)

        await self.fill_side(env, SELL, instr)
        ids = self.order(env, 0, BUY, 2, 4, instr)
        self.expect(0, ids, [ACCEPT], [(0, 1), (1, 1), (2, 1)], note="rebuilt book")
        await self.settle(env)

"""Top-level tests of the call phases: auction uncross, volatility interruptions, halts, kills and stalls."""

import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from model.codes import Ev, InstrState, Md, Msg, StateCmd, Tif
from model.layouts import CmdWord, JournalRecord, SessionCfg
from tb_book import (ACCEPT, NO_HANDLE, BookTest, Rsn, Rtype, Side, arg_bands, arg_limits, cancelled,
                     md_messages, reject, replaced, scale)
from tb_env import REG_CMD, REG_CMD_ARG_LO, REG_STALL_BOUND, REG_STATUS

BUY, SELL = Side.BUY, Side.SELL
STATE = (Rtype.JNL_STATE, 0)


def uncross(bids, asks, reference):
    """Price, volume and deciding rule of the uncross of two {price: quantity} books, or None when not crossed."""
    if not bids or not asks or max(bids) < min(asks):
        return None
    low, high = min(asks), max(bids)
    rows = []
    for price in sorted(set(bids) | set(asks)):
        if low <= price <= high:
            bid = sum(q for p, q in bids.items() if p >= price)
            ask = sum(q for p, q in asks.items() if p <= price)
            rows.append((price, bid, ask))
    rules = [
        lambda rs: [r for r in rs if min(r[1], r[2]) == max(min(x[1], x[2]) for x in rs)],
        lambda rs: [r for r in rs if abs(r[1] - r[2]) == min(abs(x[1] - x[2]) for x in rs)],
        lambda rs: [max(rs)] if all(r[1] > r[2] for r in rs) else [min(rs)] if all(r[1] < r[2] for r in rs) else rs,
        lambda rs: [r for r in rs if abs(r[0] - reference) == min(abs(x[0] - reference) for x in rs)],
        lambda rs: [max(rs)],
    ]
    for number, rule in enumerate(rules, 1):
        before = len(rows)
        rows = rule(rows)
        if len(rows) == 1:
            price, bid, ask = rows[0]
            return price, min(bid, ask), number if before > 1 else 0
    raise AssertionError("uncross left more than one price")


class CallTest(BookTest):
    """BookTest with instruments in pre-open and a record of the books built in the call."""

    PREOPEN = ()

    async def body(self, env):
        self.call_books = {}
        self.auctions = {}
        await super().body(env)

    async def preopen(self, env, instruments, reference=200, shift=8):
        for instrument in instruments:
            await env.host.command(Ev.CMD_SET_REF_PRICE, instrument=instrument, arg=reference)
            await env.host.command(Ev.CMD_SET_LIMITS, instrument=instrument, arg=arg_limits(iceberg_shift=shift))
            await env.host.command(Ev.CMD_INSTR_STATE, instrument=instrument, arg=StateCmd.PREOPEN)
        await env.cycles(60)

    def open_trades(self, env):
        """Journal trade records behind the OPEN command of the test's instrument, with the cycle of each."""
        trades = []
        in_open = False
        for frame in env.jnl.frames:
            record = JournalRecord.from_beats(frame.beats)
            if record.is_input:
                msg = record.item.message()
                in_open = (record.item.is_event and msg.code == Ev.CMD_INSTR_STATE
                           and msg.instrument == self.INSTRUMENT and msg.arg == StateCmd.OPEN)
            elif in_open and record.report.rtype == Rtype.JNL_TRADE:
                trades.append((record.report, frame.first))
        return trades
    def call_order(self, env, port, side, price, quantity, instrument, display=0):
        book = self.call_books.setdefault(instrument, ({}, {}))[side]
        book[price] = book.get(price, 0) + quantity
        return self.order(env, port, side, price, quantity, instrument, display=display)

    def expect_auction(self, instrument, reference, rule=None):
        """The next auction of the instrument must match our own computation on the call book."""
        bids, asks = self.call_books.pop(instrument, ({}, {}))
        result = uncross(bids, asks, reference)
        if rule is not None:
            assert result is not None and result[2] == rule, f"case for rule {rule} is decided by {result}"
        self.auctions.setdefault(instrument, []).append(result)

    def check(self, env):
        seen = {}
        for msg in md_messages(env):
            if msg.mtype == Md.AUCTION:
                seen.setdefault(msg.instrument, []).append((msg.price, msg.quantity))
        for instrument, results in self.auctions.items():
            want = [(price, volume) for price, volume, _ in (r for r in results if r is not None)]
            got = seen.get(instrument, [])
            self.errors.expect(got == want, f"instrument {instrument}: auctions {got}, expected {want}")
        self.check_call(env)

    def check_call(self, env):
        pass


@pyuvm.test()
class UncrossTest(CallTest):
    """One case per rule of the price choice, hidden quantity, empty, one-sided and uncrossed calls, whole window."""

    PORTS = (0, 1, 2)
    CASES = [
        (30, 100, {101: 10, 99: 3}, {99: 5, 101: 5}, 1),
        (31, 100, {101: 5, 100: 5}, {100: 5, 101: 1}, 2),
        (32, 100, {102: 10}, {100: 4, 101: 4}, 3),
        (33, 100, {102: 10, 100: 5}, {99: 8, 101: 6}, 3),
        (34, 100, {101: 5}, {100: 5}, 4),
        (35, 101, {102: 5}, {100: 5}, 5),
    ]

    async def scenario(self, env):
        instruments = [case[0] for case in self.CASES] + [36, 37, 38, 39, 40]
        for instrument, reference, _, _, _ in self.CASES:
            await self.preopen(env, (instrument,), reference=reference)
        await self.preopen(env, instruments[6:], reference=100)
        await self.preopen(env, (41,), reference=256)

        # The rule cases, each side split over two sessions
        for instrument, reference, bids, asks, rule in self.CASES:
            for side, book in ((BUY, bids), (SELL, asks)):
                for price, quantity in book.items():
                    half = quantity // 2
                    if half:
                        self.call_order(env, 1, side, price, half, instrument)
                    self.call_order(env, 2, side, price, quantity - half, instrument)
            self.expect_auction(instrument, reference, rule)

        # Hidden quantity counts: 102 with it, 100 without
        self.call_order(env, 1, BUY, 102, 10, 36, display=2)
        self.call_order(env, 2, SELL, 100, 4, 36)
        self.call_order(env, 2, SELL, 101, 4, 36)
        self.expect_auction(36, 100)

        # Empty, one-sided and not crossed
        self.call_order(env, 1, BUY, 101, 4, 38)
        self.call_order(env, 1, BUY, 99, 4, 39)
        self.call_order(env, 2, SELL, 101, 4, 39)
        for instrument in (37, 38, 39):
            self.expect_auction(instrument, 100)

        # A crossed range over the whole window, with icebergs among the bids
        rng = random.Random(7)
        for price in range(0, 512, 8):
            self.call_order(env, 1, SELL, price, rng.randint(1, 20), 41)
            quantity = rng.randint(1, 40)
            self.call_order(env, 2, BUY, price + 7, quantity, 41, display=rng.choice((0, 0, max(1, quantity // 4))))
        self.expect_auction(41, 256)

        # A replace and a cancel in the call
        moved = self.order(env, 1, SELL, 103, 5, 40)
        gone = self.order(env, 2, BUY, 98, 5, 40)
        self.call_order(env, 2, BUY, 100, 6, 40)
        await self.settle(env)
        ids = self.replace(env, 1, moved, SELL, 99, 5, 40)
        self.expect(1, ids, [replaced()], [], note="crossing replace in the call")
        self.cancel(env, 2, gone, 40)
        self.call_books[40][SELL][99] = 5
        self.expect_auction(40, 100)
        await self.settle(env, cycles=200)

        for instrument in instruments + [41]:
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.OPEN)
        await env.cycles(3000)

        # Continuous trading afterwards
        self.order(env, 0, BUY, 102, 3, 32)
        self.order(env, 0, SELL, 255, 3, 41)
        await self.settle(env)


@pyuvm.test()
class CallRandomTest(CallTest):
    """Random call-phase books on sixteen instruments from eight ports, then the open and continuous trading."""

    PORTS = tuple(range(8))
    CONFIGS = {port: SessionCfg(stp_group=port % 3, stp_action=port % 3) for port in range(8)}

    async def scenario(self, env):
        instruments = tuple(range(16, 32))
        await self.preopen(env, instruments, reference=200)
        messages = scale("AME_CALL_MESSAGES", 120)
        rng = random.Random(self.rng.random())
        live = {port: [] for port in self.PORTS}
        for port in self.PORTS:
            env.gateways[port].gap = (0, 6)
            for _ in range(messages):
                instrument = rng.choice(instruments)
                roll = rng.random()
                if roll < 0.08 and live[port]:
                    orig, orig_instrument, _ = rng.choice(live[port])
                    self.cancel(env, port, orig, orig_instrument)
                elif roll < 0.16 and live[port]:
                    orig, orig_instrument, side = rng.choice(live[port])
                    live[port].remove((orig, orig_instrument, side))
                    ids = self.replace(env, port, orig, side, 200 + rng.randint(-15, 15), rng.randint(1, 30),
                                       orig_instrument)
                    live[port].append((ids, orig_instrument, side))
                else:
                    side = rng.choice((BUY, SELL))
                    price = 200 + rng.randint(-15, 15) + (8 if side == BUY else -8) * int(rng.random() < 0.5)
                    quantity = rng.randint(1, 30)
                    display = rng.randint(1, 10) if rng.random() < 0.2 else 0
                    post_only = int(rng.random() < 0.1 and not display)
                    ids = self.order(env, port, side, price, quantity, instrument, display=display,
                                     post_only=post_only)
                    live[port].append((ids, instrument, side))
                    if rng.random() < 0.05:
                        self.order(env, port, side, price, quantity, instrument, tif=Tif.IOC)
            for port_live in live.values():
                del port_live[:-40]
        await self.settle(env, cycles=400)
        self.live = live
        for instrument in instruments:
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.OPEN)
        await env.cycles(4000)
        for port in self.PORTS:
            for _ in range(20):
                self.order(env, port, rng.choice((BUY, SELL)), 200 + rng.randint(-10, 10), rng.randint(1, 20),
                           rng.choice(instruments))
        await self.settle(env, cycles=400)

    def check_call(self, env):
        """Rebuild every call book from the journal and compare its uncross with the auction messages."""
        books = {}
        where = {}
        results = {}
        for group in self.groups:
            msg = group.msg
            if group.item.is_event:
                if msg.code == Ev.CMD_INSTR_STATE and msg.arg == StateCmd.OPEN and msg.instrument in range(16, 32):
                    bids, asks = books.pop(msg.instrument, ({}, {}))
                    results[msg.instrument] = uncross(bids, asks, 200)
                continue
            for record in group.records:
                if record.rtype == Rtype.ACCEPTED and record.handle != NO_HANDLE and msg.instrument in range(16, 32) \
                        and msg.msg_type == Msg.NEW_ORDER and msg.tif == Tif.DAY:
                    where[record.handle] = (msg.instrument, msg.side, msg.price, msg.quantity)
                elif record.rtype == Rtype.REPLACED and record.handle in where:
                    instrument, side, _, _ = where[record.handle]
                    where[record.handle] = (instrument, side, record.price, record.quantity)
                elif record.rtype == Rtype.CANCELLED and record.handle in where and record.reason not in (
                        Rsn.IOC_REMAINDER, Rsn.FOK_KILL, Rsn.MARKET_REMAINDER):
                    del where[record.handle]
            if msg.msg_type in (Msg.NEW_ORDER, Msg.REPLACE, Msg.CANCEL) and msg.instrument in range(16, 32):
                books = {}
                for instrument, side, price, quantity in where.values():
                    side_book = books.setdefault(instrument, ({}, {}))[side]
                    side_book[price] = side_book.get(price, 0) + quantity
        seen = {}
        for msg in md_messages(env):
            if msg.mtype == Md.AUCTION:
                seen.setdefault(msg.instrument, []).append((msg.price, msg.quantity))
        crossed = 0
        for instrument, result in results.items():
            want = [] if result is None else [result[:2]]
            crossed += bool(want)
            self.errors.expect(seen.get(instrument, []) == want,
                               f"instrument {instrument}: auctions {seen.get(instrument)}, call book gives {want}")
        self.errors.expect(crossed >= 8, f"only {crossed} of 16 call books were crossed at the open")


@pyuvm.test()
class DeepUncrossRandomTest(CallTest):
    """Random deep call books on three instruments, icebergs among them, and every session in one of two STP
    groups, then the open. The uncross ignores the groups, so fills between sessions of one group are wanted."""

    PORTS = tuple(range(8))
    CONFIGS = {port: SessionCfg(stp_group=1 + port % 2, stp_action=port % 3) for port in range(8)}
    CALL_INSTRUMENTS = (44, 45, 46)

    async def scenario(self, env):
        await self.preopen(env, self.CALL_INSTRUMENTS, reference=200)
        rng = random.Random(self.rng.random())
        for port in self.PORTS:
            env.gateways[port].gap = (0, 4)
            for _ in range(scale("AME_UNCROSS_MESSAGES", 60)):
                side = rng.choice((BUY, SELL))
                price = 200 + rng.randint(-10, 10) + (5 if side == BUY else -5)
                quantity = rng.randint(1, 40)
                display = rng.randint(1, 6) if rng.random() < 0.3 else 0
                instrument = rng.choice(self.CALL_INSTRUMENTS)
                self.call_order(env, port, side, price, quantity, instrument, display=display)
        await self.settle(env, cycles=400)
        for instrument in self.CALL_INSTRUMENTS:
            self.expect_auction(instrument, 200)
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.OPEN)
        await env.cycles(3000)
        for port in self.PORTS:
            for _ in range(8):
                self.order(env, port, rng.choice((BUY, SELL)), 200 + rng.randint(-6, 6), rng.randint(1, 20),
                           rng.choice(self.CALL_INSTRUMENTS))
        await self.settle(env, cycles=400)

    def check_call(self, env):
        opens = [g for g in self.groups if g.item.is_event and g.msg.code == Ev.CMD_INSTR_STATE
                 and g.msg.arg == StateCmd.OPEN and g.msg.instrument in self.CALL_INSTRUMENTS]
        fills = [r for g in opens for r in g.of(Rtype.JNL_TRADE)]
        grouped = [r for r in fills if r.session % 2 == r.other_session % 2]
        env.log.info("uncross: %d fills, %d between sessions of one STP group", len(fills), len(grouped))
        self.errors.expect(len(opens) == len(self.CALL_INSTRUMENTS), f"{len(opens)} opens journaled")
        self.errors.expect(len(fills) >= 60, f"only {len(fills)} uncross fills")
        self.errors.expect(grouped, "no uncross fill between sessions of one STP group")
        self.errors.expect(not [r for r in fills if r.reason or r.aggressor],
                           "an uncross trade record carries a reason or the aggressor bit")


@pyuvm.test()
class VolatilityTest(CallTest):
    """Interruptions started by sweeps of each order type, the call that follows, the end on a tick and the uncross."""

    PORTS = (0, 1, 2)
    INSTRUMENTS = (40, 41, 42, 43, 44, 45, 46)
    TICK_INTERVAL = 4096
    VI_TICKS = 6

    async def ask_ladder(self, env, instrument):
        for price, quantity in ((202, 2), (204, 2), (208, 3)):
            self.order(env, 1, SELL, price, quantity, instrument)

    async def scenario(self, env):
        for instrument in self.INSTRUMENTS:
            await self.command(env, Ev.CMD_SET_BANDS, instrument, arg_bands(dynamic=5))
            await self.command(env, Ev.CMD_SET_LIMITS, instrument, arg_limits(iceberg_shift=8,
                                                                              vi_ticks=self.VI_TICKS))
        for instrument in (40, 41, 42, 44, 46):
            await self.ask_ladder(env, instrument)
        for price, quantity in ((198, 2), (196, 2), (192, 3)):
            self.order(env, 1, BUY, price, quantity, 43)
        await self.settle(env)

        # Sweeps stopped by the band, one per order type
        breach = [ACCEPT, cancelled(Rsn.BAND_BREACH), STATE]
        ids = self.market(env, 0, BUY, 10, 40)
        self.expect(0, ids, breach, [(202, 2), (204, 2)], note="market")
        ids = self.order(env, 0, BUY, 210, 10, 41)
        self.expect(0, ids, [ACCEPT, STATE], [(202, 2), (204, 2)], note="limit rests in the interruption")
        ids = self.ioc(env, 0, BUY, 210, 10, 42)
        self.expect(0, ids, breach, [(202, 2), (204, 2)], note="IOC")
        ids = self.market(env, 0, SELL, 10, 43)
        self.expect(0, ids, breach, [(198, 2), (196, 2)], note="market sell")
        ids = self.fok(env, 0, BUY, 210, 5, 44)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [], note="FOK beyond the band")
        ids = self.fok(env, 0, BUY, 210, 4, 44)
        self.expect(0, ids, [ACCEPT], [(202, 2), (204, 2)], note="FOK inside the band")
        ids = self.order(env, 0, BUY, 210, 6, 46)
        self.expect(0, ids, [ACCEPT, STATE], [(202, 2), (204, 2)], note="limit into a later halt")
        await self.settle(env)

        # The interruption is a call phase
        for instrument in (40, 41):
            ids = self.order(env, 2, BUY, 209, 3, instrument)
            self.expect(2, ids, [ACCEPT], [], note="crossing limit in the call")
            for fields in (dict(ord_type=1), dict(tif=Tif.IOC), dict(tif=Tif.FOK)):
                ids = self.order(env, 2, BUY, 209, 1, instrument, **fields)
                self.expect(2, ids, [reject(Rsn.CALL_PHASE)], note=str(fields))
            ids = self.post_only(env, 2, SELL, 207, 1, instrument)
            self.expect(2, ids, [ACCEPT], [], note="post-only in the call")
        await self.settle(env)
        moved = self.order(env, 2, BUY, 150, 2, 40)
        await self.settle(env)
        ids = self.replace(env, 2, moved, BUY, 211, 2, 40)
        self.expect(2, ids, [replaced()], [], note="replace in the call")

        # A halt keeps the interruption and its count
        await self.command(env, Ev.CMD_INSTR_STATE, 46, StateCmd.HALT)
        await env.cycles(60)
        ids = self.order(env, 2, BUY, 205, 1, 46)
        self.expect(2, ids, [reject(Rsn.INSTR_STATE)], note="halted interruption")
        await self.settle(env)
        await self.wait_ticks(env, self.VI_TICKS + 1)
        await self.command(env, Ev.CMD_INSTR_STATE, 46, StateCmd.RESUME)
        await env.cycles(60)
        ids = self.order(env, 2, BUY, 209, 2, 46)
        self.expect(2, ids, [ACCEPT], [], note="resumed into the interruption")
        await self.settle(env)

        await self.wait_ticks(env, self.VI_TICKS + 1)

        # Continuous again, with the uncross price as the reference
        for instrument in (40, 41, 42, 43, 46):
            self.order(env, 0, SELL, 215, 1, instrument)
        await self.settle(env)

    def check_call(self, env):
        states = {}
        for group in self.groups:
            for record in group.records:
                if record.rtype == Rtype.JNL_STATE:
                    states.setdefault(record.instrument, []).append(record.quantity)
        for instrument in (40, 41, 42, 43, 46):
            seen = states.get(instrument, [])
            want = [InstrState.VOLATILITY, InstrState.CONTINUOUS]
            if instrument == 46:
                want = [InstrState.VOLATILITY, InstrState.HALTED, InstrState.VOLATILITY, InstrState.CONTINUOUS]
            self.errors.expect(seen[-len(want):] == want, f"instrument {instrument}: states {seen}, ending {want}")
        auctions = {m.instrument: (m.price, m.quantity) for m in md_messages(env) if m.mtype == Md.AUCTION}
        for instrument in (40, 41, 46):
            self.errors.expect(instrument in auctions, f"instrument {instrument}: no uncross at the end of the "
                                                       f"interruption")
        self.errors.expect(InstrState.VOLATILITY not in states.get(44, []), f"instrument 44 states {states.get(44)}")


@pyuvm.test()
class HaltCallTest(CallTest):
    """A halt during pre-open and its resume, cancels while halted, then the open uncrosses."""

    PORTS = (0, 1, 2)

    async def scenario(self, env):
        await self.preopen(env, (47,), reference=200)
        self.call_order(env, 1, BUY, 205, 5, 47)
        keep = self.order(env, 2, SELL, 200, 5, 47)
        self.call_books[47][SELL][200] = 5
        gone = self.order(env, 2, SELL, 199, 2, 47)
        await self.settle(env)
        await self.command(env, Ev.CMD_INSTR_STATE, 47, StateCmd.HALT)
        await env.cycles(60)
        ids = self.order(env, 1, BUY, 206, 1, 47)
        self.expect(1, ids, [reject(Rsn.INSTR_STATE)])
        ids = self.cancel(env, 2, gone, 47)
        self.expect(2, ids, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL)
        ids = self.replace(env, 2, keep, SELL, 201, 5, 47)
        self.expect(2, ids, [reject(Rsn.INSTR_STATE)], msg_type=Msg.REPLACE)
        await self.settle(env)
        await self.command(env, Ev.CMD_INSTR_STATE, 47, StateCmd.OPEN)
        await self.command(env, Ev.CMD_INSTR_STATE, 47, StateCmd.RESUME)
        await env.cycles(60)
        ids = self.order(env, 1, BUY, 204, 1, 47)
        self.call_books[47][BUY][204] = 1
        self.expect(1, ids, [ACCEPT], [], note="pre-open again after the resume")
        await self.settle(env)
        self.expect_auction(47, 200)
        await self.command(env, Ev.CMD_INSTR_STATE, 47, StateCmd.OPEN)
        await env.cycles(400)
        self.order(env, 0, SELL, 204, 1, 47)
        await self.settle(env)


@pyuvm.test()
class KillTest(CallTest):
    """Instrument kill on a deep continuous book, on a crossed call book, right behind an open, and when halted."""

    PORTS = (0, 1, 2, 3)
    INSTRUMENTS = (50, 53)

    def deep_book(self, env, instrument, levels, crossed):
        for index in range(levels):
            for port in (1, 2, 3):
                display = 2 if port == 3 else 0
                bid = 199 - index + (levels if crossed else 0)
                ask = 201 + index
                if crossed:
                    self.call_order(env, port, BUY, bid, 3 + port, instrument, display=display)
                    self.call_order(env, port, SELL, ask, 2 + port, instrument, display=display)
                else:
                    self.order(env, port, BUY, bid, 3 + port, instrument, display=display)
                    self.order(env, port, SELL, ask, 2 + port, instrument, display=display)

    async def scenario(self, env):
        await self.preopen(env, (51, 52), reference=200)
        self.deep_book(env, 50, 20, False)
        self.deep_book(env, 51, 6, True)
        self.deep_book(env, 52, 20, True)
        self.order(env, 1, BUY, 190, 4, 53)
        await self.settle(env, cycles=400)

        self.kills = []
        await self.command(env, Ev.CMD_KILL_INSTR, 50)
        await self.command(env, Ev.CMD_KILL_INSTR, 51)
        self.call_books.pop(51)
        await self.command(env, Ev.CMD_INSTR_STATE, 52, StateCmd.OPEN)
        self.expect_auction(52, 200)
        await self.command(env, Ev.CMD_KILL_INSTR, 52)
        await self.command(env, Ev.CMD_INSTR_STATE, 53, StateCmd.HALT)
        await self.command(env, Ev.CMD_KILL_INSTR, 53)
        await self.command(env, Ev.CMD_KILL_INSTR, 70)
        await env.cycles(3000)

        for instrument in (50, 51, 52, 53):
            ids = self.order(env, 0, BUY, 200, 1, instrument)
            self.expect(0, ids, [reject(Rsn.INSTR_STATE)], note=f"killed instrument {instrument}")
        await self.settle(env)
        for instrument in (50, 51, 52, 53):
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.RESUME)
        await env.cycles(200)
        for instrument in (50, 51, 52, 53):
            ids = self.order(env, 0, BUY, 200, 1, instrument)
            self.expect(0, ids, [ACCEPT], [], note=f"resumed instrument {instrument}")
        await self.settle(env)

    def check_call(self, env):
        kills = [g for g in self.groups if g.item.is_event and g.msg.code == Ev.CMD_KILL_INSTR]
        self.errors.expect(len(kills) == 5, f"{len(kills)} kill commands sequenced")
        for group in kills:
            instrument = group.msg.instrument
            cancels = group.of(Rtype.CANCELLED)
            states = group.of(Rtype.JNL_STATE)
            if instrument >= 64:
                self.errors.expect([r.reason for r in group.of(Rtype.REJECTED)] == [Rsn.BAD_COMMAND],
                                   f"kill of instrument {instrument}: {group.kinds()}")
                continue
            self.errors.expect(all(r.reason == Rsn.INSTR_KILL and r.clordid == 0 for r in cancels),
                               f"instrument {instrument}: kill cancels {[(r.reason, r.clordid) for r in cancels]}")
            self.errors.expect(group.records and group.records[-1].rtype == Rtype.JNL_STATE
                               and [r.quantity for r in states] == [InstrState.HALTED],
                               f"instrument {instrument}: kill ends with {group.kinds()[-1:]}")
            bids = [r.price for r in cancels if r.side == BUY]
            asks = [r.price for r in cancels if r.side == SELL]
            order = [r.side for r in cancels]
            self.errors.expect(order == sorted(order) and bids == sorted(bids, reverse=True) and asks == sorted(asks),
                               f"instrument {instrument}: kill order {[(r.side, r.price) for r in cancels]}")
            if instrument == 50:
                self.errors.expect(len(cancels) == 120, f"instrument 50: {len(cancels)} kill cancels, expected 120")


@pyuvm.test()
class UncrossStallTest(CallTest):
    """The journal is held while an open uncrosses a deep book, the stall halts trading, and resume-all clears it."""

    PORTS = (0, 1, 2)
    INSTRUMENTS = (55,)
    STALLS = True

    async def scenario(self, env):
        await self.preopen(env, (54, 56), reference=200)
        for index in range(30):
            self.call_order(env, 1, BUY, 215 - index, 5, 54)
            self.call_order(env, 2, SELL, 185 + index, 4, 54)
        self.call_order(env, 1, BUY, 201, 3, 56)
        self.call_order(env, 2, SELL, 199, 3, 56)
        resting = self.order(env, 1, SELL, 230, 2, 55)
        await self.settle(env, cycles=400)

        await env.host.write(REG_STALL_BOUND, 30)
        self.expect_auction(54, 200)
        await self.command(env, Ev.CMD_INSTR_STATE, 54, StateCmd.OPEN)
        env.jnl.sink.pause = True
        await env.cycles(800)
        status = await env.host.read(REG_STATUS)
        self.errors.expect(status & 2, f"STATUS reads {status:#x} with the journal held through an uncross")
        env.jnl.sink.pause = False
        await env.cycles(1000)

        # Halted everywhere, cancels taken, opens refused
        ids = self.order(env, 0, BUY, 201, 1, 55)
        self.expect(0, ids, [reject(Rsn.INSTR_STATE)], note="global halt")
        self.cancel(env, 1, resting, 55)
        await self.settle(env)
        await self.command(env, Ev.CMD_INSTR_STATE, 56, StateCmd.OPEN)
        await env.cycles(100)
        await self.command(env, Ev.CMD_RESUME_ALL)
        await env.cycles(100)
        self.expect_auction(56, 200)
        await self.command(env, Ev.CMD_INSTR_STATE, 56, StateCmd.OPEN)
        await env.cycles(300)
        ids = self.order(env, 0, BUY, 201, 1, 55)
        self.expect(0, ids, [ACCEPT], [], note="after resume-all")
        await self.settle(env)

    def check_call(self, env):
        opens = [g for g in self.groups if g.item.is_event and g.msg.code == Ev.CMD_INSTR_STATE
                 and g.msg.instrument == 56 and g.msg.arg == StateCmd.OPEN]
        answers = [[r.reason for r in g.of(Rtype.REJECTED)] for g in opens]
        self.errors.expect(answers == [[Rsn.BAD_COMMAND], []], f"opens of instrument 56 answered {answers}")
        stalls = [g for g in self.groups if g.item.is_event and g.msg.code == Ev.JOURNAL_STALL]
        self.errors.expect(len(stalls) == 1, f"{len(stalls)} journal-stall events, expected one")


@pyuvm.test()
class ResumeStallRaceTest(BookTest):
    """Resume-all written around the cycle in which a held journal is declared stalled."""

    PORTS = (0, 1)
    INSTRUMENTS = (57,)
    STALLS = True
    BOUND = 24

    async def write_at(self, env, edge, word):
        """A pin-level CMD write whose access phase is sampled at the given rising edge."""
        dut = env.dut
        while env.time.edge < edge - 1:
            await RisingEdge(dut.clk_i)
        dut.apb_psel_i.value = 1
        dut.apb_penable_i.value = 0
        dut.apb_pwrite_i.value = 1
        dut.apb_paddr_i.value = REG_CMD
        dut.apb_pwdata_i.value = word
        dut.apb_pstrb_i.value = 0xF
        dut.apb_pprot_i.value = 0
        await RisingEdge(dut.clk_i)
        dut.apb_penable_i.value = 1
        await RisingEdge(dut.clk_i)
        while not int(dut.apb_pready_o.value):
            await RisingEdge(dut.clk_i)
        error = int(dut.apb_pslverr_o.value)
        dut.apb_psel_i.value = 0
        dut.apb_penable_i.value = 0
        dut.apb_pwrite_i.value = 0
        return error

    async def hold_start(self, env, found):
        dut = env.dut
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.jnl_tvalid_o.value) and not int(dut.jnl_tready_i.value):
                found.append(env.time.edge - 1)
                return

    async def scenario(self, env):
        await env.host.write(REG_STALL_BOUND, self.BOUND)
        await env.host.write64(REG_CMD_ARG_LO, 0)
        word = CmdWord(code=Ev.CMD_RESUME_ALL).pack()
        self.rounds = []
        for offset in range(-3, 4):
            await env.cycles(100)
            found = []
            watcher = cocotb.start_soon(self.hold_start(env, found))
            env.jnl.sink.pause = True
            self.order(env, 0, BUY, 190, 1, 57)
            while not found:
                await env.cycles(1)
            watcher.cancel()
            env.host.commands.append((env.time.edge, CmdWord(code=Ev.CMD_RESUME_ALL), 0))
            error = await self.write_at(env, found[0] + self.BOUND + offset, word)
            self.errors.expect(not error, f"offset {offset}: resume-all write refused")
            await env.cycles(8 * self.BOUND)
            status = await env.host.read(REG_STATUS)
            self.errors.expect(status & 2, f"offset {offset}: STATUS reads {status:#x} while the journal is "
                                           f"still held after the resume-all")
            env.jnl.sink.pause = False
            await self.settle(env, cycles=200)

            # Still halted until the next resume-all
            ids = self.order(env, 1, BUY, 191, 1, 57)
            self.expect(1, ids, [reject(Rsn.INSTR_STATE)], note=f"offset {offset}, after the race")
            await self.settle(env)
            await self.command(env, Ev.CMD_RESUME_ALL)
            await env.cycles(100)
            status = await env.host.read(REG_STATUS)
            self.errors.expect(not status & 2, f"offset {offset}: STATUS reads {status:#x} after a later resume-all")
            ids = self.order(env, 1, BUY, 189, 1, 57)
            self.expect(1, ids, [ACCEPT], [], note=f"offset {offset}, after the later resume-all")
            await self.settle(env)


@pyuvm.test()
class UncrossEmptyLevelsRateTest(CallTest):
    """An uncross of one-lot levels in which every fill empties the best bid and the best ask, timed on the
    journal port with every output ready."""

    PORTS = (0, 1, 2)
    INSTRUMENT = 58

    async def scenario(self, env):
        await self.preopen(env, (self.INSTRUMENT,), reference=100)
        for offset in range(30):
            self.call_order(env, 1, BUY, 100 + offset, 1, self.INSTRUMENT)
            self.call_order(env, 2, SELL, 71 + offset, 1, self.INSTRUMENT)
        await self.settle(env, cycles=400)

        self.expect_auction(self.INSTRUMENT, 100)
        await self.command(env, Ev.CMD_INSTR_STATE, self.INSTRUMENT, StateCmd.OPEN)
        await env.cycles(1500)
        await self.settle(env)

    def check_call(self, env):
        trades = self.open_trades(env)
        fills = [(report.price, report.quantity) for report, _ in trades]
        self.errors.expect(fills == [(100, 1)] * 30, f"uncross fills {fills}, expected 30 of one lot at 100")

        emptied = [(msg.side, msg.price) for msg in md_messages(env)
                   if msg.mtype == Md.LEVEL and msg.instrument == self.INSTRUMENT and msg.quantity == 0]
        want = [level for offset in range(30) for level in ((BUY, 129 - offset), (SELL, 71 + offset))]
        self.errors.expect(emptied == want, f"emptied levels {emptied}, expected bid and ask in turn from the "
                                            f"outside in")

        gaps = [b - a for (_, a), (_, b) in zip(trades, trades[1:])]
        worst = max(gaps, default=0)
        env.log.info("uncross of emptied levels: %d fills, worst gap %d cycles", len(trades), worst)
        self.figures.expect(worst <= 4, f"uncross trade records up to {worst} cycles apart on the journal port, "
                                        f"gaps {gaps}")

"""Top-level tests of trading states, call phases, volatility interruptions, halts and the instrument kill."""

import random

import cocotb
import pyuvm

from model.codes import MASK32, Ev, InstrState, Md, Msg, StateCmd
from model.layouts import JournalRecord, MdMsg, SessionCfg
from tb_book import (ACCEPT, BookTest, Rsn, Rtype, Side, arg_bands, arg_limits, cancelled, md_messages,
                     reject, replaced, scale)
from tb_env import REG_STALL_BOUND
from tb_top_auction import CallTest

BUY, SELL = Side.BUY, Side.SELL
STATE = (Rtype.JNL_STATE, 0)


def state_trail(groups):
    """Instrument to the list of states that its state records reported, in sequence."""
    trail = {}
    for group in groups:
        for record in group.records:
            if record.rtype == Rtype.JNL_STATE:
                trail.setdefault(record.instrument, []).append(record.quantity)
    return trail


def auction_list(env):
    found = {}
    for msg in md_messages(env):
        if msg.mtype == Md.AUCTION:
            found.setdefault(msg.instrument, []).append((msg.price, msg.quantity))
    return found


def is_event(group, code, instrument=None, arg=None):
    if not group.item.is_event or group.msg.code != code:
        return False
    return (instrument is None or group.msg.instrument == instrument) and (arg is None or group.msg.arg == arg)


def tick_count(env):
    count = 0
    for frame in env.jnl.frames:
        if len(frame.beats) == 6:
            record = JournalRecord.from_beats(frame.beats)
            count += record.item.is_event and record.item.message().code == Ev.TICK
    return count


async def next_tick(env, limit=20000):
    """Wait until one more tick has been journaled."""
    start = tick_count(env)
    for _ in range(limit // 16):
        await env.cycles(16)
        if tick_count(env) > start:
            return
    raise AssertionError("no tick journaled")


def journal_timed(env):
    """Journal records with the edge at which each began on the port."""
    return [(JournalRecord.from_beats(frame.beats), frame.first) for frame in env.jnl.frames]


def command_edge(timed, code, instrument, arg=None):
    """Index and edge of the last journaled command of this code for the instrument."""
    found = None
    for index, (record, edge) in enumerate(timed):
        if record.is_input and record.item.is_event:
            event = record.item.message()
            if event.code == code and event.instrument == instrument and (arg is None or event.arg == arg):
                found = (index, edge)
    return found


@pyuvm.test()
class TieBreakTest(CallTest):
    """Directed uncross cases for each rule of the price choice, touching and saturated books, with the price
    from our own computation of the rules."""

    PORTS = (0, 1, 2)
    HUGE = 0x7FFFFFFF
    # instrument, reference, bids, asks, deciding rule (0 when there is one candidate)
    CASES = [
        (1, 100, {105: 4, 103: 2, 101: 6}, {99: 3, 101: 5, 104: 4}, 1),
        (2, 100, {102: 5, 100: 5}, {100: 5, 102: 1}, 2),
        (3, 100, {103: 5, 100: 9}, {99: 6, 101: 4}, 3),
        (4, 100, {103: 6, 101: 4}, {99: 5, 102: 9}, 3),
        (5, 90, {102: 8, 100: 2}, {100: 8, 102: 2}, 4),
        (6, 120, {102: 8, 100: 2}, {100: 8, 102: 2}, 4),
        (7, 101, {102: 8, 100: 2}, {100: 8, 102: 2}, 5),
        (8, 0, {101: 5}, {100: 5}, 4),
        (9, 300, {110: 5, 106: 5}, {104: 5, 108: 5}, 4),
        (10, 100, {100: 5}, {100: 3}, 0),
        (11, 100, {103: HUGE, 102: HUGE, 101: HUGE}, {98: HUGE, 99: HUGE, 100: HUGE}, 4),
    ]

    def expect_auction(self, instrument, reference, rule=None):
        super().expect_auction(instrument, reference, rule)
        result = self.auctions[instrument][-1]
        if result is not None:
            self.auctions[instrument][-1] = (result[0], min(result[1], MASK32), result[2])

    async def scenario(self, env):
        for instrument, reference, _, _, _ in self.CASES:
            await self.preopen(env, (instrument,), reference=reference)
        await self.preopen(env, (12, 13, 14), reference=100)

        # Each level split over two sessions, the second half first on odd instruments
        for instrument, reference, bids, asks, rule in self.CASES:
            for side, book in ((BUY, bids), (SELL, asks)):
                for price, quantity in book.items():
                    half = quantity // 2
                    ports = (2, 1) if instrument % 2 else (1, 2)
                    if half:
                        self.call_order(env, ports[0], side, price, half, instrument)
                    self.call_order(env, ports[1], side, price, quantity - half, instrument)
            self.expect_auction(instrument, reference, rule)
            await self.settle(env, cycles=40)

        # Asks only, one tick apart and not crossed, and an iceberg whose hidden part decides the volume
        self.call_order(env, 1, SELL, 101, 4, 12)
        self.call_order(env, 1, SELL, 99, 4, 12)
        self.call_order(env, 1, BUY, 99, 4, 13)
        self.call_order(env, 2, SELL, 100, 4, 13)
        self.call_order(env, 1, BUY, 103, 12, 14, display=1)
        self.call_order(env, 2, BUY, 101, 3, 14)
        self.call_order(env, 2, SELL, 100, 5, 14)
        self.call_order(env, 1, SELL, 102, 9, 14, display=2)
        for instrument in (12, 13, 14):
            self.expect_auction(instrument, 100)
        await self.settle(env, cycles=200)

        for instrument in range(1, 15):
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.OPEN)
        await env.cycles(2000)

        # The uncross price is the band's new reference
        for instrument in (1, 5, 11):
            await self.command(env, Ev.CMD_SET_BANDS, instrument, arg_bands(dynamic=2))
        await env.cycles(60)
        for instrument in (1, 5, 11):
            self.order(env, 0, BUY, 106, 1, instrument)
            self.order(env, 0, SELL, 96, 1, instrument)
        await self.settle(env)


def search_bound(asks, bids):
    """Uncross search bound of the specification for the ask and bid levels in the crossed range."""
    return 9 * asks // 4 + bids + 60


@pyuvm.test()
class WindowUncrossTest(CallTest):
    """Both sides at every price of a recentered window, so 512 candidates, with the search and fill time measured
    against a two-candidate book."""

    PORTS = (0, 1, 2)
    BASE = 512
    WIDE = 20
    SMALL = 21

    async def scenario(self, env):
        await self.preopen(env, (self.WIDE, self.SMALL), reference=self.BASE + 256)
        await self.command(env, Ev.CMD_RECENTER, self.WIDE, self.BASE)
        await self.command(env, Ev.CMD_RECENTER, self.SMALL, self.BASE)
        await env.cycles(60)
        for offset in range(512):
            self.call_order(env, 1, BUY, self.BASE + offset, 1, self.WIDE)
            self.call_order(env, 2, SELL, self.BASE + offset, 1, self.WIDE)
        self.call_order(env, 1, BUY, self.BASE + 257, 1, self.SMALL)
        self.call_order(env, 2, SELL, self.BASE + 256, 1, self.SMALL)
        self.expect_auction(self.WIDE, self.BASE + 256)
        self.expect_auction(self.SMALL, self.BASE + 256)
        await self.settle(env, cycles=400)

        await self.command(env, Ev.CMD_INSTR_STATE, self.SMALL, StateCmd.OPEN)
        await env.cycles(400)
        await self.command(env, Ev.CMD_INSTR_STATE, self.WIDE, StateCmd.OPEN)
        await env.cycles(5000)
        self.order(env, 0, BUY, self.BASE + 300, 3, self.WIDE)
        await self.settle(env)

    def search_time(self, timed, instrument):
        """Cycles from the open's input record to the first trade record after it on the journal port."""
        index, start = command_edge(timed, Ev.CMD_INSTR_STATE, instrument, StateCmd.OPEN)
        for record, edge in timed[index + 1:]:
            if record.report.rtype == Rtype.JNL_TRADE:
                return edge - start
        return None

    def check_call(self, env):
        timed = journal_timed(env)
        small = self.search_time(timed, self.SMALL)
        wide = self.search_time(timed, self.WIDE)
        env.log.info("uncross start: %s cycles for 512 candidates, %s for 2", wide, small)
        if wide is None or small is None:
            self.errors.append(f"no uncross trade after an open: wide {wide}, small {small}")
            return
        # The specification bounds the search by 9 * NA / 4 + NB + 60 cycles for NA ask and NB bid levels in the
        # crossed range. The two-candidate book's time stands for the command and first-fill latency around it.
        bound = search_bound(512, 512)
        self.errors.expect(wide <= small + bound, f"512-candidate search took {wide} cycles to its first trade, "
                                                  f"{wide - small} more than the two-candidate book, bound {bound}")

        # Fill pacing on the market data port, where every fill empties a level on each side. An uncross sends
        # no trade messages, so each fill is counted by the bid level it empties.
        md = [(MdMsg.from_beats(frame.beats), frame.first) for frame in env.md.frames]
        trades = [edge for msg, edge in md if msg.mtype == Md.LEVEL and msg.instrument == self.WIDE
                  and msg.side == BUY and msg.quantity == 0]
        auction = [edge for msg, edge in md if msg.mtype == Md.AUCTION and msg.instrument == self.WIDE]
        if not trades or not auction:
            self.errors.append("no uncross fills on the market data port")
            return
        fills = len([t for t in trades if t < auction[0]])
        span = auction[0] - trades[0]
        env.log.info("uncross execution: %d fills in %d cycles on the market data port", fills, span)
        self.errors.expect(fills == 256, f"{fills} uncross fills, expected 256")
        self.figures.expect(span <= 4 * fills + 12,
                            f"{fills} uncross fills took {span} cycles on the market data port")


@pyuvm.test()
class MoveToContinuousTest(CallTest):
    """Every way into continuous trading uncrosses a crossed book first, closes keep the book, and commands that
    are not allowed are refused in each state."""

    PORTS = (0, 1, 2)
    TICK_INTERVAL = 4096

    def crossed_call(self, env, instrument):
        self.call_order(env, 1, BUY, 203, 4, instrument)
        self.call_order(env, 1, BUY, 201, 3, instrument, display=1)
        self.call_order(env, 2, SELL, 199, 5, instrument)
        self.call_order(env, 2, SELL, 202, 2, instrument)

    async def state(self, env, instrument, command):
        await self.command(env, Ev.CMD_INSTR_STATE, instrument, command)

    async def scenario(self, env):
        await self.preopen(env, (30, 31, 32, 33), reference=200)
        for instrument in (34, 35):
            await self.command(env, Ev.CMD_SET_REF_PRICE, instrument, 200)
            await self.command(env, Ev.CMD_SET_BANDS, instrument, arg_bands(dynamic=4))
            await self.command(env, Ev.CMD_SET_LIMITS, instrument, arg_limits(iceberg_shift=8, vi_ticks=3))
            await self.state(env, instrument, StateCmd.OPEN)
        for instrument in (30, 31, 32, 33):
            self.crossed_call(env, instrument)
        for instrument in (34, 35):
            self.order(env, 2, SELL, 201, 2, instrument)
            self.order(env, 2, SELL, 210, 2, instrument)
        await self.settle(env)

        # Closed with a crossed book, then opened from closed
        await self.state(env, 30, StateCmd.CLOSE)
        await self.state(env, 30, StateCmd.HALT)
        await self.state(env, 30, StateCmd.RESUME)
        await env.cycles(60)
        ids = self.order(env, 0, BUY, 200, 1, 30)
        self.expect(0, ids, [reject(Rsn.INSTR_STATE)], note="closed")
        await self.settle(env)
        self.expect_auction(30, 200)
        await self.state(env, 30, StateCmd.OPEN)

        # Closed, pre-open again with more orders, then opened
        await self.state(env, 31, StateCmd.CLOSE)
        await self.state(env, 31, StateCmd.PREOPEN)
        await env.cycles(60)
        self.call_order(env, 0, SELL, 198, 1, 31)
        await self.settle(env)
        self.expect_auction(31, 200)
        await self.state(env, 31, StateCmd.OPEN)

        # Halted from pre-open: open refused, resume back to pre-open, then the open uncrosses
        await self.state(env, 32, StateCmd.HALT)
        await self.state(env, 32, StateCmd.OPEN)
        await self.state(env, 32, StateCmd.HALT)
        await self.state(env, 32, StateCmd.RESUME)
        await self.state(env, 32, StateCmd.PREOPEN)
        await env.cycles(60)
        self.expect_auction(32, 200)
        await self.state(env, 32, StateCmd.OPEN)
        await self.state(env, 32, StateCmd.OPEN)
        await self.state(env, 32, StateCmd.RESUME)

        # Killed in pre-open, resumed into an empty pre-open
        await self.command(env, Ev.CMD_KILL_INSTR, 33)
        self.call_books.pop(33)
        await self.command(env, Ev.CMD_KILL_INSTR, 33)
        await self.state(env, 33, StateCmd.RESUME)
        await env.cycles(60)
        self.call_order(env, 1, BUY, 200, 2, 33)
        self.call_order(env, 2, SELL, 200, 2, 33)
        await self.settle(env)
        self.expect_auction(33, 200)
        await self.state(env, 33, StateCmd.OPEN)

        # Interruptions left by a close, with the crossed book kept, and by a tick
        for instrument in (34, 35):
            ids = self.order(env, 0, BUY, 212, 6, instrument)
            self.expect(0, ids, [ACCEPT, STATE], [(201, 2)], note="breach")
        await self.settle(env)
        self.order(env, 1, SELL, 205, 3, 34)
        self.order(env, 1, SELL, 205, 3, 35)
        await self.settle(env)
        await self.state(env, 34, StateCmd.CLOSE)
        await env.cycles(60)
        await self.wait_ticks(env, 3)
        await self.state(env, 34, StateCmd.PREOPEN)
        await env.cycles(100)
        await self.state(env, 34, StateCmd.OPEN)
        await env.cycles(600)
        await self.wait_ticks(env, 1)

        # A continuous book halted and resumed without a cross, and a killed closed instrument stays closed
        await self.state(env, 35, StateCmd.HALT)
        await self.state(env, 35, StateCmd.RESUME)
        await self.command(env, Ev.CMD_KILL_INSTR, 36)
        await self.state(env, 36, StateCmd.RESUME)
        await self.state(env, 36, StateCmd.RESUME)
        await env.cycles(100)
        ids = self.order(env, 0, BUY, 200, 1, 36)
        self.expect(0, ids, [reject(Rsn.INSTR_STATE)], note="killed while closed, resumed")
        for instrument in (30, 31, 32, 33):
            self.order(env, 0, SELL, 190, 1, instrument)
            self.order(env, 0, BUY, 215, 1, instrument)
        await self.settle(env)

    def check_call(self, env):
        trail = state_trail(self.groups)
        want = {
            30: [InstrState.CLOSED, InstrState.CONTINUOUS],
            31: [InstrState.CLOSED, InstrState.PREOPEN, InstrState.CONTINUOUS],
            32: [InstrState.HALTED, InstrState.PREOPEN, InstrState.CONTINUOUS],
            33: [InstrState.HALTED, InstrState.HALTED, InstrState.PREOPEN, InstrState.CONTINUOUS],
            34: [InstrState.VOLATILITY, InstrState.CLOSED, InstrState.PREOPEN, InstrState.CONTINUOUS],
            35: [InstrState.VOLATILITY, InstrState.CONTINUOUS, InstrState.HALTED, InstrState.CONTINUOUS],
            36: [InstrState.HALTED, InstrState.CLOSED],
        }
        for instrument, states in want.items():
            seen = trail.get(instrument, [])
            self.errors.expect(seen[-len(states):] == states, f"instrument {instrument}: states {seen}, ending "
                                                             f"{[InstrState(s).name for s in states]}")
        refused = [(g.msg.instrument, g.msg.arg) for g in self.groups if g.item.is_event
                   and g.msg.code == Ev.CMD_INSTR_STATE and g.of(Rtype.REJECTED, Rsn.BAD_COMMAND)]
        want_refused = [(30, StateCmd.HALT), (30, StateCmd.RESUME), (32, StateCmd.OPEN), (32, StateCmd.HALT),
                        (32, StateCmd.PREOPEN), (32, StateCmd.OPEN), (32, StateCmd.RESUME), (36, StateCmd.RESUME)]
        self.errors.expect(refused == want_refused, f"refused commands {refused}, expected {want_refused}")
        auctions = auction_list(env)
        for instrument in (34, 35):
            self.errors.expect(len(auctions.get(instrument, [])) == 1,
                               f"instrument {instrument}: auctions {auctions.get(instrument)}, expected one")


@pyuvm.test()
class InterruptionRulesTest(BookTest):
    """Interruptions started by an iceberg, a sell limit, a replace and orders that fill nothing, their counts
    through halts, kills and limit changes, and two ending on one tick."""

    PORTS = (0, 1, 2)
    TICK_INTERVAL = 4096
    INSTRUMENTS = tuple(range(40, 50))

    async def scenario(self, env):
        for instrument in self.INSTRUMENTS:
            await self.paced_command(env, Ev.CMD_SET_BANDS, instrument, arg=arg_bands(dynamic=5))
            await self.paced_command(env, Ev.CMD_SET_LIMITS, instrument,
                                     arg=arg_limits(iceberg_shift=8, vi_ticks=20 if instrument == 42 else 3))
        for instrument in self.INSTRUMENTS:
            self.order(env, 1, SELL, 203, 2, instrument)
            self.order(env, 1, SELL, 209, 2, instrument)
            self.order(env, 1, BUY, 197, 2, instrument)
            self.order(env, 1, BUY, 191, 2, instrument)
        moved = self.order(env, 2, BUY, 195, 6, 42)
        await self.settle(env)

        # Five ways in, each remainder by its type
        ids = self.order(env, 0, BUY, 212, 10, 40, display=3)
        self.expect(0, ids, [ACCEPT, STATE], [(203, 2)], note="iceberg rests in the interruption")
        ids = self.order(env, 0, SELL, 188, 7, 41)
        self.expect(0, ids, [ACCEPT, STATE], [(197, 2)], note="sell limit")
        ids = self.replace(env, 2, moved, BUY, 210, 6, 42)
        self.expect(2, ids, [replaced(), STATE], [(203, 2)], note="replace that loses its place")
        await self.command(env, Ev.CMD_SET_REF_PRICE, 43, 190)
        await env.cycles(40)
        ids = self.market(env, 0, BUY, 3, 43)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.BAND_BREACH), STATE], [], note="market that fills nothing")
        await self.command(env, Ev.CMD_SET_REF_PRICE, 44, 215)
        await env.cycles(40)
        ids = self.ioc(env, 0, SELL, 150, 3, 44)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.BAND_BREACH), STATE], [], note="IOC that fills nothing")
        ids = self.fok(env, 0, BUY, 215, 2, 45)
        self.expect(0, ids, [ACCEPT], [(203, 2)], note="FOK filled inside the band")
        ids = self.fok(env, 0, BUY, 215, 2, 45)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [], note="FOK behind a moved reference")
        ids = self.post_only(env, 0, BUY, 215, 2, 46)
        self.expect(0, ids, [reject(Rsn.POST_ONLY_CROSS)], note="post-only does not sweep")
        await self.settle(env)

        # Orders that cross in the interruption
        self.order(env, 2, SELL, 196, 4, 40, display=1)
        self.order(env, 2, BUY, 206, 3, 41)
        self.order(env, 2, SELL, 199, 8, 42)
        await self.settle(env)

        # Halt right after a tick, resume five ticks later, and the end falls on the second tick after it
        await next_tick(env)
        await self.command(env, Ev.CMD_INSTR_STATE, 40, StateCmd.HALT)
        await self.command(env, Ev.CMD_KILL_INSTR, 41)
        for _ in range(5):
            await next_tick(env)
        await self.command(env, Ev.CMD_INSTR_STATE, 40, StateCmd.RESUME)
        await self.command(env, Ev.CMD_INSTR_STATE, 41, StateCmd.RESUME)

        await env.cycles(40)
        ids = self.order(env, 2, BUY, 200, 1, 41)
        self.expect(2, ids, [ACCEPT], [], note="resumed into the interruption after a kill")
        await self.settle(env)

        # A length below the count ends the interruption on the next tick
        for _ in range(2):
            await next_tick(env)
        await self.command(env, Ev.CMD_SET_LIMITS, 42, arg_limits(iceberg_shift=8, vi_ticks=1))
        await self.command(env, Ev.CMD_SET_LIMITS, 45, arg_limits(iceberg_shift=8, vi_ticks=0))
        await self.command(env, Ev.CMD_SET_BANDS, 45, arg_bands(dynamic=1))
        await env.cycles(40)

        # Two instruments entered in falling order end on one tick in ascending order
        await next_tick(env)
        self.order(env, 0, BUY, 215, 3, 47)
        self.order(env, 0, SELL, 180, 3, 46)
        self.order(env, 0, BUY, 215, 3, 45)
        await self.settle(env)
        await self.wait_ticks(env, 5)

    def check(self, env):
        trail = state_trail(self.groups)
        for instrument in (40, 41, 42, 43, 44, 46, 47):
            seen = trail.get(instrument, [])
            self.errors.expect(InstrState.VOLATILITY in seen and seen[-1] == InstrState.CONTINUOUS,
                               f"instrument {instrument}: states {seen}")
        auctions = auction_list(env)
        for instrument in (40, 42):
            self.errors.expect(instrument in auctions, f"instrument {instrument}: no uncross, auctions {auctions}")
        self.errors.expect(41 not in auctions, f"instrument 41 uncrossed an empty book: {auctions.get(41)}")

        # Ticks counted from the entry to the halt and from the resume to the end
        ticks = 0
        marks = {}
        for group in self.groups:
            if is_event(group, Ev.TICK):
                ticks += 1
            for name, code, instrument, arg in (("halt", Ev.CMD_INSTR_STATE, 40, StateCmd.HALT),
                                                ("resume", Ev.CMD_INSTR_STATE, 40, StateCmd.RESUME),
                                                ("limit", Ev.CMD_SET_LIMITS, 42, None)):
                if is_event(group, code, instrument, arg):
                    marks[name] = ticks
            for record in group.records:
                if record.rtype != Rtype.JNL_STATE or record.instrument not in (40, 42):
                    continue
                if record.quantity == InstrState.VOLATILITY:
                    marks.setdefault(("start", record.instrument), ticks)
                elif record.quantity == InstrState.CONTINUOUS and is_event(group, Ev.TICK):
                    marks.setdefault(("end", record.instrument), ticks)
        try:
            before = marks["halt"] - marks[("start", 40)]
            after = marks[("end", 40)] - marks["resume"]
            env.log.info("instrument 40: %d ticks before its halt, %d after its resume", before, after)
            self.errors.expect(0 < before < 3 and after == 3 - before,
                               f"instrument 40: {before} ticks before the halt and {after} after the resume")
            self.errors.expect(marks[("end", 42)] == marks["limit"] + 1,
                               f"instrument 42 ended at tick {marks[('end', 42)]}, its length was cut after tick "
                               f"{marks['limit']}")
        except KeyError as missing:
            self.errors.append(f"no journal record for {missing} of the tick count")

        # Both interruptions of the last step end within one tick, the lower instrument first
        ends = [(index, r.instrument) for index, group in enumerate(self.groups) if is_event(group, Ev.TICK)
                for r in group.records if r.rtype == Rtype.JNL_STATE and r.instrument in (46, 47)]
        self.errors.expect([i for _, i in ends] == [46, 47] and ends[0][0] == ends[1][0],
                           f"ends of instruments 46 and 47 (tick group, instrument): {ends}")


@pyuvm.test()
class BandReferenceTest(BookTest):
    """The dynamic band follows the last fill price of each message, for buy, sell and iceberg aggressors and after
    an uncross."""

    PORTS = (0, 1, 2)
    INSTRUMENTS = (20, 21, 22, 24, 26, 27, 28)
    TICK_INTERVAL = 4096

    async def scenario(self, env):
        for instrument in self.INSTRUMENTS + (23,):
            await self.command(env, Ev.CMD_SET_BANDS, instrument, arg_bands(dynamic=4))
        await self.command(env, Ev.CMD_SET_LIMITS, 24, arg_limits(iceberg_shift=8, vi_ticks=1))
        await self.command(env, Ev.CMD_SET_LIMITS, 28, arg_limits(iceberg_shift=8, vi_ticks=3))
        await self.command(env, Ev.CMD_SET_REF_PRICE, 23, 200)
        await self.command(env, Ev.CMD_INSTR_STATE, 23, StateCmd.PREOPEN)
        for price in (199, 197, 195):
            self.order(env, 1, BUY, price, 2, 20)
            self.order(env, 1, BUY, price, 2, 22)
        for price in (201, 203, 205):
            self.order(env, 1, SELL, price, 2, 21)
        self.order(env, 1, BUY, 207, 3, 23)
        self.order(env, 2, SELL, 206, 3, 23)
        await self.settle(env)

        # One fill moves the reference by one tick, so the next sweep reaches four ticks further
        ids = self.order(env, 0, SELL, 199, 2, 20)
        self.expect(0, ids, [ACCEPT], [(199, 2)], note="sell sets the reference")
        ids = self.order(env, 0, BUY, 201, 2, 21)
        self.expect(0, ids, [ACCEPT], [(201, 2)], note="buy sets the reference")
        ids = self.order(env, 0, SELL, 199, 2, 22, display=1)
        self.expect(0, ids, [ACCEPT], [(199, 2)], note="iceberg sell sets the reference")
        await self.settle(env)
        ids = self.order(env, 0, SELL, 190, 4, 20)
        self.expect(0, ids, [ACCEPT], [(197, 2), (195, 2)], note="sell sweep within the moved band")
        ids = self.order(env, 0, BUY, 210, 4, 21)
        self.expect(0, ids, [ACCEPT], [(203, 2), (205, 2)], note="buy sweep within the moved band")
        ids = self.order(env, 0, SELL, 190, 4, 22, display=1)
        self.expect(0, ids, [ACCEPT], [(197, 2), (195, 2)], note="iceberg sell sweep within the moved band")
        await self.settle(env)

        # The uncross at 206 or 207 moves the reference there
        await self.command(env, Ev.CMD_INSTR_STATE, 23, StateCmd.OPEN)
        await env.cycles(200)
        self.order(env, 1, SELL, 210, 2, 23)
        self.order(env, 1, BUY, 203, 2, 23)
        await self.settle(env)
        ids = self.order(env, 0, BUY, 210, 2, 23)
        self.expect(0, ids, [ACCEPT], [(210, 2)], note="buy within the band of the uncross price")
        await self.settle(env)
        ids = self.order(env, 0, SELL, 203, 2, 23)
        self.expect(0, ids, [ACCEPT, STATE], [], note="sell beyond the band of the last fill")
        await self.settle(env)

        # Interruptions of one and three ticks that end in an uncross at 207, then a fill at 205 moves the
        # reference on
        for instrument in (24, 28):
            self.order(env, 1, SELL, 202, 2, instrument)
            self.order(env, 1, SELL, 210, 2, instrument)
        await self.settle(env)
        for instrument in (24, 28):
            ids = self.order(env, 0, BUY, 212, 4, instrument)
            self.expect(0, ids, [ACCEPT, STATE], [(202, 2)], note="breach")
        await self.settle(env)
        for instrument in (24, 28):
            self.order(env, 2, SELL, 207, 2, instrument)
        await self.settle(env)
        await self.wait_ticks(env, 4)
        for instrument in (24, 28):
            self.order(env, 1, BUY, 205, 2, instrument)
            self.order(env, 1, BUY, 202, 2, instrument)
        await self.settle(env)
        for instrument in (24, 28):
            ids = self.order(env, 0, SELL, 205, 2, instrument)
            self.expect(0, ids, [ACCEPT], [(205, 2)], note="first fill after the uncross")
        await self.settle(env)
        for instrument in (24, 28):
            ids = self.order(env, 0, SELL, 190, 2, instrument)
            self.expect(0, ids, [ACCEPT], [(202, 2)], note="within the band of 205 but not of 207")
        await self.settle(env)

        # A kill or a halt keeps the last trade price of 204 through the resume
        for instrument in (26, 27):
            self.order(env, 1, SELL, 204, 2, instrument)
            self.order(env, 0, BUY, 204, 2, instrument)
        await self.settle(env)
        await self.command(env, Ev.CMD_KILL_INSTR, 26)
        await self.command(env, Ev.CMD_INSTR_STATE, 27, StateCmd.HALT)
        await env.cycles(100)
        for instrument in (26, 27):
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.RESUME)
        await env.cycles(100)
        for instrument in (26, 27):
            self.order(env, 1, BUY, 196, 2, instrument)
        await self.settle(env)
        for instrument in (26, 27):
            ids = self.order(env, 0, SELL, 190, 2, instrument)
            self.expect(0, ids, [ACCEPT, STATE], [], note="eight below the last trade price after the resume")
        await self.settle(env)


@pyuvm.test()
class OverlapReferenceTest(BookTest):
    """A message that moves the last trade price directly followed by a message on another instrument, and then a
    sweep that only the new reference stops."""

    PORTS = (0, 1, 2)
    SWEPT = tuple(range(10, 18))
    OTHER = tuple(range(50, 58))
    INSTRUMENTS = SWEPT + OTHER

    async def scenario(self, env):
        for instrument in self.SWEPT:
            await self.paced_command(env, Ev.CMD_SET_BANDS, instrument, arg=arg_bands(dynamic=6))
        for instrument in self.SWEPT:
            self.order(env, 1, SELL, 204, 2, instrument)
            self.order(env, 1, SELL, 205, 2, instrument)
            self.order(env, 1, BUY, 196, 2, instrument)
        owned = {}
        for instrument in self.OTHER:
            self.order(env, 1, SELL, 210, 3, instrument)
            owned[instrument] = self.order(env, 0, BUY, 190, 2, instrument)
        await self.settle(env)

        # Both messages from one port, so they are sequenced one after the other
        for index, (swept, other) in enumerate(zip(self.SWEPT, self.OTHER)):
            if index < 4:
                ids = self.order(env, 0, BUY, 205, 4, swept)
            else:
                ids = self.market(env, 0, BUY, 4, swept)
            self.expect(0, ids, None, [(204, 2), (205, 2)], note=f"fills on {swept}")
            kind = index % 4
            if kind == 0:
                self.replace(env, 0, owned[other], BUY, 191, 2, other)
            elif kind == 1:
                self.cancel(env, 0, owned[other], other)
            elif kind == 2:
                self.order(env, 0, BUY, 210, 1, other)
            else:
                self.order(env, 0, BUY, 180, 1, other)
            await self.settle(env)

        for swept in self.SWEPT:
            ids = self.order(env, 1, SELL, 190, 2, swept)
            self.expect(1, ids, [ACCEPT, STATE], [], note=f"nine below the last trade price on {swept}")
        await self.settle(env)


@pyuvm.test()
class UncrossPriceKeptTest(BookTest):
    """An uncross moves the last trade price, a continuous fill moves it on, and then commands that do not uncross,
    on the same and on another instrument, must leave it where the fill put it."""

    PORTS = (0, 1, 2)
    INSTRUMENTS = (31,)

    async def scenario(self, env):
        for instrument in (30, 32):
            await self.command(env, Ev.CMD_SET_BANDS, instrument, arg_bands(dynamic=4))
            await self.command(env, Ev.CMD_SET_REF_PRICE, instrument, 200)
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.PREOPEN)
            self.order(env, 1, BUY, 207, 3, instrument)
            self.order(env, 2, SELL, 206, 3, instrument)
        await self.settle(env)
        for instrument in (30, 32):
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.OPEN)
            await env.cycles(200)

        # Fills three ticks below the uncross price move the reference down
        for instrument in (30, 32):
            self.order(env, 1, BUY, 203, 2, instrument)
            self.order(env, 1, BUY, 199, 2, instrument)
        await self.settle(env)
        for instrument in (30, 32):
            ids = self.order(env, 0, SELL, 203, 2, instrument)
            self.expect(0, ids, [ACCEPT], [(203, 2)], note=f"fill inside the band of the uncross price on {instrument}")
        await self.settle(env)

        # A limit change on another instrument, and one on the instrument itself
        await self.command(env, Ev.CMD_SET_LIMITS, 31, arg_limits(iceberg_shift=8, vi_ticks=2))
        await self.settle(env)
        await self.command(env, Ev.CMD_SET_LIMITS, 32, arg_limits(iceberg_shift=8, vi_ticks=2))
        await self.settle(env)
        for instrument in (30, 32):
            ids = self.order(env, 0, SELL, 199, 2, instrument)
            self.expect(0, ids, [ACCEPT], [(199, 2)], note=f"four below the last fill on {instrument}")
        await self.settle(env)


@pyuvm.test()
class FollowerReferenceTest(BookTest):
    """A message that moves the last trade price directly followed by rejects, cancels or kills on its own
    instrument, and then a sweep that only the new reference stops."""

    PORTS = (0, 1, 2)
    INSTRUMENTS = tuple(range(18, 25))

    async def scenario(self, env):
        for instrument in self.INSTRUMENTS:
            await self.paced_command(env, Ev.CMD_SET_BANDS, instrument, arg=arg_bands(dynamic=6))
        for instrument in self.INSTRUMENTS:
            self.order(env, 1, SELL, 204, 2, instrument)
            self.order(env, 1, SELL, 205, 2, instrument)
            self.order(env, 1, BUY, 196, 2, instrument)
        self.order(env, 1, SELL, 208, 1, 18)
        live = self.order(env, 0, BUY, 150, 1, 19)
        await self.settle(env)

        followers = {
            18: lambda: self.post_only(env, 0, BUY, 208, 1, 18),
            19: lambda: self.order(env, 0, BUY, 150, 1, 19, clordid=live),
            20: lambda: self.ioc(env, 0, BUY, 180, 1, 20),
            22: lambda: self.fok(env, 0, BUY, 210, 50, 22),
            23: lambda: self.order(env, 0, BUY, 600, 1, 23),
            24: lambda: self.cancel(env, 0, 999, 24),
        }
        for instrument in self.INSTRUMENTS:
            ids = self.order(env, 0, BUY, 205, 4, instrument)
            self.expect(0, ids, [ACCEPT], [(204, 2), (205, 2)], note=f"fills on {instrument}")
            if instrument in followers:
                followers[instrument]()
            else:
                await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.HALT)
                for _ in range(4):
                    self.order(env, 2, BUY, 199, 1, instrument)
                await self.settle(env)
                await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.RESUME)
                await env.cycles(60)
            await self.settle(env)

        for instrument in self.INSTRUMENTS:
            ids = self.order(env, 1, SELL, 190, 2, instrument)
            self.expect(1, ids, [ACCEPT, STATE], [], note=f"nine below the last trade price on {instrument}")
        await self.settle(env)


@pyuvm.test()
class BandStpTest(BookTest):
    """Self-trade prevention on a level inside the band, after fills that did not move the reference."""

    PORTS = (0, 1, 2, 3, 4)
    CONFIGS = {0: SessionCfg(stp_group=1, stp_action=2), 1: SessionCfg(stp_group=1, stp_action=0),
               3: SessionCfg(stp_group=1, stp_action=0), 4: SessionCfg(stp_group=1, stp_action=1)}
    INSTRUMENTS = (25, 26, 27, 28, 29)

    async def scenario(self, env):
        for instrument in self.INSTRUMENTS:
            await self.command(env, Ev.CMD_SET_BANDS, instrument, arg_bands(dynamic=4))
        for instrument in self.INSTRUMENTS:
            self.order(env, 2, BUY, 202, 8 if instrument == 29 else 3, instrument, display=3 if instrument == 29 else 0)
            self.order(env, 1, BUY, 201, 2, instrument)
            self.order(env, 2, BUY, 199, 2, instrument)
        await self.settle(env)

        stp = cancelled(Rsn.STP)
        ids = self.order(env, 0, SELL, 186, 10, 25)
        self.expect(0, ids, [ACCEPT, stp, stp], [(202, 3)], note="cancel both")
        ids = self.order(env, 0, SELL, 186, 10, 26, display=3)
        self.expect(0, ids, [ACCEPT, stp, stp], [(202, 3)], note="iceberg aggressor, cancel both")
        ids = self.order(env, 3, SELL, 186, 10, 27)
        self.expect(3, ids, [ACCEPT, stp], [(202, 3), (199, 2)], note="cancel resting")
        ids = self.order(env, 4, SELL, 186, 10, 28)
        self.expect(4, ids, [ACCEPT, stp], [(202, 3)], note="cancel aggressor")
        ids = self.order(env, 0, SELL, 186, 14, 29, display=3)
        self.expect(0, ids, [ACCEPT, stp, stp], [(202, 3), (202, 3), (202, 2)], note="resting iceberg refreshes first")
        await self.settle(env)


@pyuvm.test()
class InterruptionStallTest(BookTest):
    """Ticks under a journal stall do not count towards the end of an interruption, and kills are taken."""

    PORTS = (0, 1, 2)
    TICK_INTERVAL = 4096
    INSTRUMENTS = (50, 51)
    STALLS = True

    async def scenario(self, env):
        for instrument in self.INSTRUMENTS:
            await self.command(env, Ev.CMD_SET_BANDS, instrument, arg_bands(dynamic=5))
            await self.command(env, Ev.CMD_SET_LIMITS, instrument, arg_limits(iceberg_shift=8, vi_ticks=3))
            self.order(env, 1, SELL, 203, 2, instrument)
            self.order(env, 1, SELL, 209, 2, instrument)
        await self.settle(env)
        for instrument in self.INSTRUMENTS:
            self.order(env, 0, BUY, 212, 6, instrument)
        await self.settle(env)
        self.order(env, 2, SELL, 204, 3, 50)
        self.order(env, 2, SELL, 204, 3, 51)
        await self.settle(env)

        # Held long enough for a stall, with ticks passing before the resume-all
        await next_tick(env)
        await env.host.write(REG_STALL_BOUND, 40)
        env.jnl.sink.pause = True
        self.order(env, 0, BUY, 100, 1, 50)
        await env.cycles(400)
        env.jnl.sink.pause = False
        await self.settle(env)
        ids = self.order(env, 2, SELL, 204, 1, 50)
        self.expect(2, ids, [reject(Rsn.INSTR_STATE)], note="global halt")
        await self.command(env, Ev.CMD_KILL_INSTR, 51)
        await self.settle(env)
        await self.wait_ticks(env, 4)
        await self.command(env, Ev.CMD_INSTR_STATE, 51, StateCmd.RESUME)
        await self.command(env, Ev.CMD_RESUME_ALL)
        await env.cycles(60)
        await self.command(env, Ev.CMD_INSTR_STATE, 51, StateCmd.RESUME)
        await env.cycles(60)
        ids = self.order(env, 2, SELL, 204, 1, 50)
        self.expect(2, ids, [ACCEPT], [], note="in the interruption after the resume-all")
        await self.settle(env)
        await self.wait_ticks(env, 4)
        self.order(env, 0, BUY, 215, 1, 50)
        self.order(env, 0, BUY, 215, 1, 51)
        await self.settle(env)

    def check(self, env):
        ticks = 0
        marks = {}
        for group in self.groups:
            if is_event(group, Ev.TICK):
                ticks += 1
            if is_event(group, Ev.CMD_RESUME_ALL):
                marks["resume"] = ticks
            for record in group.records:
                if record.rtype == Rtype.JNL_STATE and record.quantity == InstrState.CONTINUOUS \
                        and is_event(group, Ev.TICK):
                    marks.setdefault(record.instrument, ticks)
        for instrument in self.INSTRUMENTS:
            self.errors.expect(marks.get(instrument) is not None and marks.get(instrument, 0) > marks.get("resume", 0),
                               f"instrument {instrument} ended its interruption at tick {marks.get(instrument)}, the "
                               f"resume-all came after tick {marks.get('resume')}")


@pyuvm.test()
class KillPaceTest(CallTest):
    """Kills of a deep continuous book, a crossed call book, a book in an interruption and a book right behind its
    uncross, with the cancel rate measured."""

    PORTS = (0, 1, 2, 3)
    TICK_INTERVAL = 4096

    def deep(self, env, instrument, levels, crossed=False, call=False):
        place = self.call_order if call else self.order
        for index in range(levels):
            for port in (1, 2, 3):
                display = 2 if port == 3 and index % 3 == 0 else 0
                shift = levels if crossed else 0
                place(env, port, BUY, 199 - index + shift, 3 + port, instrument, display=display)
                place(env, port, SELL, 201 + index, 2 + port, instrument, display=display)

    async def scenario(self, env):
        await self.preopen(env, (61, 62), reference=200)
        await self.open_instruments(env, (60, 63), 200)
        await self.command(env, Ev.CMD_SET_BANDS, 63, arg_bands(dynamic=3))
        await self.command(env, Ev.CMD_SET_LIMITS, 63, arg_limits(iceberg_shift=8, vi_ticks=200))
        self.deep(env, 60, 60)
        self.deep(env, 61, 10, crossed=True, call=True)
        self.deep(env, 62, 25, crossed=True, call=True)
        self.order(env, 1, SELL, 202, 2, 63)
        self.order(env, 1, SELL, 208, 2, 63)
        await self.settle(env, cycles=400)
        self.order(env, 0, BUY, 212, 5, 63)
        await self.settle(env)
        self.order(env, 2, SELL, 205, 4, 63, display=1)
        self.order(env, 2, BUY, 190, 4, 63)
        await self.settle(env)

        await self.command(env, Ev.CMD_KILL_INSTR, 60)
        await self.command(env, Ev.CMD_KILL_INSTR, 61)
        self.call_books.pop(61)
        await self.command(env, Ev.CMD_KILL_INSTR, 63)
        await env.cycles(3000)

        # The kill is written in the cycles after the open, while the market data port is held
        self.expect_auction(62, 200)
        env.md.sink.pause = True
        await self.command(env, Ev.CMD_INSTR_STATE, 62, StateCmd.OPEN)
        await self.command(env, Ev.CMD_KILL_INSTR, 62)
        await env.cycles(300)
        env.md.sink.pause = False
        await env.cycles(3000)

        for instrument in (61, 63):
            await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.RESUME)
        await env.cycles(100)
        ids = self.order(env, 0, BUY, 230, 1, 61)
        self.expect(0, ids, [ACCEPT], [], note="pre-open after the kill")
        ids = self.order(env, 0, BUY, 230, 1, 63)
        self.expect(0, ids, [ACCEPT], [], note="interruption after the kill")
        await self.settle(env)

    def check_call(self, env):
        timed = journal_timed(env)
        for instrument in (60, 61, 62, 63):
            index, start = command_edge(timed, Ev.CMD_KILL_INSTR, instrument)
            cancels = 0
            end = None
            for record, edge in timed[index + 1:]:
                if record.is_input:
                    break
                if record.report.rtype == Rtype.CANCELLED:
                    cancels += 1
                    self.errors.expect(record.report.reason == Rsn.INSTR_KILL,
                                       f"instrument {instrument}: kill cancel with reason {record.report.reason}")
                if record.report.rtype == Rtype.JNL_STATE:
                    end = edge
            if end is None:
                self.errors.append(f"instrument {instrument}: kill gave no state record")
                continue
            env.log.info("kill of instrument %d: %d cancels in %d cycles", instrument, cancels, end - start)
            self.errors.expect(cancels > 0, f"instrument {instrument}: kill cancelled nothing")
        self.errors.expect(62 in auction_list(env), "instrument 62: no uncross ahead of its kill")


@pyuvm.test()
class ReducedStateTest(BookTest):
    """The interruption and call rules that differ without the auction option, checked in both builds."""

    PORTS = (0, 1, 2)
    TICK_INTERVAL = 4096
    INSTRUMENTS = (5, 6, 7)

    async def scenario(self, env):
        auction = bool(self.features["auction"])
        for instrument in self.INSTRUMENTS:
            await self.command(env, Ev.CMD_SET_BANDS, instrument, arg_bands(dynamic=5))
            await self.command(env, Ev.CMD_SET_LIMITS, instrument, arg_limits(vi_ticks=6))
        await self.command(env, Ev.CMD_SET_REF_PRICE, 8, 200)
        await self.command(env, Ev.CMD_INSTR_STATE, 8, StateCmd.PREOPEN)
        for instrument in self.INSTRUMENTS:
            self.order(env, 1, SELL, 203, 2, instrument)
            self.order(env, 1, SELL, 209, 2, instrument)
        kept = self.order(env, 1, BUY, 190, 2, 5)
        await self.settle(env)

        # The breach, for a limit and an IOC
        ids = self.order(env, 0, BUY, 212, 6, 5)
        limit = [ACCEPT, STATE] if auction else [ACCEPT, cancelled(Rsn.BAND_BREACH), STATE]
        self.expect(0, ids, limit, [(203, 2)], note="limit across the band")
        ids = self.ioc(env, 0, BUY, 212, 6, 6)
        self.expect(0, ids, [ACCEPT, cancelled(Rsn.BAND_BREACH), STATE], [(203, 2)], note="IOC across the band")
        await self.settle(env)

        # New orders and replaces only with the auction, cancels always
        call = ACCEPT if auction else reject(Rsn.INSTR_STATE)
        ids = self.order(env, 2, BUY, 195, 1, 5)
        self.expect(2, ids, [call], [], note="new order in the interruption")
        ids = self.replace(env, 1, kept, BUY, 191, 2, 5)
        self.expect(1, ids, [replaced() if auction else reject(Rsn.INSTR_STATE)], note="replace in the interruption")
        await self.settle(env)
        ids = self.cancel(env, 1, ids if auction else kept, 5)
        self.expect(1, ids, [cancelled(Rsn.USER_CANCEL)], msg_type=Msg.CANCEL, note="cancel in the interruption")
        ids = self.order(env, 2, SELL, 201, 1, 6)
        self.expect(2, ids, [call], [], note="sell in the interruption")
        await self.settle(env)

        # Halt and resume inside it, and a kill
        await self.command(env, Ev.CMD_INSTR_STATE, 6, StateCmd.HALT)
        await self.command(env, Ev.CMD_INSTR_STATE, 6, StateCmd.RESUME)
        await self.command(env, Ev.CMD_KILL_INSTR, 5)
        await env.cycles(200)
        await self.command(env, Ev.CMD_INSTR_STATE, 5, StateCmd.RESUME)
        await env.cycles(60)
        ids = self.order(env, 2, BUY, 195, 1, 5)
        self.expect(2, ids, [call], [], note="resumed into the interruption")
        await self.settle(env)

        # Pre-open: touching or crossing orders only with the auction
        cross = ACCEPT if auction else reject(Rsn.CALL_PHASE)
        self.order(env, 1, SELL, 201, 3, 8)
        self.order(env, 1, BUY, 198, 3, 8)
        await self.settle(env)
        for side, price in ((BUY, 201), (BUY, 204), (SELL, 198), (SELL, 195)):
            ids = self.order(env, 2, side, price, 1, 8)
            self.expect(2, ids, [cross], [], note=f"crossing {side.name} at {price} in pre-open")
        ids = self.order(env, 2, BUY, 200, 1, 8)
        self.expect(2, ids, [ACCEPT], [], note="inside the spread in pre-open")
        await self.settle(env)

        await self.wait_ticks(env, 7)
        await self.command(env, Ev.CMD_INSTR_STATE, 8, StateCmd.OPEN)
        await env.cycles(300)
        for instrument in (5, 6, 7, 8):
            self.order(env, 0, BUY, 205, 1, instrument)
        await self.settle(env)

    def check(self, env):
        trail = state_trail(self.groups)
        for instrument in (5, 6):
            seen = trail.get(instrument, [])
            self.errors.expect(InstrState.VOLATILITY in seen and seen[-1:] == [InstrState.CONTINUOUS],
                               f"instrument {instrument}: states {seen}")
        auctions = auction_list(env)
        if self.features["auction"]:
            self.errors.expect(8 in auctions, f"instrument 8: no uncross at the open, auctions {auctions}")
        else:
            self.errors.expect(not auctions, f"auction messages without the auction option: {auctions}")


@pyuvm.test()
class StateRandomTest(BookTest):
    """Orders of every type at full input rate on six instruments, interleaved with state commands, kills,
    breaches, ticks and journal stalls."""

    PORTS = tuple(range(8))
    CONFIGS = {port: SessionCfg(stp_group=port % 3, stp_action=port % 3) for port in range(8)}
    TICK_INTERVAL = 4096
    STALLS = True
    INSTRUMENTS_USED = (3, 9, 17, 33, 34, 62)

    async def scenario(self, env):
        seed = self.rng.randrange(1 << 30)
        env.log.info("StateRandomTest seed %d", seed)
        rng = random.Random(seed)
        instruments = self.INSTRUMENTS_USED
        for instrument in instruments:
            await self.paced_command(env, Ev.CMD_SET_REF_PRICE, instrument, arg=200)
            await self.paced_command(env, Ev.CMD_SET_BANDS, instrument, arg=arg_bands(dynamic=rng.choice((4, 6, 9))))
            await self.paced_command(env, Ev.CMD_SET_LIMITS, instrument,
                                     arg=arg_limits(iceberg_shift=8, vi_ticks=rng.randint(0, 3)))
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument,
                                     arg=rng.choice((StateCmd.OPEN, StateCmd.PREOPEN)))

        messages = scale("AME_STATE_MESSAGES", 1100)
        live = {port: [] for port in self.PORTS}
        for port in self.PORTS:
            env.gateways[port].gap = (0, 0)
            env.gateways[port].heartbeat_every = 8
            for _ in range(messages):
                self.random_message(env, rng, port, live[port], instruments)
        done = []
        commander = cocotb.start_soon(self.commands(env, random.Random(rng.random()), instruments, done))
        await self.settle(env, cycles=200)
        done.append(True)
        await commander

        # Everything open at the end, so the last call books uncross
        await self.paced_command(env, Ev.CMD_RESUME_ALL)
        for instrument in instruments:
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument, arg=StateCmd.RESUME)
            await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument, arg=StateCmd.OPEN)
        await env.cycles(2000)

    def random_message(self, env, rng, port, live, instruments):
        instrument = rng.choice(instruments)
        side = rng.choice((BUY, SELL))
        price = 200 + rng.randint(-12, 12) + (6 if side == BUY else -6) * int(rng.random() < 0.3)
        quantity = rng.randint(1, 12)
        roll = rng.random()
        if roll < 0.08 and live:
            orig, orig_instrument, _ = rng.choice(live)
            self.cancel(env, port, orig, orig_instrument)
        elif roll < 0.15 and live:
            index = rng.randrange(len(live))
            orig, orig_instrument, orig_side = live[index]
            live[index] = (self.replace(env, port, orig, orig_side, price, quantity, orig_instrument),
                           orig_instrument, orig_side)
        elif roll < 0.22:
            self.market(env, port, side, quantity, instrument)
        elif roll < 0.30:
            self.ioc(env, port, side, price, quantity, instrument)
        elif roll < 0.36:
            self.fok(env, port, side, price, quantity, instrument)
        elif roll < 0.41:
            live.append((self.post_only(env, port, side, price, quantity, instrument), instrument, side))
        elif roll < 0.55:
            live.append((self.order(env, port, side, price, quantity + 10, instrument, display=rng.randint(1, 5)),
                         instrument, side))
        else:
            live.append((self.order(env, port, side, price, quantity, instrument), instrument, side))
        del live[:-30]

    async def commands(self, env, rng, instruments, done):
        """State commands, kills, limit changes and journal stalls until the gateways are done."""
        weights = ((StateCmd.OPEN, 8), (StateCmd.PREOPEN, 6), (StateCmd.HALT, 5), (StateCmd.RESUME, 9),
                   (StateCmd.CLOSE, 2))
        choices = [command for command, weight in weights for _ in range(weight)]
        stalls = 0
        while not done:
            await env.cycles(rng.randint(80, 700))
            instrument = rng.choice(instruments)
            roll = rng.random()
            if roll < 0.06:
                await self.paced_command(env, Ev.CMD_KILL_INSTR, instrument)
            elif roll < 0.12:
                await self.paced_command(env, Ev.CMD_SET_LIMITS, instrument,
                                         arg=arg_limits(iceberg_shift=8, vi_ticks=rng.randint(0, 4)))
            elif roll < 0.15 and stalls < 3:
                stalls += 1
                await env.host.write(REG_STALL_BOUND, 30)
                env.jnl.sink.pause = True
                await env.cycles(rng.randint(60, 300))
                env.jnl.sink.pause = False
                await env.cycles(rng.randint(50, 400))
                await self.paced_command(env, Ev.CMD_RESUME_ALL)
                await env.host.write(REG_STALL_BOUND, 0)
            else:
                await self.paced_command(env, Ev.CMD_INSTR_STATE, instrument, arg=rng.choice(choices))

    def check(self, env):
        trail = state_trail(self.groups)
        seen = {state for states in trail.values() for state in states}
        env.log.info("states reached: %s, auctions %d, trades %d", sorted(InstrState(s).name for s in seen),
                     sum(len(v) for v in auction_list(env).values()),
                     sum(1 for g in self.groups for r in g.records if r.rtype == Rtype.JNL_TRADE))
        if self.features["auction"]:
            wanted = {InstrState.PREOPEN, InstrState.CONTINUOUS, InstrState.HALTED, InstrState.VOLATILITY}
            self.errors.expect(wanted <= seen, f"states reached {sorted(seen)}")
            self.errors.expect(len(auction_list(env)) >= 2, f"auctions {auction_list(env)}")


@pyuvm.test()
class RecordWriteTest(BookTest):
    """Commands released right after initialisation, instrument commands followed at once by an order on that
    instrument, and interruptions that end on a tick next to ones that start right after it."""

    PORTS = (0, 1, 2)
    TICK_INTERVAL = 4096
    EARLY = (0, 63)
    WRITTEN = 51
    CALLS = (50, 52, 53)
    INSTRUMENTS = (WRITTEN,) + CALLS

    async def during_init(self, env):
        # Queued while the tables are still being cleared, so the engine takes them as its first items
        await env.host.command(Ev.CMD_SET_REF_PRICE, instrument=63, arg=300)
        await env.host.command(Ev.CMD_SET_TICK, instrument=63, arg=1)
        await env.host.command(Ev.CMD_INSTR_STATE, instrument=63, arg=StateCmd.OPEN)
        await env.host.command(Ev.CMD_SET_REF_PRICE, instrument=0, arg=100)
        await env.host.command(Ev.CMD_INSTR_STATE, instrument=0, arg=StateCmd.OPEN)

    async def written_then_order(self, env, code, arg, side, price, quantity, note):
        """An instrument command and, as soon as it is written, an order on the same instrument."""
        await self.command(env, code, self.WRITTEN, arg)
        ids = self.order(env, 1, side, price, quantity, self.WRITTEN)
        self.expect(1, ids, note=f"order behind the command, {note}")
        await self.settle(env)

    async def scenario(self, env):
        # The first commands took effect
        ids = self.order(env, 0, BUY, 301, 1, 63)
        self.expect(0, ids, [reject(Rsn.TICK)], note="odd price on a tick of 2 set during initialisation")
        self.order(env, 0, BUY, 300, 1, 63)
        self.order(env, 1, SELL, 100, 1, 0)
        await self.settle(env)

        # Each order is sequenced right behind the command that changes what it is checked against
        written = self.WRITTEN
        self.order(env, 0, SELL, 204, 4, written)
        await self.settle(env)
        await self.written_then_order(env, Ev.CMD_SET_TICK, 1, BUY, 199, 1, "tick")
        await self.written_then_order(env, Ev.CMD_SET_TICK, 0, BUY, 199, 1, "tick back")
        await self.written_then_order(env, Ev.CMD_SET_LIMITS, arg_limits(max_qty=2, iceberg_shift=8), BUY, 190, 3,
                                      "maximum quantity")
        await self.written_then_order(env, Ev.CMD_SET_LIMITS, arg_limits(iceberg_shift=8), BUY, 190, 3,
                                      "no maximum")
        await self.written_then_order(env, Ev.CMD_SET_BANDS, arg_bands(static=10), BUY, 185, 1, "static band")
        await self.written_then_order(env, Ev.CMD_SET_REF_PRICE, 190, BUY, 185, 1, "moved reference")
        await self.written_then_order(env, Ev.CMD_INSTR_STATE, StateCmd.HALT, BUY, 200, 1, "halted")
        await self.written_then_order(env, Ev.CMD_RECENTER, 128, BUY, 150, 1, "recentered while halted")
        await self.written_then_order(env, Ev.CMD_INSTR_STATE, StateCmd.RESUME, BUY, 204, 1, "resumed")
        await self.written_then_order(env, Ev.CMD_SET_BANDS, 0, SELL, 150, 1, "bands off")

        # Interruptions: 50 lasts two ticks, 52 and 53 one each
        lengths = {50: 2, 52: 1, 53: 1}
        for instrument in self.CALLS:
            await self.paced_command(env, Ev.CMD_SET_BANDS, instrument, arg=arg_bands(dynamic=5))
            await self.paced_command(env, Ev.CMD_SET_LIMITS, instrument,
                                     arg=arg_limits(iceberg_shift=8, vi_ticks=lengths[instrument]))
            self.order(env, 1, SELL, 203, 2, instrument)
            self.order(env, 1, SELL, 209, 2, instrument)
        await self.settle(env)

        # 50 starts after one tick and 52 after the next, so both end on the tick after that, and 53 starts
        # right behind that tick and ends on the one after
        await next_tick(env)
        ids = self.order(env, 0, BUY, 212, 3, 50)
        self.expect(0, ids, [ACCEPT, STATE], [(203, 2)], note="50 enters")
        await self.settle(env)
        await next_tick(env)
        ids = self.order(env, 0, BUY, 212, 3, 52)
        self.expect(0, ids, [ACCEPT, STATE], [(203, 2)], note="52 enters")
        await self.settle(env)
        await next_tick(env)
        ids = self.order(env, 0, BUY, 212, 3, 53)
        self.expect(0, ids, [ACCEPT, STATE], [(203, 2)], note="53 enters behind the tick that ends 50 and 52")
        await self.settle(env)
        await self.wait_ticks(env, 3)

    def check(self, env):
        # Every command reports the state too, so only the last two records are the interruption
        trail = state_trail(self.groups)
        for instrument in self.CALLS:
            seen = trail.get(instrument, [])
            self.errors.expect(seen.count(InstrState.VOLATILITY) == 1 and
                               seen[-2:] == [InstrState.VOLATILITY, InstrState.CONTINUOUS],
                               f"instrument {instrument}: states {seen}")

        # The tick that ends 50 and 52 comes before the entry of 53, which ends on the next tick
        ticks = 0
        events = []
        for group in self.groups:
            if is_event(group, Ev.TICK):
                ticks += 1
            for record in group.records:
                if record.rtype == Rtype.JNL_STATE and record.instrument in self.CALLS:
                    events.append((ticks, record.instrument, record.quantity))
        starts = {i: t for t, i, q in events if q == InstrState.VOLATILITY}
        ends = {i: t for t, i, q in events if q == InstrState.CONTINUOUS}
        try:
            self.errors.expect(ends[50] == ends[52] == starts[52] + 1 == starts[50] + 2,
                               f"50 and 52 end on one tick: starts {starts}, ends {ends}")
            self.errors.expect(starts[53] == ends[50] and ends[53] == starts[53] + 1,
                               f"53 starts behind that tick and ends on the next: starts {starts}, ends {ends}")
        except KeyError as missing:
            self.errors.append(f"no state record of instrument {missing}")

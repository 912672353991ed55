"""Top-level fill-rate tests of mixed levels, iceberg-only levels and uncrosses with refreshing icebergs."""

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from model.codes import Ev, Msg, Oc, OrdType, Rsn, Rtype, Side, StateCmd, Tif
from model.layouts import JournalRecord, OrderMsg, SessionCfg
from tb_top import BUILD, PerfTest, wait_sent, write_perf
from tb_top_auction import CallTest

BUY, SELL = Side.BUY, Side.SELL
FILL_BUDGET = 4
STP_GROUP = 6
RATES_FILE = BUILD / "PerfTest" / "rates.txt"

PLAIN, ICEBERG, GROUP = "plain", "iceberg", "group"
FILL, CANCEL = "fill", "cancel"


def sweep_outcomes(level):
    """Fills and resting cancels of a buy that sweeps one level of (kind, quantity, display) asks whole, with the
    orders of its STP group cancelled as it meets them and every iceberg slice refreshing to the tail."""
    queue = deque([index, *order] for index, order in enumerate(level))
    outcomes = []
    while queue:
        index, kind, quantity, display = queue.popleft()
        if kind == GROUP:
            outcomes.append((CANCEL, index))
            continue
        shown = min(display, quantity) if display else quantity
        outcomes.append((FILL, index))
        if quantity > shown:
            queue.append([index, kind, quantity - shown, display])
    return outcomes


def fill_spacing(outcomes):
    """Cycles from each further fill to the fill before it, less the budget of every resting cancel between them,
    over a list of (kind, edge). Cancels ahead of the first fill are not counted."""
    spacing = []
    last = None
    cancels = 0
    for kind, edge in outcomes:
        if kind == CANCEL:
            cancels += 1
            continue
        if last is not None:
            spacing.append(edge - last - FILL_BUDGET * cancels)
        last = edge
        cancels = 0
    return spacing


def uncross_fills(bids, asks, volume):
    """Quantities of the uncross fills and the count of refreshes to the tail on each side, for bid and ask levels
    given best first as lists of (quantity, display)."""
    books = {}
    for side, levels in ((BUY, bids), (SELL, asks)):
        books[side] = deque(deque([quantity, display, min(display, quantity) if display else quantity]
                                  for quantity, display in level) for level in levels)
    refreshes = {BUY: 0, SELL: 0}
    fills = []
    while volume:
        quantity = min(books[BUY][0][0][2], books[SELL][0][0][2], volume)
        volume -= quantity
        fills.append(quantity)
        for side in (BUY, SELL):
            level = books[side][0]
            order = level[0]
            order[0] -= quantity
            order[2] -= quantity
            if order[0] == 0:
                level.popleft()
            elif order[2] == 0:
                order[2] = min(order[1], order[0])
                level.rotate(-1)
                refreshes[side] += len(level) > 1
            if not level:
                books[side].popleft()
    return fills, refreshes


class SweepRateTest(PerfTest):
    """Rests levels of plain orders, icebergs and orders of the aggressor's STP group, sweeps each with one buy, and
    fails on any further fill more than 4 cycles after the fill before it. A resting cancel of self-trade prevention
    between two fills is given 4 cycles of its own, as a fill is."""

    FIGURE_FILE = RATES_FILE
    RESTING_PORT = 2
    AGGRESSOR_PORT = 3
    GROUP_PORT = 4
    CONFIGS = {AGGRESSOR_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=0),
               GROUP_PORT: SessionCfg(stp_group=STP_GROUP, stp_action=0)}

    def levels(self):
        """(name, instrument, [(kind, quantity, display)]) of each level to sweep, all at price 100."""
        raise NotImplementedError

    async def body(self, env):
        for port, cfg in self.CONFIGS.items():
            await env.host.session_cfg(port, cfg)
        await env.join(self.RESTING_PORT, self.AGGRESSOR_PORT, self.GROUP_PORT)
        levels = self.levels()
        instruments = [instrument for _, instrument, _ in levels]
        await self.open_instruments(env, instruments)
        for instrument in instruments:
            await env.host.command(Ev.CMD_SET_LIMITS, instrument=instrument, arg=8 << 32)
        self.watch_outcomes(env)

        figures = []
        for name, instrument, level in levels:
            figures += await self.sweep_level(env, name, instrument, level)
        await self.report(env, figures)

    def watch_outcomes(self, env):
        """Kind and cycle of every fill and cancel outcome that leaves the book engine."""
        valid, ready, outcome = env.dut.outcome_valid, env.dut.outcome_ready, env.dut.outcome
        shift = len(outcome) - 4
        kinds = {Oc.FILL: FILL, Oc.CANCELLED: CANCEL}
        self.book_outcomes = []

        async def watch():
            while True:
                await RisingEdge(env.dut.clk_i)
                if int(valid.value) and int(ready.value):
                    kind = kinds.get(int(outcome.value) >> shift)
                    if kind is not None:
                        self.book_outcomes.append((kind, env.time.edge - 1))
        cocotb.start_soon(watch())

    async def rest_level(self, env, instrument, level):
        """Rest the asks in the order given. Orders of one port go back to back, and a change of port waits until
        the last one is sent, so the sequencer keeps our order."""
        last_port = None
        for index, (kind, quantity, display) in enumerate(level):
            port = self.GROUP_PORT if kind == GROUP else self.RESTING_PORT
            if last_port is not None and port != last_port:
                await wait_sent(env, (last_port,))
                await env.cycles(4)
            gateway = env.gateways[port]
            gateway.gap = (0, 0)
            gateway.post(OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=SELL, price=100,
                                  quantity=quantity, orig_or_display=display, clordid=instrument * 1000 + index))
            last_port = port
        await wait_sent(env, (self.RESTING_PORT, self.GROUP_PORT))
        await env.quiesce()

    def sweep_records(self, env, start):
        """Trades and self-trade cancels on the journal port from frame start on, with their first edges."""
        found = []
        for frame in env.jnl.frames[start:]:
            report = JournalRecord.from_beats(frame.beats).report
            if report.rtype == Rtype.JNL_TRADE:
                found.append((FILL, frame.first))
            elif report.rtype == Rtype.CANCELLED and report.reason == Rsn.STP:
                found.append((CANCEL, frame.first))
        return found

    async def sweep_level(self, env, name, instrument, level):
        await self.rest_level(env, instrument, level)
        passives = sweep_outcomes(level)
        expected = [kind for kind, _ in passives]
        fills = expected.count(FILL)
        quantity = sum(order[1] for order in level if order[0] != GROUP)
        journal_start = len(env.jnl.frames)
        book_start = len(self.book_outcomes)
        env.gateways[self.AGGRESSOR_PORT].post(OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=BUY,
                                                        price=100, quantity=quantity, clordid=instrument * 1000 + 999))
        await wait_sent(env, (self.AGGRESSOR_PORT,))

        # The drain check samples the outputs every 16 cycles, which a long sweep can slip past
        for _ in range(len(expected) * 4):
            if len(self.sweep_records(env, journal_start)) >= len(expected):
                break
            await env.cycles(16)
        await env.quiesce()

        journal = self.sweep_records(env, journal_start)
        book = self.book_outcomes[book_start:]
        kinds = [kind for kind, _ in journal]
        assert kinds == expected and [kind for kind, _ in book] == expected, (
            f"{name}: sweep outcomes {kinds} in the journal and {[kind for kind, _ in book]} at the book output, "
            f"expected {expected}")

        figures = [(f"sweep_{name}_orders", str(len(level))),
                   (f"sweep_{name}_fills", str(fills)),
                   (f"sweep_{name}_stp_cancels", str(expected.count(CANCEL)))]
        for where, outcomes in (("book", book), ("journal", journal)):
            spacing = fill_spacing(outcomes)
            self.log_late(env, f"{name} {where}", level, passives, outcomes)
            worst = max(spacing)
            figures += [(f"sweep_{name}_{where}_cycles_per_fill_worst", f"{worst} target<={FILL_BUDGET}"),
                        (f"sweep_{name}_{where}_cycles_per_fill_mean", f"{sum(spacing) / len(spacing):.2f}"),
                        (f"sweep_{name}_{where}_cycles_per_outcome_worst",
                         str(max(b - a for (_, a), (_, b) in zip(outcomes, outcomes[1:])))),
                        (f"sweep_{name}_{where}_fills_late", str(sum(gap > FILL_BUDGET for gap in spacing))),
                        (f"sweep_{name}_{where}_first_late_fill",
                         str(next((i + 2 for i, gap in enumerate(spacing) if gap > FILL_BUDGET), 0)))]
        return figures

    def log_late(self, env, title, level, passives, outcomes):
        """Log each late fill with the resting orders of the fills around it, to show which shapes are slow."""
        fills = [(edge, passives[i][1]) for i, (kind, edge) in enumerate(outcomes) if kind == FILL]
        spacing = fill_spacing(outcomes)
        late = []
        for number, gap in enumerate(spacing, 2):
            if gap > FILL_BUDGET:
                before, after = fills[number - 2][1], fills[number - 1][1]
                late.append(f"fill {number} +{gap} ({level[before][0]} {before} -> {level[after][0]} {after})")
        env.log.info("%s: %d of %d further fills late: %s", title, len(late), len(spacing), "; ".join(late))



@pyuvm.test()
class MixedLevelRateTest(SweepRateTest):
    """One level of 48 asks that mixes plain orders, icebergs of two to four slices and orders of the aggressor's
    STP group under cancel resting, in an order drawn on the run seed, swept whole by one buy."""

    def levels(self):
        kinds = [PLAIN] * 14 + [ICEBERG] * 12 + [GROUP] * 8
        kinds += [self.rng.choice((PLAIN, ICEBERG, GROUP)) for _ in range(14)]
        self.rng.shuffle(kinds)
        level = []
        for kind in kinds:
            if kind == ICEBERG:
                display = self.rng.randint(1, 3)
                level.append((kind, display * self.rng.randint(2, 4) - self.rng.randint(0, display - 1), display))
            elif kind == GROUP and self.rng.random() < 0.25:
                display = self.rng.randint(1, 2)
                level.append((kind, 3 * display, display))
            else:
                level.append((kind, self.rng.randint(1, 3), 0))
        self.env.log.info("mixed level: %s", " ".join(f"{kind[0]}{quantity}/{display}"
                                                      for kind, quantity, display in level))
        return [("mixed_level", 14, level)]


@pyuvm.test()
class IcebergOnlyLevelRateTest(SweepRateTest):
    """Levels of icebergs only. Ten icebergs of two slices each are each filled once, refreshed to the tail and
    met again, and eight icebergs of three slices go round the level three times."""

    def levels(self):
        two = [(ICEBERG, 2 * display, display) for display in (1, 2, 1, 3, 2, 1, 1, 2, 3, 1)]
        three = [(ICEBERG, 3 * display, display) for display in (2, 1, 1, 3, 1, 2, 1, 1)]
        return [("iceberg_only_two_slices", 15, two), ("iceberg_only_three_slices", 16, three)]


@pyuvm.test()
class UncrossIcebergRateTest(CallTest):
    """An uncross over four bid and four ask levels whose heads are icebergs, with a second iceberg further back in
    every level, so that both sides refresh to the tail while the uncross runs. Fails on any uncross trade record
    more than 4 cycles after the one before it on the journal port, with every output ready."""

    PORTS = (0, 1, 2)
    INSTRUMENT = 59

    # Best first, each level as (quantity, display) in time order
    BIDS = {price: [(6, 2), (1, 0), (3, 1), (2, 0)] for price in (103, 102, 101, 100)}
    ASKS = {price: [(6, 3), (2, 0), (2, 1), (1, 0)] for price in (97, 98, 99, 100)}

    async def scenario(self, env):
        await self.preopen(env, (self.INSTRUMENT,), reference=100)
        for port, side, book in ((1, BUY, self.BIDS), (2, SELL, self.ASKS)):
            for price, orders in book.items():
                for quantity, display in orders:
                    self.call_order(env, port, side, price, quantity, self.INSTRUMENT, display=display)
        await self.settle(env, cycles=400)

        self.expect_auction(self.INSTRUMENT, 100)
        await self.command(env, Ev.CMD_INSTR_STATE, self.INSTRUMENT, StateCmd.OPEN)
        await env.cycles(1500)
        await self.settle(env)

    def check_call(self, env):
        trades = self.open_trades(env)

        (price, volume), = [(p, v) for p, v, _ in self.auctions[self.INSTRUMENT]]
        want, refreshes = uncross_fills(list(self.BIDS.values()), list(self.ASKS.values()), volume)
        assert min(refreshes.values()) >= 4, f"the book refreshes to the tail only {refreshes} times"
        fills = [(report.price, report.quantity) for report, _ in trades]
        self.errors.expect(fills == [(price, quantity) for quantity in want],
                           f"uncross fills {fills}, expected {[(price, quantity) for quantity in want]}")

        gaps = [b - a for (_, a), (_, b) in zip(trades, trades[1:])]
        worst = max(gaps, default=0)
        late = sum(gap > FILL_BUDGET for gap in gaps)
        env.log.info("uncross with refreshing icebergs: %d fills, worst gap %d cycles, %d late, refreshes %s",
                     len(trades), worst, late, refreshes)
        write_perf([("uncross_iceberg_fills", str(len(trades))),
                    ("uncross_iceberg_journal_cycles_per_fill_worst", f"{worst} target<={FILL_BUDGET}"),
                    ("uncross_iceberg_journal_fills_late", str(late))], RATES_FILE)
        self.figures.expect(worst <= FILL_BUDGET, f"uncross trade records up to {worst} cycles apart on the journal "
                                                  f"port, gaps {gaps}")


@pyuvm.test()
class RemainderSweepRateTest(PerfTest):
    """Sweeps that leave a remainder, each on an instrument of its own: bids of 2 lots, one order a level, rested
    from several sessions, then one sell of 74 from another session. On 32 bids at 31 down to 0: a market IOC, a
    limit day at 0 whose remainder of 10 rests, a limit IOC at 8 that stops at its limit with a level beyond, and
    a limit day at 8 that stops there and rests. Then a market IOC and a limit day over seven bids spread over
    the window, a market IOC over two bids, and market IOCs stopped by self-trade prevention (cancel aggressor)
    at an order of the aggressor's group behind the last bid filled in its level and at the head of the next
    level. Fails on any trade record, the last one included, more than 4 cycles after the one before it on the
    journal port or at the book output, except in the self-trade stops, whose gaps are recorded without a target
    (a known issue: the stop is found only after the last fill has gone out, so its trade record waits for the
    cancel)."""

    FIGURE_FILE = RATES_FILE
    RESTING_PORTS = (0, 1, 2, 3, 4, 5)
    GROUP_PORT = 6
    AGGRESSOR_PORT = 7
    STP_GROUP = 5
    LOTS = 2
    QUANTITY = 74
    RUN = tuple(range(31, -1, -1))
    SPREAD = (500, 431, 300, 257, 130, 64, 3)
    TWELVE = tuple(range(31, 19, -1))
    UNTARGETED = ("stp_stop_in_level", "stp_stop_next_level")

    # (name, instrument, bid prices, prices of the group's bids rested after them, order type, tif, price, fills,
    # remainder cancel reason or None if it rests)
    SHAPES = (("market_ioc", 20, RUN, (), OrdType.MARKET, Tif.IOC, 0, 32, Rsn.MARKET_REMAINDER),
              ("limit_day_rests", 21, RUN, (), OrdType.LIMIT, Tif.DAY, 0, 32, None),
              ("limit_ioc_at_limit", 22, RUN, (), OrdType.LIMIT, Tif.IOC, 8, 24, Rsn.IOC_REMAINDER),
              ("limit_day_at_limit", 23, RUN, (), OrdType.LIMIT, Tif.DAY, 8, 24, None),
              ("spread_market_ioc", 24, SPREAD, (), OrdType.MARKET, Tif.IOC, 0, 7, Rsn.MARKET_REMAINDER),
              ("spread_limit_day", 25, SPREAD, (), OrdType.LIMIT, Tif.DAY, 0, 7, None),
              ("two_levels_market_ioc", 26, (31, 30), (), OrdType.MARKET, Tif.IOC, 0, 2, Rsn.MARKET_REMAINDER),
              ("stp_stop_in_level", 27, TWELVE, (20,), OrdType.MARKET, Tif.IOC, 0, 12, Rsn.STP),
              ("stp_stop_next_level", 28, TWELVE, (19,), OrdType.MARKET, Tif.IOC, 0, 12, Rsn.STP))

    async def body(self, env):
        cfg = SessionCfg(stp_group=self.STP_GROUP, stp_action=1)
        for port in (self.GROUP_PORT, self.AGGRESSOR_PORT):
            await env.host.session_cfg(port, cfg)
        await env.join(*self.RESTING_PORTS, self.GROUP_PORT, self.AGGRESSOR_PORT)
        await self.open_instruments(env, [shape[1] for shape in self.SHAPES])
        self.watch_fills(env)
        figures = []
        for shape in self.SHAPES:
            figures += await self.remainder_sweep(env, *shape)
        await self.report(env, figures)

    async def remainder_sweep(self, env, name, instrument, bids, group_bids, ord_type, tif, price, fills, reason):
        resting = [(self.RESTING_PORTS[level % len(self.RESTING_PORTS)], bid) for level, bid in enumerate(bids)]
        resting += [(self.GROUP_PORT, bid) for bid in group_bids]
        for index, (port, bid) in enumerate(resting):
            env.gateways[port].gap = (0, 0)
            env.gateways[port].post(OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=BUY, price=bid,
                                             quantity=self.LOTS, clordid=instrument * 1000 + index))
            await wait_sent(env, (port,))
        await env.quiesce()
        journal_start = len(env.jnl.frames)
        book_start = len(self.book_fills)
        env.gateways[self.AGGRESSOR_PORT].post(OrderMsg(msg_type=Msg.NEW_ORDER, instrument=instrument, side=SELL,
                                                        ord_type=ord_type, tif=tif, price=price,
                                                        quantity=self.QUANTITY, clordid=instrument * 1000 + 999))
        await wait_sent(env, (self.AGGRESSOR_PORT,))
        for _ in range(fills * 4):
            if sum(JournalRecord.from_beats(f.beats).report.rtype == Rtype.JNL_TRADE
                   for f in env.jnl.frames[journal_start:]) >= fills:
                break
            await env.cycles(16)
        await env.quiesce()

        records = [(JournalRecord.from_beats(f.beats).report, f.first) for f in env.jnl.frames[journal_start:]]
        trades = [(report, edge) for report, edge in records if report.rtype == Rtype.JNL_TRADE]
        book = [edge for _, edge in self.book_fills[book_start:]]
        remainder = self.QUANTITY - fills * self.LOTS
        assert len(trades) == fills and len(book) == fills, (
            f"{name}: {len(book)} fills out of the book and {len(trades)} trade records, expected {fills}")
        last = trades[-1][0]
        assert (last.leaves, last.reason) == (remainder, reason or Rsn.NONE), (
            f"{name}: last trade record has leaves {last.leaves} and reason {last.reason}, expected {remainder} and "
            f"{reason or Rsn.NONE}")
        figures = [(f"remainder_{name}_fills", str(fills))]
        target = "" if name in self.UNTARGETED else f" target<={FILL_BUDGET}"
        for where, edges in (("book", book), ("journal", [edge for _, edge in trades])):
            gaps = [b - a for a, b in zip(edges, edges[1:])]
            env.log.info("%s %s gaps: %s", name, where, gaps)
            figures += [(f"remainder_{name}_{where}_cycles_per_fill_worst", f"{max(gaps)}{target}"),
                        (f"remainder_{name}_{where}_last_fill_cycles", f"{gaps[-1]}{target}")]
        return figures

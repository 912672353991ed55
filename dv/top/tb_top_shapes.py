"""Top-level fill-rate test over random book shapes, in continuous trading and in the uncross."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from common.ame_tb import rng as seeded
from model.codes import Ev, Msg, Oc, OrdType, Rsn, Rtype, Side, StateCmd, Tif
from model.layouts import JournalRecord, SessionCfg
from tb_top import BUILD, write_perf
from tb_top_auction import CallTest
from tb_top_rates import FILL_BUDGET, RATES_FILE

BUY, SELL = Side.BUY, Side.SELL
REFERENCE = 200
STP_GROUPS = (5, 6)
SPARSE_STEPS = (1, 2, 3, 7, 19, 45, 64, 70)


def draw_sessions(rng):
    """Session settings: three sessions share one STP group with each of the three actions, two more sit in a
    group drawn at random and the others have none."""
    ports = list(range(8))
    rng.shuffle(ports)
    configs = {}
    for action, port in enumerate(ports[:3]):
        configs[port] = SessionCfg(stp_group=STP_GROUPS[0], stp_action=action)
    for port in ports[3:5]:
        configs[port] = SessionCfg(stp_group=rng.choice(STP_GROUPS), stp_action=rng.randint(0, 2))
    return configs


def draw_prices(rng, best, step, count):
    """Level prices from the best outwards, dense (one tick apart) or sparse, kept inside the window."""
    dense = rng.random() < 0.5
    prices = []
    price = best
    while len(prices) < count and 1 <= price <= 500:
        prices.append(price)
        price += step * (1 if dense else rng.choice(SPARSE_STEPS))
    return prices


def draw_order(rng, one_lot=False):
    """(port, quantity, display) of a resting order, plain or an iceberg of random peak and total."""
    port = rng.randrange(8)
    if one_lot:
        return port, 1, 0
    if rng.random() < 0.35:
        peak = rng.randint(1, 4)
        return port, peak * rng.randint(2, 5) - rng.randint(0, peak - 1), peak
    return port, rng.randint(1, 5), 0


def draw_side(rng, side, best, max_levels):
    """(price, port, quantity, display) of the orders of one side, in the order we send them."""
    one_lot = rng.random() < 0.2
    prices = draw_prices(rng, best, -1 if side == BUY else 1, rng.randint(1, max_levels))
    orders = []
    for price in prices:
        depth = 1 if one_lot else rng.choice((1, 1, 2, 3, 4, 6))
        orders += [(price, *draw_order(rng, one_lot)) for _ in range(depth)]
    if rng.random() < 0.5:
        rng.shuffle(orders)
    return orders


def journal_items(env):
    """(input record, [(record, first edge)]) of every sequenced item on the journal port."""
    items = []
    for frame in env.jnl.frames:
        record = JournalRecord.from_beats(frame.beats)
        if record.is_input:
            items.append((record, []))
        elif items:
            items[-1][1].append((record.report, frame.first))
    return items


def fill_gaps(records):
    """(number, gap, cancels) of every further trade record: the cycles since the trade before it and the
    resting self-trade cancels between the two."""
    gaps = []
    last = None
    cancels = 0
    number = 0
    for report, edge in records:
        if report.rtype == Rtype.CANCELLED and report.reason == Rsn.STP:
            cancels += 1
        elif report.rtype == Rtype.JNL_TRADE:
            number += 1
            if last is not None:
                gaps.append((number, edge - last, cancels))
            last = edge
            cancels = 0
    return gaps


def describe(item):
    msg = item.message()
    if item.is_event:
        return f"{Ev(msg.code).name} instrument {msg.instrument} arg {msg.arg}"
    kind = "market" if msg.ord_type == OrdType.MARKET else f"limit {msg.price}"
    return (f"port {item.port} {Side(msg.side).name} {kind} {Tif(msg.tif).name} quantity {msg.quantity}"
            f"{f' display {msg.orig_or_display}' if msg.orig_or_display else ''} instrument {msg.instrument}")


@pyuvm.test()
class RandomShapeRateTest(CallTest):
    """Random books on their own instruments, on three fixed shape seeds: plain orders and icebergs of random
    peak and total from sessions in and out of STP groups with each of the three actions, one to eight dense or
    sparse levels with up to six orders each, swept in continuous trading by limit, market, IOC and FOK
    aggressors, and crossed call books uncrossed by an open from pre-open. With every output ready, every trade
    record of one message, and of one uncross, must reach the journal port at most 4 cycles after the trade
    record before it. A resting self-trade cancel between the two adds 4 cycles, the time of a fill."""

    PORTS = tuple(range(8))
    SEEDS = (1, 2, 3)
    SWEEPS = 14
    UNCROSSES = 7
    INSTRUMENTS_PER_SEED = 21
    CASE_FILE = BUILD / "RandomShapeRateTest" / "late_fills.txt"

    async def body(self, env):
        self.CONFIGS = draw_sessions(self.rng)
        for port, cfg in sorted(self.CONFIGS.items()):
            env.log.info("session %d: STP group %d action %d", port, cfg.stp_group, cfg.stp_action)
        self.watch_outcomes(env)
        await super().body(env)

    def watch_outcomes(self, env):
        """Kind and edge of every outcome that leaves the book engine, to tell the engine's gaps from the
        journal's in the log."""
        valid, ready, outcome = env.dut.outcome_valid, env.dut.outcome_ready, env.dut.outcome
        shift = len(outcome) - 4
        self.outcomes = []

        async def watch():
            while True:
                await RisingEdge(env.dut.clk_i)
                if int(valid.value) and int(ready.value):
                    self.outcomes.append((int(outcome.value) >> shift, env.time.edge - 1))
        cocotb.start_soon(watch())

    async def scenario(self, env):
        for number, seed in enumerate(self.SEEDS):
            rng = seeded(f"{type(self).__name__}:{seed}")
            first = number * self.INSTRUMENTS_PER_SEED
            sweeps = range(first, first + self.SWEEPS)
            uncrosses = range(first + self.SWEEPS, first + self.SWEEPS + self.UNCROSSES)
            await self.open_instruments(env, sweeps, REFERENCE)
            await self.preopen(env, uncrosses, reference=REFERENCE)
            for instrument in sweeps:
                await self.sweep_round(env, rng, instrument)
            for instrument in uncrosses:
                await self.uncross_round(env, rng, instrument)

    async def post_book(self, env, orders, side, instrument, call=False):
        for price, port, quantity, display in orders:
            if call:
                self.call_order(env, port, side, price, quantity, instrument, display=display)
            else:
                self.order(env, port, side, price, quantity, instrument, display=display)
        await self.settle(env)
        await env.quiesce()

    async def sweep_round(self, env, rng, instrument):
        """One side of a random book, then one to three aggressors against it, each after the one before has
        drained."""
        side = rng.choice((BUY, SELL))
        best = REFERENCE + rng.randint(-20, 20)
        orders = draw_side(rng, side, best, 8)
        await self.post_book(env, orders, side, instrument)

        total = sum(quantity for _, _, quantity, _ in orders)
        prices = sorted({price for price, *_ in orders}, reverse=side == BUY)
        for _ in range(rng.randint(1, 3)):
            port = rng.randrange(8)
            quantity = rng.randint(1, total + 4)
            limit = rng.choice(prices + [prices[-1] + (-3 if side == BUY else 3)])
            kind = rng.choice(("day", "ioc", "market", "market_ioc", "fok", "market_fok"))
            aggressor = 1 - side
            if kind == "day":
                self.order(env, port, aggressor, limit, quantity, instrument)
            elif kind == "ioc":
                self.ioc(env, port, aggressor, limit, quantity, instrument)
            elif kind == "market":
                self.market(env, port, aggressor, quantity, instrument)
            elif kind == "market_ioc":
                self.market(env, port, aggressor, quantity, instrument, tif=Tif.IOC)
            elif kind == "fok":
                self.fok(env, port, aggressor, limit, quantity, instrument)
            else:
                self.market(env, port, aggressor, quantity, instrument, tif=Tif.FOK)
            await self.settle(env, (port,))
            await env.quiesce()

    async def uncross_round(self, env, rng, instrument):
        """A random crossed call book on a pre-open instrument, then the open."""
        best_ask = REFERENCE + rng.randint(-6, 6)
        bids = draw_side(rng, BUY, best_ask + rng.randint(0, 12), 6)
        asks = draw_side(rng, SELL, best_ask, 6)
        await self.post_book(env, bids, BUY, instrument, call=True)
        await self.post_book(env, asks, SELL, instrument, call=True)
        self.expect_auction(instrument, REFERENCE)
        await self.command(env, Ev.CMD_INSTR_STATE, instrument, StateCmd.OPEN)
        await env.cycles(200)
        await env.quiesce()

    def check_call(self, env):
        items = journal_items(env)
        inputs = [edge for kind, edge in self.outcomes if kind == Oc.INPUT]
        self.errors.expect(len(inputs) == len(items), f"{len(inputs)} items at the book output, {len(items)} in "
                                                      "the journal")
        book_fills = [[] for _ in items]
        number = -1
        for kind, edge in self.outcomes:
            if kind == Oc.INPUT:
                number += 1
            elif kind == Oc.FILL and 0 <= number < len(items):
                book_fills[number].append(edge)

        figures = {"sweep": [], "uncross": []}
        cases = []
        stp_cancels = 0
        for index, (record, records) in enumerate(items):
            stp_cancels += sum(report.rtype == Rtype.CANCELLED and report.reason == Rsn.STP for report, _ in records)
            gaps = fill_gaps(records)
            if not gaps:
                continue
            item = record.item
            where = "uncross" if item.is_event else "sweep"
            figures[where] += [gap - FILL_BUDGET * cancels for _, gap, cancels in gaps]
            for number, gap, cancels in gaps:
                if gap > FILL_BUDGET * (1 + cancels):
                    cases.append(self.late_case(items, index, number, gap, cancels, book_fills[index]))

        # Too few draws of a shape would pass without measuring it
        for where, least in (("sweep", 100), ("uncross", 30)):
            self.errors.expect(len(figures[where]) >= least, f"only {len(figures[where])} further {where} fills, "
                                                            f"fewer than {least}")
        self.errors.expect(stp_cancels > 0, "no self-trade cancel was drawn")

        lines = []
        for where, spacing in figures.items():
            late = sum(gap > FILL_BUDGET for gap in spacing)
            worst = max(spacing, default=0)
            lines += [(f"shapes_{where}_gaps", str(len(spacing))),
                      (f"shapes_{where}_journal_cycles_per_fill_worst", f"{worst} target<={FILL_BUDGET}"),
                      (f"shapes_{where}_journal_fills_late", str(late))]
            env.log.info("random shapes, %s: %d further fills, worst gap %d cycles, %d late", where, len(spacing),
                         worst, late)
            self.figures.expect(worst <= FILL_BUDGET, f"{where} trade records up to {worst} cycles apart on the "
                                                      f"journal port, {late} of {len(spacing)} late")
        write_perf(lines, RATES_FILE)
        self.CASE_FILE.parent.mkdir(parents=True, exist_ok=True)
        self.CASE_FILE.write_text("\n\n".join(cases) + "\n" if cases else "")
        for case in cases:
            env.log.info("late fill:\n%s", case)

    def late_case(self, items, index, number, gap, cancels, book_fills):
        """The book, the aggressor or open and the fill pair of a late gap, as text."""
        item = items[index][0].item
        instrument = item.message().instrument
        trades = [report for report, _ in items[index][1] if report.rtype == Rtype.JNL_TRADE]
        end = f", the last fill, its record carrying reason {trades[-1].reason}" if number == len(trades) else ""
        lines = [f"{describe(item)}: fills {number - 1} and {number} {gap} cycles apart on the journal port, "
                 f"{cancels} self-trade cancels between, expected at most {FILL_BUDGET * (1 + cancels)}{end}"]
        lines.append(f"  fill gaps at the book output {[b - a for a, b in zip(book_fills, book_fills[1:])]}")
        for record, _ in items[:index]:
            msg = record.item.message()
            if not record.item.is_event and msg.msg_type == Msg.NEW_ORDER and msg.instrument == instrument:
                lines.append(f"  before it: {describe(record.item)}")
        for report in trades[number - 2:number]:
            lines.append(f"  trade: price {report.price} quantity {report.quantity} resting handle {report.handle} "
                         f"session {report.other_session}")
        return "\n".join(lines)

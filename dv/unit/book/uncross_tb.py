"""Auction uncross on the real structure units, checked against the book model."""

import os

import cocotb

from ame_tb import Figures
from book_env import BookEnv
from book_model import (BUY, CMD_INSTR_STATE, CMD_KILL_INSTR, CMD_SET_BANDS, CMD_SET_LIMITS,
                        CMD_SET_REF_PRICE, EV_TICK, OC_AUCTION, OC_FILL, SELL, STATE_CLOSE,
                        STATE_HALT, STATE_OPEN, STATE_PREOPEN, STATE_RESUME, TIF_IOC)

FILL_TARGET = 4
ICEBERG_SHIFT = 8 << 32
FIRST_FILL_LAG = 20


def search_bound(asks, bids):
    """Price search bound of the uncross for the levels between the best ask and the best bid."""
    return 9 * asks // 4 + bids + 60


async def setup(dut, salt, instruments):
    env = BookEnv(dut, salt)
    await env.start()
    s = env.stream
    await env.run([s.event(CMD_SET_LIMITS, instrument=i, arg=ICEBERG_SHIFT) for i in instruments]
                  + [s.event(CMD_INSTR_STATE, instrument=i, arg=STATE_PREOPEN)
                     for i in instruments])
    return env


async def uncross(env, instrument, resting, fills=None, event=None):
    """Rest the orders in the call, open, check the outcomes and note the fill spacing."""
    s = env.stream
    await env.run(resting)
    opening = event or s.event(CMD_INSTR_STATE, instrument=instrument, arg=STATE_OPEN)
    accepted, outs = await env.run([opening], idle_limit=4000)
    env.assert_clean()
    cycles = [cycle for cycle, kind, _ in outs if kind == OC_FILL]
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    auction = [cycle for cycle, kind, _ in outs if kind == OC_AUCTION]
    if fills is not None:
        assert len(cycles) == fills, f"{len(cycles)} fills, expected {fills}"
    if gaps:
        env.dut._log.info("%d fills, cycles between fills worst %d mean %.2f, %d cycles from the "
                          "command to the first fill, %d from there to the auction outcome",
                          len(cycles), max(gaps), sum(gaps) / len(gaps),
                          cycles[0] - accepted[0], auction[0] - cycles[0])
        env.worst_gap = max(getattr(env, "worst_gap", 0), max(gaps))
    env.first_fill = cycles[0] - accepted[0] if cycles else None
    return cycles, gaps


def check_rate(env):
    """The fill rate is checked last, so that a slow case still has its outcomes checked, and only in the runs
    that ask for it (AME_CHECK_RATE=1). A miss is raised as a FigureMiss."""
    worst = getattr(env, "worst_gap", 0)
    if os.environ.get("AME_CHECK_RATE") == "1":
        figures = Figures()
        figures.expect(worst <= FILL_TARGET, f"{worst} cycles between two fills of the uncross")
        figures.check("uncross fill rate")


@cocotb.test()
async def one_order_levels(dut):
    """One order per level on each side, every fill empties a level on one side or both."""
    env = await setup(dut, "one_order_levels", (1,))
    s = env.stream
    bids = [s.new(p % 8, 1, BUY, 300 - p, 5) for p in range(20)]
    asks = [s.new((p + 3) % 8, 1, SELL, 281 + p, 5) for p in range(20)]
    await uncross(env, 1, bids + asks, fills=10)
    check_rate(env)


@cocotb.test()
async def deep_levels(dut):
    """Several orders per level with different sizes, so fills end inside levels."""
    env = await setup(dut, "deep_levels", (2,))
    s = env.stream
    resting = []
    for level in range(6):
        for order in range(4):
            resting.append(s.new(order, 2, BUY, 310 - level, 1 + (order * 3 + level) % 7))
            resting.append(s.new(order + 4, 2, SELL, 300 + level, 2 + (order * 5 + level) % 6))
    await uncross(env, 2, resting)
    check_rate(env)


@cocotb.test()
async def bid_icebergs(dut):
    """Icebergs refresh on the bid side, alone in a level and among other orders."""
    env = await setup(dut, "bid_icebergs", (3,))
    s = env.stream
    resting = [s.new(0, 3, BUY, 205, 40, orig=3), s.new(1, 3, BUY, 204, 30, orig=4),
               s.new(2, 3, BUY, 204, 5), s.new(3, 3, BUY, 204, 6, orig=2)]
    resting += [s.new(4 + i % 4, 3, SELL, 200 + i % 3, 2 + i % 5) for i in range(24)]
    await uncross(env, 3, resting)
    check_rate(env)


@cocotb.test()
async def ask_icebergs(dut):
    """Icebergs refresh on the ask side, and on both sides at once."""
    env = await setup(dut, "ask_icebergs", (4,))
    s = env.stream
    resting = [s.new(0, 4, SELL, 195, 40, orig=3), s.new(1, 4, SELL, 196, 30, orig=4),
               s.new(2, 4, SELL, 196, 5), s.new(3, 4, SELL, 196, 6, orig=2)]
    resting += [s.new(4 + i % 4, 4, BUY, 200 - i % 3, 2 + i % 5) for i in range(24)]
    await uncross(env, 4, resting)
    await env.run([s.event(CMD_INSTR_STATE, instrument=4, arg=STATE_HALT),
                   s.event(CMD_INSTR_STATE, instrument=4, arg=0),
                   s.event(CMD_INSTR_STATE, instrument=4, arg=STATE_PREOPEN)])
    both = [s.new(0, 4, SELL, 150, 60, orig=5), s.new(1, 4, BUY, 150, 45, orig=7),
            s.new(2, 4, SELL, 150, 4), s.new(3, 4, BUY, 150, 3)]
    await uncross(env, 4, both)
    check_rate(env)


@cocotb.test()
async def kept_tail_taken(dut):
    """An iceberg refreshes behind the kept tail in the fill that takes that tail from the keep."""
    env = await setup(dut, "kept_tail_taken", (10,))
    s = env.stream

    # Four bid icebergs take turns at the head, and the second one is done on its second turn.
    # In the next fill the third refreshes behind the first while the search for the fourth's
    # successor takes the first from the keep, and that copy still names the second as next.
    resting = [s.new(0, 10, BUY, 205, 20, orig=2), s.new(1, 10, BUY, 205, 4, orig=2),
               s.new(2, 10, BUY, 205, 20, orig=2), s.new(3, 10, BUY, 205, 20, orig=2)]
    resting += [s.new(4, 10, SELL, 200, 64)]
    await uncross(env, 10, resting, fills=32)
    check_rate(env)


@cocotb.test()
async def keep_full(dut):
    """Eight bid icebergs refresh one after another, so the fifth finds the keep of four full.

    The head unit reads two orders ahead, so it first takes a kept iceberg back only when the fifth
    refreshes behind the eighth. The second book has a plain bid of 2 between the fourth and the
    fifth iceberg and ends once the eighth has refreshed, so the fourth's next link in the store
    names the freed plain order unless the fifth's refresh wrote it.
    """
    env = await setup(dut, "keep_full", (11, 12))
    s = env.stream
    resting = [s.new(port, 11, BUY, 205, 20, orig=2) for port in range(8)]
    resting += [s.new(0, 11, SELL, 200, 64)]
    await uncross(env, 11, resting, fills=32)

    resting = [s.new(port, 12, BUY, 205, 20, orig=2) for port in range(4)]
    resting += [s.new(4, 12, BUY, 205, 2)]
    resting += [s.new(port, 12, BUY, 205, 20, orig=2) for port in range(4, 8)]
    resting += [s.new(0, 12, SELL, 200, 18)]
    await uncross(env, 12, resting, fills=9)

    # Sweep both levels, which follows the links the uncross left in the store
    for instrument, quantity in ((11, 96), (12, 144)):
        _, outs = await env.run([s.new(0, instrument, SELL, 205, quantity, tif=TIF_IOC)])
        sweep_fills = sum(kind == OC_FILL for _, kind, _ in outs)
        assert sweep_fills == quantity // 2, f"{sweep_fills} fills in the sweep, expected {quantity // 2}"
    env.assert_clean()
    check_rate(env)


@cocotb.test()
async def iceberg_behind_level(dut):
    """The first fill empties the best bid level and an iceberg not yet read heads the next one.

    The gap before the iceberg's fill is checked in every run: on new books of six and of three
    levels a side, and on the same books after earlier books on the instrument were killed.
    """
    env = await setup(dut, "iceberg_behind_level", (0, 12))
    s = env.stream
    e = s.event
    await env.run([e(CMD_SET_REF_PRICE, instrument=i, arg=256) for i in (0, 12)])

    def book(instrument, levels):
        bids = [(309, 1, 0), (307, 16, 4), (306, 4, 0), (304, 16, 4), (299, 1, 0), (296, 6, 0)]
        asks = [(200, 4), (202, 3), (203, 1), (207, 6), (210, 2), (217, 4)]
        orders = []
        for index, (price, quantity, peak) in enumerate(bids[:levels]):
            orders.append(s.new(index % 8, instrument, BUY, price, quantity, orig=peak))
        for index, (price, quantity) in enumerate(asks[:levels]):
            orders.append(s.new((index + levels) % 8, instrument, SELL, price, quantity))
        return orders

    def kill(instrument):
        return [e(CMD_KILL_INSTR, instrument=instrument),
                e(CMD_INSTR_STATE, instrument=instrument, arg=STATE_CLOSE),
                e(CMD_INSTR_STATE, instrument=instrument, arg=STATE_PREOPEN)]

    worst = 0
    for instrument, levels, earlier in ((0, 6, 0), (12, 3, 0), (0, 6, 2), (0, 3, 1), (12, 6, 3)):
        for _ in range(earlier):
            await env.run(kill(instrument))
            await env.run([s.new(port, instrument, BUY if port % 2 else SELL, 240 + 3 * port,
                                 5 + port, orig=2 if port % 3 == 0 else 0) for port in range(8)])
        if earlier or instrument == 0 and levels == 3:
            await env.run(kill(instrument))
        _, gaps = await uncross(env, instrument, book(instrument, levels))
        env.dut._log.info("instrument %d, %d levels a side, %d books killed before: gaps %s",
                          instrument, levels, earlier, gaps)
        worst = max([worst] + gaps)
    assert worst <= FILL_TARGET, f"{worst} cycles between two fills of the uncross"
    check_rate(env)


@cocotb.test()
async def icebergs_done(dut):
    """A bid and an ask iceberg, each alone on its level, end in the first fill.

    Their main records and extensions take four frees, and the fill after needs a read as well.
    """
    env = await setup(dut, "icebergs_done", (11,))
    s = env.stream
    resting = [s.new(0, 11, BUY, 252, 4, orig=6), s.new(0, 11, BUY, 251, 8), s.new(6, 11, BUY, 246, 28),
               s.new(0, 11, SELL, 246, 4, orig=5), s.new(2, 11, SELL, 250, 30), s.new(2, 11, SELL, 250, 25),
               s.new(6, 11, SELL, 250, 20)]
    await uncross(env, 11, resting, fills=2)
    check_rate(env)


@cocotb.test()
async def self_fill(dut):
    """Orders of one session on both sides trade as self-fills."""
    env = await setup(dut, "self_fill", (5,))
    s = env.stream
    resting = [s.new(6, 5, BUY, 120, 7), s.new(6, 5, SELL, 118, 4), s.new(2, 5, SELL, 119, 9),
               s.new(6, 5, BUY, 119, 2)]
    await uncross(env, 5, resting)
    check_rate(env)


@cocotb.test()
async def whole_window(dut):
    """Bids and asks on every tick of the window: 512 candidate prices."""
    env = await setup(dut, "whole_window", (6,))
    s = env.stream
    resting = [s.new(p % 8, 6, BUY, p, 1) for p in range(512)]
    resting += [s.new((p + 1) % 8, 6, SELL, p, 1) for p in range(512)]
    await uncross(env, 6, resting, fills=256)
    bound = search_bound(512, 512) + FIRST_FILL_LAG
    assert env.first_fill <= bound, f"first fill {env.first_fill} cycles after the command, bound {bound}"
    check_rate(env)


@cocotb.test()
async def interruption_end(dut):
    """A volatility interruption leaves the book crossed and its last tick uncrosses it."""
    env = await setup(dut, "interruption_end", (7,))
    s = env.stream
    e = s.event
    await env.run([e(CMD_INSTR_STATE, instrument=7, arg=STATE_OPEN),
                   e(CMD_SET_REF_PRICE, instrument=7, arg=400),
                   e(CMD_SET_BANDS, instrument=7, arg=5 << 32),
                   e(CMD_SET_LIMITS, instrument=7, arg=ICEBERG_SHIFT | 2 << 40),
                   s.new(1, 7, SELL, 403, 2), s.new(1, 7, SELL, 410, 6),
                   s.new(2, 7, BUY, 412, 9),
                   s.new(3, 7, SELL, 405, 3), s.new(4, 7, BUY, 408, 4, orig=1),
                   s.new(5, 7, SELL, 401, 5, tif=TIF_IOC), e(EV_TICK)])
    await uncross(env, 7, [], event=e(EV_TICK))
    check_rate(env)


@cocotb.test()
async def random_books(dut):
    """Random crossed books with icebergs under output back-pressure, opened or resumed."""
    env = await setup(dut, "random_books", (8, 9))
    s = env.stream
    e = s.event
    rng = env.rng
    for round_index in range(12):
        instrument = 8 + round_index % 2
        resting = []
        for _ in range(rng.randrange(4, 40)):
            side = rng.choice((BUY, SELL))
            price = 250 + rng.randint(-6, 6)
            quantity = rng.randint(1, 30)
            extra = dict(orig=rng.randint(1, 6)) if rng.random() < 0.3 else {}
            resting.append(s.new(rng.randrange(8), instrument, side, price, quantity, **extra))
        await env.run(resting, out_prob=0.6)
        if rng.random() < 0.5:
            await env.run([e(CMD_INSTR_STATE, instrument=instrument, arg=STATE_OPEN)],
                          out_prob=rng.choice((1.0, 0.3)), idle_limit=4000)
        else:
            await env.run([e(CMD_INSTR_STATE, instrument=instrument, arg=STATE_OPEN),
                           e(CMD_INSTR_STATE, instrument=instrument, arg=STATE_HALT),
                           e(CMD_INSTR_STATE, instrument=instrument, arg=STATE_RESUME)],
                          out_prob=0.5, idle_limit=4000)
        await env.run([s.mass(port) for port in range(8)]
                      + [e(CMD_INSTR_STATE, instrument=instrument, arg=0),
                         e(CMD_INSTR_STATE, instrument=instrument, arg=STATE_PREOPEN)],
                      out_prob=0.7)
    env.assert_clean()
    dut._log.info("random books: %d fills", env.model.fills)

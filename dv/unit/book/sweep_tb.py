"""Sweeps through the level stream on the real structure units, checked against the book model."""

import cocotb

from ame_tb import Figures
from book_env import BookEnv
from book_model import (BUY, CMD_INSTR_STATE, CMD_RECENTER, CMD_SET_BANDS, CMD_SET_LIMITS,
                        CMD_SET_REF_PRICE, EV_PORT_UP, OC_ACCEPTED, OC_CANCELLED, OC_FILL, SELL,
                        STATE_HALT,
                        STATE_OPEN, STATE_PREOPEN, STATE_RESUME, STP_CANCEL_RESTING)

FILL_TARGET = 4

# Every test notes its fill spacing in env.figures and ends with env.figures.check(), so that a slow fill is
# raised as a FigureMiss only after all the test's outcomes have been checked.


async def setup(dut, salt, instruments):
    env = BookEnv(dut, salt)
    env.figures = Figures()
    await env.start()
    s = env.stream
    await env.run([s.event(CMD_INSTR_STATE, instrument=i, arg=state)
                   for state in (STATE_PREOPEN, STATE_OPEN) for i in instruments])
    return env


def fill_gaps(outs):
    fills = [cycle for cycle, kind, _ in outs if kind == OC_FILL]
    return fills, [b - a for a, b in zip(fills, fills[1:])]


async def sweep(env, resting, aggressor, expect_fills=None, check=True):
    """Rest the orders, run the aggressor with a ready output, and check the fill spacing."""
    await env.run(resting)
    _, outs = await env.run([aggressor])
    env.assert_clean()
    fills, gaps = fill_gaps(outs)
    if expect_fills is not None:
        assert len(fills) == expect_fills, f"{len(fills)} fills, expected {expect_fills}"
    if gaps:
        env.dut._log.info("%d fills, cycles between fills worst %d mean %.2f: %s", len(fills),
                          max(gaps), sum(gaps) / len(gaps), " ".join(map(str, gaps[:30])))
        env.figures.expect(not check or max(gaps) <= FILL_TARGET,
                           f"{max(gaps)} cycles between two fills of one message")
    return gaps


@cocotb.test()
async def thin_window(dut):
    """One order on each of the 512 ticks, swept by an ask and then by a bid."""
    env = await setup(dut, "thin_window", (4, 5))
    s = env.stream
    await sweep(env, [s.new(price % 8, 4, SELL, price, 1) for price in range(512)],
                s.new(0, 4, BUY, 511, 512), 512)
    await sweep(env, [s.new(price % 8, 5, BUY, price, 2) for price in range(511, -1, -1)],
                s.new(1, 5, SELL, 0, 1024), 512)
    env.figures.check("thin_window")


@cocotb.test()
async def deep_levels(dut):
    """Several orders per level, partly filled at the end, then the rest of the level."""
    env = await setup(dut, "deep_levels", (6,))
    s = env.stream
    resting = [s.new(order, 6, SELL, 300 + level, 1 + order)
               for level in range(12) for order in range(5)]
    await sweep(env, resting, s.new(0, 6, BUY, 400, 15 * 7 + 4), 38)
    await sweep(env, [], s.new(1, 6, BUY, 400, 15 * 5 - 4), 23)
    env.figures.check("deep_levels")


@cocotb.test()
async def spread_words(dut):
    """Levels with gaps in every leaf word, with a recentred window so that the words wrap."""
    env = await setup(dut, "spread_words", (7,))
    s = env.stream
    await env.run([s.event(CMD_INSTR_STATE, instrument=7, arg=STATE_HALT),
                   s.event(CMD_RECENTER, instrument=7, arg=64 * 13),
                   s.event(CMD_INSTR_STATE, instrument=7, arg=STATE_RESUME)])
    base = 64 * 13
    prices = [base + 64 * word + offset for word in range(8) for offset in (0, 9, 33, 63)]
    await sweep(env, [s.new(i % 8, 7, BUY, price, 3) for i, price in enumerate(prices)],
                s.new(2, 7, SELL, base, 3 * len(prices) + 5), len(prices))
    await env.run([s.mass(port) for port in range(8)])
    await sweep(env, [s.new(i % 8, 7, SELL, price, 3) for i, price in enumerate(prices)],
                s.new(2, 7, BUY, prices[-1], 3 * len(prices) - 1), len(prices))
    env.figures.check("spread_words")


@cocotb.test()
async def iceberg_refresh(dut):
    """Icebergs that refresh within the sweep: behind a plain order, at a level's head, alone."""
    env = await setup(dut, "iceberg_refresh", (9,))
    s = env.stream
    await env.run([s.event(CMD_SET_LIMITS, instrument=9, arg=3 << 32)])
    # Plain, iceberg showing 2 of 8, plain, on each level. The iceberg refreshes to the tail
    # behind the second plain order, comes back after it and then refreshes alone.
    resting = [s.new(port, 9, SELL, 300 + level, quantity, orig=display)
               for level in range(4)
               for port, quantity, display in ((1, 2, 0), (2, 8, 2), (3, 2, 0))]
    behind = await sweep(env, resting, s.new(0, 9, BUY, 303, 48), 24, check=False)
    # Iceberg at the head of every level
    resting = [s.new(port, 9, SELL, 300 + level, quantity, orig=display)
               for level in range(4)
               for port, quantity, display in ((2, 6, 2), (1, 2, 0), (3, 2, 0))]
    ahead = await sweep(env, resting, s.new(0, 9, BUY, 303, 40), 20, check=False)
    worst = max(behind + ahead)
    env.figures.expect(worst <= FILL_TARGET, f"{worst} cycles between two fills of one message")
    env.figures.check("iceberg_refresh")


def alternating_level(s, instrument, price):
    """Plain orders of 2 with an iceberg showing 2 of 6 behind each, icebergs on ports 5 to 7."""
    return [s.new(port, instrument, SELL, price, quantity, orig=display)
            for port, quantity, display in ((1, 2, 0), (5, 6, 2), (2, 2, 0), (6, 6, 2), (3, 2, 0),
                                            (7, 6, 2))]


@cocotb.test()
async def alternating_refresh(dut):
    """Two levels that alternate plain orders and icebergs, every iceberg refreshing to the tail
    twice, swept whole by one buy."""
    env = await setup(dut, "alternating_refresh", (10,))
    s = env.stream
    await env.run([s.event(CMD_SET_LIMITS, instrument=10, arg=3 << 32)])
    resting = [order for price in (300, 301) for order in alternating_level(s, 10, price)]
    await sweep(env, resting, s.new(0, 10, BUY, 301, 48), 24)
    env.figures.check("alternating_refresh")


@cocotb.test()
async def alternating_stp(dut):
    """STP on refreshed slices in the alternating shape. A first buy takes the plain orders and
    the first slices of level 300, so its icebergs wait refreshed at the tail. A buy of port 4,
    in one group with port 6, then cancels port 6's refreshed iceberg at 300 and its fresh one
    at 301, and fills the rest. Gaps are checked between fills with no cancel between them."""
    env = await setup(dut, "alternating_stp", (11,))
    s = env.stream
    await env.run([s.event(CMD_SET_LIMITS, instrument=11, arg=3 << 32)])
    await env.run([s.event(EV_PORT_UP, port=port, cfg=7 | STP_CANCEL_RESTING << 8)
                   for port in (4, 6)])
    resting = [order for price in (300, 301) for order in alternating_level(s, 11, price)]
    await sweep(env, resting, s.new(0, 11, BUY, 301, 12), 6, check=False)
    _, outs = await env.run([s.new(4, 11, BUY, 301, 26)])
    env.assert_clean()
    kinds = [kind for _, kind, _ in outs]
    assert kinds.count(OC_FILL) == 13, f"{kinds.count(OC_FILL)} fills, expected 13"
    assert kinds.count(OC_CANCELLED) == 2, f"{kinds.count(OC_CANCELLED)} STP cancels, expected 2"
    gaps = [b[0] - a[0] for a, b in zip(outs, outs[1:]) if a[1] == OC_FILL and b[1] == OC_FILL]
    env.dut._log.info("cycles between fills without a cancel between them, worst %d mean %.2f: %s",
                      max(gaps), sum(gaps) / len(gaps), " ".join(map(str, gaps)))
    env.figures.expect(max(gaps) <= FILL_TARGET, f"{max(gaps)} cycles between two fills of one message")
    env.figures.check("alternating_stp")


@cocotb.test()
async def iceberg_level(dut):
    """Ten icebergs showing 2 of 6 on one level, each filled once and refreshed to the tail by one
    buy, so that every fill needs both records of the next iceberg and two writes."""
    env = await setup(dut, "iceberg_level", (13,))
    s = env.stream
    await env.run([s.event(CMD_SET_LIMITS, instrument=13, arg=3 << 32)])
    resting = [s.new(1 + order % 7, 13, SELL, 300, 6, orig=2) for order in range(10)]
    await sweep(env, resting, s.new(0, 13, BUY, 300, 20), 10)
    env.figures.check("iceberg_level")


@cocotb.test()
async def head_fills_whole(dut):
    """An order that the head of the first level fills whole does not wait for the order behind
    the head, which is read ahead only when a second fill may follow."""
    env = await setup(dut, "head_fills_whole", (12,))
    s = env.stream
    delays = []
    for behind in (False, True):
        resting = [s.new(1, 12, SELL, 200, 4)] + ([s.new(2, 12, SELL, 200, 4)] if behind else [])
        await env.run(resting)
        _, outs = await env.run([s.new(0, 12, BUY, 200, 4)])
        accept = next(cycle for cycle, kind, _ in outs if kind == OC_ACCEPTED)
        fill = next(cycle for cycle, kind, _ in outs if kind == OC_FILL)
        delays.append(fill - accept)
        await env.run([s.mass(port) for port in (1, 2)])
    env.assert_clean()
    env.dut._log.info("accept to fill, head alone %d cycles, head with an order behind %d cycles",
                      *delays)
    env.figures.expect(delays[0] == delays[1], f"accept to fill {delays[1]} cycles with an order behind the head")
    env.figures.check("head_fills_whole")


@cocotb.test()
async def stops(dut):
    """Sweeps that stop at the limit, at the band and in a level, under output back pressure."""
    env = await setup(dut, "stops", (8,))
    s = env.stream
    e = s.event
    r = env.rng
    await env.run([e(CMD_SET_REF_PRICE, instrument=8, arg=250),
                   e(CMD_SET_BANDS, instrument=8, arg=20 << 32)])
    for _ in range(30):
        side = r.randrange(2)
        other = SELL if side == BUY else BUY
        step = 1 if other == SELL else -1
        start = 250 + step * r.randrange(0, 5)
        resting = [s.new(r.randrange(8), 8, other, start + step * r.randrange(0, 30),
                         r.randrange(1, 6)) for _ in range(r.randrange(4, 25))]
        limit = start + step * r.randrange(0, 35)
        await env.run(resting, out_prob=r.choice([1.0, 0.5]))
        await env.run([s.new(r.randrange(8), 8, side, limit, r.randrange(1, 80))],
                      out_prob=r.choice([1.0, 0.3, 0.7]))
        await env.run([s.mass(port) for port in range(8)])
    env.assert_clean()


@cocotb.test()
async def stp_stop_marks(dut):
    """Market IOC sells of 74 over 12 bids of 2 lots at 31 down to 20, one a level, stopped by a bid of the
    aggressor's group, for an aggressor that cancels itself and one that cancels both. The group's bid sits right
    behind the only bid at 20, heads the level at 19, or comes after two more bids at 20 in either place. The
    sweep has read the stopping order when the last fill goes out in every shape, so that fill must carry the
    STP cancel or be sent at once. An aggressor that cancels the resting order instead is checked on the first
    two places, where the fill before the cancel must be sent at once."""
    from book_env import FILL_END_FOLD, FILL_END_SEND
    from book_model import ORD_MARKET, RSN_STP, STP_CANCEL_AGGRESSOR, STP_CANCEL_BOTH, TIF_IOC
    env = await setup(dut, "stp_stop_marks", tuple(range(14, 24)))
    s = env.stream
    await env.run([s.event(EV_PORT_UP, port=port, cfg=5 | action << 8)
                   for port, action in ((5, STP_CANCEL_RESTING), (6, STP_CANCEL_AGGRESSOR), (7, STP_CANCEL_BOTH))])
    fold, send = (FILL_END_FOLD, RSN_STP), (FILL_END_SEND, 0)

    # (instrument, aggressor port, price of the group's bid, bids at 20 ahead of it beyond the first, mark wanted)
    shapes = ((14, 6, 20, 0, fold), (15, 6, 19, 0, fold), (16, 7, 20, 0, send), (17, 7, 19, 0, send),
              (18, 6, 20, 2, fold), (19, 7, 20, 2, send), (20, 6, 19, 2, fold), (21, 7, 19, 2, send),
              (22, 5, 20, 0, send), (23, 5, 19, 0, send))
    for instrument, aggressor, group_price, more, want in shapes:
        await env.run([s.new(level % 5, instrument, BUY, 31 - level, 2) for level in range(12)]
                      + [s.new(4, instrument, BUY, 20, 2) for _ in range(more)])
        await sweep(env, [s.new(6 if aggressor == 5 else 5, instrument, BUY, group_price, 2)],
                    s.new(aggressor, instrument, SELL, 0, 74, ord_type=ORD_MARKET, tif=TIF_IOC), 12 + more)
        mark = env.last_fills[-1][1:]
        dut._log.info("instrument %d: last fill marked %s", instrument, mark)
        assert mark == want, f"instrument {instrument}: last fill marked {mark}, expected {want}"
        await env.run([s.mass(5), s.mass(6)])
    env.assert_clean()
    env.figures.check("stp_stop_marks")


@cocotb.test()
async def level_moves(dut):
    """One-lot bids of two at 200 and three at 199 swept by a sell of 5 at 199, and the mirror on the
    ask side, so that the sweep moves on after two quick fills of a short level."""
    env = await setup(dut, "level_moves", (14, 15))
    s = env.stream
    await sweep(env, [s.new(1 + order, 14, BUY, price, 1) for order, price in enumerate((200, 200, 199, 199, 199))],
                s.new(0, 14, SELL, 199, 5), 5)
    await sweep(env, [s.new(1 + order, 15, SELL, price, 1) for order, price in enumerate((200, 200, 201, 201, 201))],
                s.new(0, 15, BUY, 201, 5), 5)
    env.figures.check("level_moves")


@cocotb.test()
async def iceberg_moves(dut):
    """Asks of 2 at 200, 5 at 201 and an iceberg showing 2 of 6 at 202, swept by a buy of 12 and by a
    buy of 9, so that the sweep leaves a level of one plain order for a level headed by an iceberg."""
    env = await setup(dut, "iceberg_moves", (16, 17))
    s = env.stream
    await env.run([s.event(CMD_SET_LIMITS, instrument=i, arg=3 << 32) for i in (16, 17)])
    for instrument, quantity, fills in ((16, 12, 5), (17, 9, 3)):
        resting = [s.new(1, instrument, SELL, 200, 2), s.new(2, instrument, SELL, 201, 5),
                   s.new(3, instrument, SELL, 202, 6, orig=2)]
        await sweep(env, resting, s.new(0, instrument, BUY, 202, quantity), fills)
    env.figures.check("iceberg_moves")


@cocotb.test()
async def stp_resting_pace(dut):
    """Sweeps by port 4, which cancels resting orders of its group on a self-trade, over books that put orders of
    port 5, in the same group, at the head of a new level or right behind another such order, plain and iceberg.
    Every resting cancel must follow the fill or cancel before it within 4 cycles, and every further fill the fill
    before it within 4 and 4 more for each cancel between them. No further fill may be left open, because only a fill
    or a resting cancel can follow any of them but the last."""
    from book_env import FILL_END_OPEN
    from book_model import ORD_MARKET, TIF_IOC
    env = await setup(dut, "stp_resting_pace", tuple(range(24, 29)))
    s = env.stream
    await env.run([s.event(CMD_SET_LIMITS, instrument=i, arg=3 << 32) for i in range(24, 29)])
    await env.run([s.event(EV_PORT_UP, port=port, cfg=5 | STP_CANCEL_RESTING << 8) for port in (4, 5)])
    market_ioc = dict(ord_type=ORD_MARKET, tif=TIF_IOC)

    # (instrument, side of the book, book as (port, price, quantity, display), aggressor price, fields, fills)
    shapes = (
        (24, SELL, [(0, 190, 1, 0), (1, 191, 2, 0), (5, 192, 6, 4), (2, 192, 1, 0)], 0, market_ioc, 3),
        (25, BUY, [(0, 210, 2, 0), (5, 209, 2, 0), (5, 209, 2, 0), (1, 209, 3, 1)], 209, dict(tif=TIF_IOC), 4),
        (26, BUY, [(0, 210, 2, 0), (5, 209, 2, 0), (1, 209, 2, 0), (2, 209, 2, 0), (5, 208, 6, 2), (3, 208, 2, 0),
                   (0, 207, 2, 0)], 0, dict(ord_type=ORD_MARKET), 5),
        (27, BUY, [(0, 210, 2, 0), (5, 209, 4, 2), (5, 209, 6, 2), (1, 209, 2, 0), (2, 208, 2, 0)], 0,
         market_ioc, 3),
        (28, SELL, [(0, 190, 1, 0), (5, 191, 1, 0), (5, 192, 4, 1), (1, 192, 1, 0), (5, 193, 2, 0),
                    (2, 193, 3, 1)], 0, market_ioc, 5),
    )
    for instrument, side, book, price, fields, fills in shapes:
        await env.run([s.new(port, instrument, side, at, quantity, orig=display)
                       for port, at, quantity, display in book])
        _, outs = await env.run([s.new(4, instrument, BUY if side == SELL else SELL, price, 60, **fields)])
        env.assert_clean()
        taken = [(cycle, kind) for cycle, kind, _ in outs if kind in (OC_FILL, OC_CANCELLED)]
        first = next(index for index, (_, kind) in enumerate(taken) if kind == OC_FILL)
        last = max(index for index, (_, kind) in enumerate(taken) if kind == OC_FILL)
        paced = taken[first:last + 1]
        steps = [b[0] - a[0] for a, b in zip(paced, paced[1:])]
        count = sum(kind == OC_FILL for _, kind in paced)
        assert count == fills, f"instrument {instrument}: {count} fills, expected {fills}"
        opened = env.fill_marks[-1][1][1:].count(FILL_END_OPEN)
        dut._log.info("instrument %d: cycles from each fill or resting cancel to the next %s, %d further fills left "
                      "open", instrument, " ".join(map(str, steps)), opened)
        env.figures.expect(opened == 0, f"instrument {instrument}: a further fill left open")
        since, cancels = paced[0][0], 0
        for (cycle, kind), step in zip(paced[1:], steps):
            if kind == OC_CANCELLED:
                cancels += 1
                env.figures.expect(step <= FILL_TARGET, f"instrument {instrument}: resting cancel {step} cycles "
                                   "after the outcome before it")
            else:
                allowed = FILL_TARGET * (1 + cancels)
                env.figures.expect(cycle - since <= allowed, f"instrument {instrument}: fill {cycle - since} cycles "
                                   f"after the fill before it across {cancels} cancels, {allowed} allowed")
                since, cancels = cycle, 0
    env.figures.check("stp_resting_pace")


@cocotb.test()
async def short_level_moves(dut):
    """Market sweeps over short levels that end before a level headed by an iceberg. Asks of 1 and 1
    at 200, 2 at 201 and an iceberg showing 3 of 6 at 202, bought by 10. An iceberg showing 1 of 2
    and 1 at 200, 1 at 201 and an iceberg showing 1 of 5 at 202, bought by 9, where the first level
    ends with the iceberg's last slice. Bids of 1 and 2 at 210, 1 at 209, then 1, an iceberg showing
    2 of 3 and 1 at 208, sold by 9."""
    from book_model import ORD_MARKET, TIF_IOC
    env = await setup(dut, "short_level_moves", (24, 25, 26))
    s = env.stream
    await env.run([s.event(CMD_SET_LIMITS, instrument=i, arg=3 << 32) for i in (24, 25, 26)])
    market = dict(ord_type=ORD_MARKET, tif=TIF_IOC)
    await sweep(env, [s.new(0, 24, SELL, 200, 1), s.new(1, 24, SELL, 200, 1), s.new(2, 24, SELL, 201, 2),
                      s.new(0, 24, SELL, 202, 6, orig=3)],
                s.new(3, 24, BUY, 0, 10, **market), 5)
    await sweep(env, [s.new(0, 25, SELL, 200, 2, orig=1), s.new(1, 25, SELL, 200, 1), s.new(2, 25, SELL, 201, 1),
                      s.new(0, 25, SELL, 202, 5, orig=1)],
                s.new(3, 25, BUY, 0, 9, **market), 9)
    await sweep(env, [s.new(0, 26, BUY, 210, 1), s.new(1, 26, BUY, 210, 2), s.new(2, 26, BUY, 209, 1),
                      s.new(0, 26, BUY, 208, 1), s.new(1, 26, BUY, 208, 3, orig=2), s.new(2, 26, BUY, 208, 1)],
                s.new(3, 26, SELL, 0, 9, **market), 7)
    env.figures.check("short_level_moves")


@cocotb.test()
async def short_level_books(dut):
    """Random books of two to six levels of one to three orders, plain orders and icebergs mixed,
    with no STP group, each swept whole by a market order, on both sides."""
    from book_model import ORD_MARKET, TIF_IOC
    env = await setup(dut, "short_level_books", (27,))
    s = env.stream
    r = env.rng
    await env.run([s.event(CMD_SET_LIMITS, instrument=27, arg=3 << 32)])
    worst, late, total = 0, 0, 0
    for book in range(64):
        side = SELL if book % 2 == 0 else BUY
        step = 1 if side == SELL else -1
        resting, shape, quantity = [], [], 0
        for level in range(r.randrange(2, 7)):
            shape.append([])
            for _ in range(r.randrange(1, 4)):
                port = r.randrange(4)
                display = r.randrange(1, 4) if r.random() < 0.4 else 0
                size = display * r.randrange(2, 5) - r.randrange(display) if display else r.randrange(1, 4)
                resting.append(s.new(port, 27, side, 300 + step * level, size, orig=display))
                shape[-1].append(f"{size}/{display}" if display else str(size))
                quantity += size
        aggressor = s.new(4 + r.randrange(4), 27, BUY if side == SELL else SELL, 0, quantity,
                          ord_type=ORD_MARKET, tif=TIF_IOC)
        gaps = await sweep(env, resting, aggressor, check=False)
        if gaps and max(gaps) > FILL_TARGET:
            dut._log.info("book %d (%s): gaps %s", book, " | ".join(" ".join(level) for level in shape),
                          " ".join(map(str, gaps)))
        worst = max([worst] + gaps)
        late += sum(gap > FILL_TARGET for gap in gaps)
        total += len(gaps)
    env.assert_clean()
    dut._log.info("%d further fills, %d late, worst %d cycles", total, late, worst)
    env.figures.expect(worst <= FILL_TARGET, f"{worst} cycles between two fills of one message, {late} of {total} late")
    env.figures.check("short_level_books")

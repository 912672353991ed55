"""Bulk cancel pace: mass cancels with and without filters, a session kill and an instrument kill
on a full session, and bulk cancels that take away the best level with every cancel, checked
against the book model and timed against the specification's bound."""

import cocotb

from book_env import BookEnv
from book_model import (
    BUY, CMD_INSTR_STATE, CMD_KILL_INSTR, CMD_KILL_SESSION, CMD_RECENTER, CMD_SET_LIMITS,
    CMD_SET_REF_PRICE, CMD_UNKILL_SESSION, OC_CANCELLED, RSN_SESSION_KILL, SELL, STATE_OPEN,
    STATE_PREOPEN,
)

# Bound of a bulk cancel from the specification (Cancels and mass cancels)
START_END = 24
SKIPPED = 2
CANCELLED = 4
ICEBERG_EXTRA = 2
ICEBERG_SKIPPED = 1
KILL_LEVEL = 2
OWNED_WORD = 2

SESSION = 1
OTHERS = (2, 3)
# A session with one order in each ownership word, among the orders of another
THIN = 4
FILLER = 5
# A session of icebergs only
ICEBERGS = 6
INSTRUMENTS = tuple(range(40, 48))
# The session has only a few orders on this one
SPARSE = 47
# and none on this one
EMPTY = 48
# Idle cycles allowed between two outcomes, above the longest run of skipped orders
IDLE_LIMIT = 20_000


def layout(env, session_orders, other_orders):
    """Requests for a book whose session orders lie over every instrument and both sides, with
    other sessions' orders between them in the same levels."""
    s = env.stream
    reqs = []
    rng = env.rng
    for index in range(session_orders):
        if index % 100 == 0:
            instrument = SPARSE
        else:
            instrument = INSTRUMENTS[index % (len(INSTRUMENTS) - 1)]
        side = BUY if rng.random() < 0.5 else SELL
        price = 100 + rng.randrange(12) if side == BUY else 130 + rng.randrange(12)
        extra = dict(orig=2) if index % 9 == 4 else {}
        reqs.append(s.new(SESSION, instrument, side, price, 5 + rng.randrange(20), **extra))
        if index < other_orders:
            port = OTHERS[index % len(OTHERS)]
            reqs.append(s.new(port, instrument, side, price, 3 + rng.randrange(9)))
    return reqs


def counts(env, session, instrument=None, side=None):
    """Orders of the session, those the filters match and the icebergs among them, from the
    model."""
    orders = [o for o in env.model.orders.values() if o.session == session]
    match = [o for o in orders if (instrument is None or o.instrument == instrument)
             and (side is None or o.side == side)]
    icebergs = sum(1 for o in match if o.ext is not None)
    return len(orders), len(match), icebergs


def skipped_icebergs(env, session, instrument=None, side=None):
    """Icebergs of the session that the filters skip."""
    return sum(1 for o in env.model.orders.values() if o.session == session
               and o.ext is not None and not ((instrument is None or o.instrument == instrument)
                                              and (side is None or o.side == side)))


def words(env, session):
    """Ownership words that hold an order of the session."""
    return len({o.handle // 64 for o in env.model.orders.values() if o.session == session})


def gaps(outs):
    cycles = [cycle for cycle, kind, _ in outs if kind == OC_CANCELLED]
    return [b - a for a, b in zip(cycles, cycles[1:])]


class Pace:
    def __init__(self, env):
        self.env = env
        self.failures = []
        self.lines = []

    async def timed(self, name, req, skipped, cancelled, icebergs, levels=0, owned=0,
                    skipped_ice=0):
        env = self.env
        accepted, outs = await env.run([req], idle_limit=IDLE_LIMIT)
        if not accepted or not outs:
            self.failures.append(f"{name}: no outcome")
            return
        total = outs[-1][0] - accepted[0]
        bound = (START_END + SKIPPED * skipped + CANCELLED * cancelled + ICEBERG_EXTRA * icebergs
                 + ICEBERG_SKIPPED * skipped_ice + KILL_LEVEL * levels + OWNED_WORD * owned)
        spaced = gaps(outs)
        line = (f"{name}: {skipped} skipped ({skipped_ice} icebergs), {cancelled} cancelled "
                f"({icebergs} icebergs, {levels} levels, {owned} words) in {total} cycles, "
                f"bound {bound}, {bound - OWNED_WORD * owned} without the word term")
        if skipped and not cancelled:
            line += f", {(total - START_END) / skipped:.2f} cycles per skipped order"
        if cancelled and not skipped:
            line += f", {(total - START_END) / cancelled:.2f} cycles per cancelled order"
        if spaced:
            line += (f", cancels {min(spaced)} to {max(spaced)} cycles apart, mean "
                     f"{sum(spaced) / len(spaced):.2f}")
            if min(spaced) < CANCELLED:
                self.failures.append(f"{name}: two cancels {min(spaced)} cycles apart")
        env.dut._log.info(line)
        self.lines.append(line)
        if total > bound:
            self.failures.append(f"{name}: {total} cycles over the bound of {bound}")


async def start(dut, salt):
    env = BookEnv(dut, salt)
    await env.start()
    s = env.stream
    reqs = [s.event(CMD_INSTR_STATE, instrument=i, arg=STATE_PREOPEN) for i in INSTRUMENTS]
    reqs += [s.event(CMD_INSTR_STATE, instrument=i, arg=STATE_OPEN) for i in INSTRUMENTS]
    reqs += [s.event(CMD_SET_LIMITS, instrument=i, arg=8 << 32) for i in INSTRUMENTS]
    await env.run(reqs)
    return env


@cocotb.test()
async def test_bulk_pace(dut):
    env = await start(dut, "bulk pace")
    s = env.stream
    pace = Pace(env)
    await env.run(layout(env, 1200, 900))
    assert len(env.model.orders) >= 2000, "book smaller than planned"

    # Nothing of the session on the filter's instrument, so every order is skipped
    await pace.timed("empty session", s.mass(6), 0, 0, 0)
    total, match, ice = counts(env, SESSION, instrument=EMPTY)
    await pace.timed("mass cancel, instrument without orders", s.mass(SESSION, instrument=EMPTY),
                     total - match, match, ice, owned=words(env, SESSION),
                     skipped_ice=skipped_icebergs(env, SESSION, instrument=EMPTY))

    total, match, ice = counts(env, SESSION, instrument=SPARSE, side=BUY)
    await pace.timed("mass cancel, instrument and side", s.mass(SESSION, instrument=SPARSE,
                                                                 side=BUY), total - match, match, ice,
                     owned=words(env, SESSION),
                     skipped_ice=skipped_icebergs(env, SESSION, instrument=SPARSE, side=BUY))
    total, match, ice = counts(env, SESSION, instrument=INSTRUMENTS[0])
    await pace.timed("mass cancel, instrument", s.mass(SESSION, instrument=INSTRUMENTS[0]),
                     total - match, match, ice, owned=words(env, SESSION),
                     skipped_ice=skipped_icebergs(env, SESSION, instrument=INSTRUMENTS[0]))

    # Every order of the instrument, all sessions
    killed = [o for o in env.model.orders.values() if o.instrument == INSTRUMENTS[1]]
    ice = sum(1 for o in killed if o.ext is not None)
    levels = len({(o.side, o.price) for o in killed})
    await pace.timed("instrument kill", s.event(CMD_KILL_INSTR, instrument=INSTRUMENTS[1]), 0,
                     len(killed), ice, levels=levels)

    total, match, ice = counts(env, SESSION)
    await pace.timed("session kill", s.event(CMD_KILL_SESSION, port=SESSION, mass_cancel=1,
                                             cancel_reason=RSN_SESSION_KILL), 0, match, ice,
                     owned=words(env, SESSION))
    await env.run([s.event(CMD_UNKILL_SESSION, port=SESSION)])

    total, match, ice = counts(env, OTHERS[0])
    await pace.timed("mass cancel, no filter", s.mass(OTHERS[0]), 0, match, ice,
                     owned=words(env, OTHERS[0]))

    # One order of the thin session in every 64 handles
    reqs = []
    for index in range(100):
        instrument = INSTRUMENTS[index % (len(INSTRUMENTS) - 1)]
        reqs.append(s.new(THIN, instrument, BUY, 100 + index % 12, 5))
        reqs += [s.new(FILLER, instrument, BUY, 100 + index % 12, 3) for _ in range(63)]
    await env.run(reqs)
    total, match, ice = counts(env, THIN, instrument=EMPTY)
    await pace.timed("mass cancel, one order a word", s.mass(THIN, instrument=EMPTY), total - match,
                     match, ice, owned=words(env, THIN))
    total, match, ice = counts(env, THIN)
    await pace.timed("mass cancel, one order a word, no filter", s.mass(THIN), 0, match, ice,
                     owned=words(env, THIN))

    # A session of icebergs only, skipped by a filter and then cancelled whole, away from the
    # killed instrument
    reqs = []
    live = [i for i in INSTRUMENTS[:-1] if i != INSTRUMENTS[1]]
    for index in range(400):
        instrument = live[index % len(live)]
        side = BUY if index % 2 == 0 else SELL
        price = 100 + index % 12 if side == BUY else 130 + index % 12
        reqs.append(s.new(ICEBERGS, instrument, side, price, 10 + index % 7, orig=3))
    await env.run(reqs)
    total, match, ice = counts(env, ICEBERGS, instrument=EMPTY)
    assert total == 400 and skipped_icebergs(env, ICEBERGS, instrument=EMPTY) == total, \
        f"iceberg session of {total} orders, {ice} icebergs, not as planned"
    await pace.timed("mass cancel, icebergs only, instrument without orders",
                     s.mass(ICEBERGS, instrument=EMPTY), total - match, match, ice,
                     owned=words(env, ICEBERGS), skipped_ice=total - match)
    total, match, ice = counts(env, ICEBERGS)
    await pace.timed("mass cancel, icebergs only, no filter", s.mass(ICEBERGS), 0, match, ice,
                     owned=words(env, ICEBERGS))

    # What is left is cancelled order by order against the model, which checks the book
    left = [o for o in env.model.orders.values()]
    assert left, "nothing left to check"
    await env.run([s.mass(port) for port in range(8)], idle_limit=IDLE_LIMIT)
    assert not env.model.orders, "orders left in the model"
    env.assert_clean()
    assert not pace.failures, "\n".join(pace.failures)


# Books of one order alone on each level, rested best first, so that ascending handle order is
# best first and every cancel of a bulk cancel takes away the best level of its side
BEST_INSTRUMENT = 0
BEST_BASE = 768
BEST_REFERENCE = 1000


def best_first(s, session, bids, asks, worst_first=False):
    """Orders of 3 lots at one tick per level below and above the reference, bids and asks in
    turn while both last."""
    bid_prices = [BEST_REFERENCE - 1 - i for i in range(bids)]
    ask_prices = [BEST_REFERENCE + 1 + i for i in range(asks)]
    if worst_first:
        bid_prices.reverse()
        ask_prices.reverse()
    reqs = []
    for index in range(max(bids, asks)):
        if index < bids:
            reqs.append(s.new(session, BEST_INSTRUMENT, BUY, bid_prices[index], 3))
        if index < asks:
            reqs.append(s.new(session, BEST_INSTRUMENT, SELL, ask_prices[index], 3))
    return reqs


@cocotb.test()
async def test_bulk_best_levels(dut):
    env = BookEnv(dut, "bulk best levels")
    await env.start()
    s = env.stream
    pace = Pace(env)
    await env.run([s.event(CMD_RECENTER, instrument=BEST_INSTRUMENT, arg=BEST_BASE),
                   s.event(CMD_SET_REF_PRICE, instrument=BEST_INSTRUMENT, arg=BEST_REFERENCE),
                   s.event(CMD_SET_LIMITS, instrument=BEST_INSTRUMENT, arg=8 << 32),
                   s.event(CMD_INSTR_STATE, instrument=BEST_INSTRUMENT, arg=STATE_PREOPEN),
                   s.event(CMD_INSTR_STATE, instrument=BEST_INSTRUMENT, arg=STATE_OPEN)])

    session = 2
    shapes = [("100 bids, worst first", 100, 0, True), ("100 bids, best first", 100, 0, False),
              ("150 bids and 150 asks in turn, best first", 150, 150, False)]
    for name, bids, asks, worst_first in shapes:
        await env.run(best_first(s, session, bids, asks, worst_first))
        total, match, ice = counts(env, session)
        assert match == bids + asks, f"{name}: {match} orders rest"
        await pace.timed(f"mass cancel, {name}", s.mass(session), 0, match, ice,
                         owned=words(env, session))

    # The same book cancelled by a session kill
    await env.run(best_first(s, session, 150, 150))
    total, match, ice = counts(env, session)
    await pace.timed("session kill, 150 bids and 150 asks in turn, best first",
                     s.event(CMD_KILL_SESSION, port=session, mass_cancel=1,
                             cancel_reason=RSN_SESSION_KILL), 0, match, ice,
                     owned=words(env, session))
    await env.run([s.event(CMD_UNKILL_SESSION, port=session)])

    assert not env.model.orders, "orders left in the model"
    env.assert_clean()
    assert not pace.failures, "\n".join(pace.failures)

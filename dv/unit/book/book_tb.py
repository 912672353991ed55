"""Book engine tests: directed cases and random streams checked against the book model."""

import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from book_env import BookEnv
from model.structures import map_hash
from book_model import (
    BUY, CMD_INSTR_STATE, CMD_KILL_INSTR, CMD_KILL_SESSION, CMD_RECENTER, CMD_RESUME_ALL,
    CMD_SET_BANDS, CMD_SET_LIMITS, CMD_SET_REF_PRICE, CMD_SET_TICK, CMD_UNKILL_SESSION,
    EV_JOURNAL_STALL, EV_PORT_DEAD, EV_PORT_DOWN, EV_PORT_UP, EV_SLOW_CONSUMER, EV_TICK,
    MSG_REPLACE, OC_CANCELLED, OC_FILL, RSN_DISCONNECT, RSN_SESSION_KILL,
    RSN_THROTTLED, RSN_SEQ_GAP, RSN_BAD_FIELD, SELL, STATE_CLOSE, STATE_HALT, STATE_OPEN,
    STATE_PREOPEN, STATE_RESUME, ORD_MARKET, TIF_FOK, TIF_IOC,
)


async def setup(dut, salt, instruments=(), state=STATE_OPEN):
    env = BookEnv(dut, salt)
    await env.start()
    reqs = [env.stream.event(CMD_INSTR_STATE, instrument=i, arg=STATE_PREOPEN)
            for i in instruments]
    if state == STATE_OPEN:
        reqs += [env.stream.event(CMD_INSTR_STATE, instrument=i, arg=STATE_OPEN)
                 for i in instruments]
    await env.run(reqs)
    return env


def summary(values):
    if not values:
        return "none"
    return f"min {min(values)} mean {sum(values) / len(values):.1f} max {max(values)}"


@cocotb.test()
async def test_limit_basics(dut):
    env = await setup(dut, "basics", instruments=(1, 2))
    s = env.stream
    await env.run([
        s.new(0, 1, BUY, 100, 10),
        s.new(1, 1, BUY, 101, 5),
        s.new(2, 1, SELL, 105, 7),
        s.new(3, 2, SELL, 100, 9),
        s.new(3, 1, SELL, 100, 20),
        s.new(4, 1, BUY, 105, 3),
        s.new(4, 1, BUY, 106, 9),
        s.new(5, 1, SELL, 99, 1),
    ])
    env.assert_clean()


@cocotb.test()
async def test_sweep(dut):
    env = await setup(dut, "sweep", instruments=(3,))
    s = env.stream
    reqs = []
    for price in (200, 201, 202, 203):
        for port in (1, 2, 3):
            reqs.append(s.new(port, 3, SELL, price, 4))
    await env.run(reqs)
    accepted, outs = await env.run([s.new(0, 3, BUY, 203, 40), s.new(5, 3, BUY, 210, 8),
                                    s.new(6, 3, SELL, 150, 100)])
    env.assert_clean()


@cocotb.test()
async def test_cancel_positions(dut):
    env = await setup(dut, "cancel", instruments=(4,))
    s = env.stream
    orders = [s.new(port, 4, BUY, 300, 10 + port) for port in range(5)]
    await env.run(orders)
    ids = [(o.port, o.msg.clordid) for o in orders]
    await env.run([
        s.cancel(*ids[2]),           # middle
        s.cancel(*ids[0]),           # head
        s.cancel(*ids[4]),           # tail
        s.cancel(1, ids[3][1]),      # another session's id
        s.cancel(*ids[2]),           # already gone
    ])
    lone = s.new(6, 4, SELL, 320, 4)
    await env.run([lone, s.cancel(lone.port, lone.msg.clordid)])
    # Price-time order of what is left, then cancel of an order filled by the previous message
    await env.run([s.new(7, 4, SELL, 300, 12), s.cancel(*ids[1]), s.cancel(*ids[3]),
                   s.new(7, 4, SELL, 300, 100), s.cancel(*ids[3])])
    env.assert_clean()


@cocotb.test()
async def test_mass_cancel(dut):
    env = await setup(dut, "mass", instruments=(5, 6))
    s = env.stream
    reqs = []
    for port in (1, 2):
        for instrument in (5, 6):
            for side, price in ((BUY, 100), (SELL, 110), (BUY, 99), (SELL, 111)):
                reqs.append(s.new(port, instrument, side, price, 3 + port))
    await env.run(reqs)
    await env.run([
        s.mass(1, instrument=5, side=SELL),
        s.mass(1, instrument=6),
        s.mass(1, side=BUY),
        s.mass(1),
        s.mass(1),
        s.new(3, 5, BUY, 100, 2),
        s.event(EV_PORT_DOWN, port=2, mass_cancel=1, cancel_reason=RSN_DISCONNECT),
        s.event(EV_PORT_UP, port=2),
    ])
    reqs = [s.new(port, 5, BUY, 90 + port, 1) for port in (2, 3, 2, 4)]
    reqs += [s.event(CMD_KILL_SESSION, port=2, mass_cancel=1, cancel_reason=RSN_SESSION_KILL),
             s.event(CMD_UNKILL_SESSION, port=2),
             s.event(EV_SLOW_CONSUMER, port=3, mass_cancel=1, cancel_reason=RSN_DISCONNECT),
             s.event(EV_PORT_DEAD, port=4)]
    await env.run(reqs, out_prob=0.5)
    env.assert_clean()


@cocotb.test()
async def test_states_and_rejects(dut):
    env = await setup(dut, "states", instruments=())
    s = env.stream
    e = s.event
    await env.run([
        s.new(0, 9, BUY, 100, 5),                              # closed
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_OPEN),       # closed to continuous
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_PREOPEN),    # not from continuous
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_RESUME),     # not halted
        e(CMD_INSTR_STATE, instrument=9, arg=5),                # no such action
        e(CMD_INSTR_STATE, instrument=64, arg=STATE_CLOSE),     # no such instrument
        e(CMD_KILL_INSTR, instrument=9),
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_CLOSE),
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_PREOPEN),
        s.new(0, 9, BUY, 100, 5),
        s.new(1, 9, SELL, 101, 3),
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_HALT),
        s.new(0, 9, BUY, 100, 5),
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_RESUME),     # back to preopen
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_OPEN),
        s.new(2, 9, SELL, 100, 4),                              # matches the bid
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_HALT),
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_OPEN),       # not from halted
        e(CMD_INSTR_STATE, instrument=9, arg=STATE_RESUME),     # back to continuous
        e(CMD_SET_TICK, instrument=9, arg=2),
        s.new(0, 9, BUY, 101, 1),
        s.new(0, 9, BUY, 104, 1),
        e(CMD_SET_REF_PRICE, instrument=9, arg=200),
        e(CMD_SET_BANDS, instrument=9, arg=10),
        s.new(0, 9, BUY, 212, 1),
        s.new(0, 9, BUY, 188, 1),
        s.new(0, 9, BUY, 192, 1),
        e(CMD_SET_LIMITS, instrument=9, arg=(3 << 32) | 50),
        s.new(0, 9, BUY, 200, 51),
        s.new(0, 9, BUY, 200, 50),
        e(CMD_SET_BANDS, instrument=9, arg=0),
        s.new(0, 9, BUY, 512, 1),                               # outside the window
        s.new(0, 9, BUY, -4, 1),
        s.new(0, 9, BUY, 508, 1, clordid=77),
        s.new(0, 9, SELL, 400, 1, clordid=77),                  # duplicate id
        s.new(1, 9, SELL, 400, 1, clordid=77),                  # same id, other session
        s.new(0, 9, BUY, 200, 5, verdict=RSN_THROTTLED),
        s.cancel(0, 77, verdict=RSN_SEQ_GAP),
        s.new(0, 9, BUY, 200, 5, verdict=RSN_BAD_FIELD, ord_type=1, post_only=1),
        e(EV_TICK),
        e(EV_JOURNAL_STALL),
        s.new(0, 9, BUY, 100, 1),                               # global halt
        s.cancel(0, 77),                                        # cancels still work
        e(CMD_RESUME_ALL),
        s.new(0, 9, BUY, 100, 1),
    ])
    replace = s.new(0, 9, BUY, 100, 1)
    replace.msg.msg_type = MSG_REPLACE
    await env.run([replace])
    env.assert_clean()


@cocotb.test()
async def test_recenter_edges(dut):
    env = await setup(dut, "recenter", instruments=())
    s = env.stream
    e = s.event
    await env.run([
        e(CMD_RECENTER, instrument=7, arg=1024),
        e(CMD_RECENTER, instrument=7, arg=1000),                # not a multiple of 64
        e(CMD_INSTR_STATE, instrument=7, arg=STATE_OPEN),
        e(CMD_RECENTER, instrument=7, arg=960),                 # not while continuous
        s.new(0, 7, BUY, 1024, 2),
        s.new(0, 7, SELL, 1535, 2),
        s.new(0, 7, BUY, 1023, 2),
        s.new(0, 7, SELL, 1536, 2),
        e(CMD_INSTR_STATE, instrument=7, arg=STATE_HALT),
        e(CMD_RECENTER, instrument=7, arg=1088),                # bid block would leave
        e(CMD_RECENTER, instrument=7, arg=960),                 # ask block would leave
        s.cancel(0, s.clordid - 2),
        e(CMD_RECENTER, instrument=7, arg=960),
        e(CMD_RECENTER & 0xff, instrument=7, arg=(1 << 32) - 512),
        e(CMD_RECENTER, instrument=7, arg=960),
        e(CMD_INSTR_STATE, instrument=7, arg=STATE_RESUME),
        # Window 960..1471 wraps the slots at 1024
        s.new(1, 7, SELL, 1000, 3),
        s.new(1, 7, SELL, 1030, 3),
        s.new(1, 7, SELL, 1471, 3),
        s.new(2, 7, BUY, 960, 3),
        s.new(2, 7, BUY, 1020, 3),
        s.new(2, 7, BUY, 1023, 3),
        s.new(3, 7, BUY, 1100, 7),
        s.new(3, 7, SELL, 900, 7),
        s.new(3, 7, BUY, 1472, 1),
        s.new(3, 7, BUY, 959, 1),
        s.new(3, 7, BUY, 1471, 5),
    ])
    env.assert_clean()


@cocotb.test()
async def test_dynamic_band(dut):
    env = await setup(dut, "band", instruments=(8,))
    s = env.stream
    e = s.event
    await env.run([
        e(CMD_SET_REF_PRICE, instrument=8, arg=500),
        e(CMD_SET_BANDS, instrument=8, arg=5 << 32),
        s.new(1, 8, SELL, 504, 2),
        s.new(1, 8, SELL, 508, 2),
        s.new(1, 8, SELL, 510, 2),
        s.new(2, 8, BUY, 512, 10),       # 504 fills, 508 is 8 from 500
        s.new(2, 8, BUY, 512, 10),       # reference now 504, 508 fills, 510 is 6 away
        s.new(2, 8, BUY, 510, 1),
        s.new(1, 8, BUY, 490, 2),
        s.new(2, 8, SELL, 400, 5),       # 490 is 20 from 510
    ])
    env.assert_clean()


@cocotb.test()
async def test_resource_full(dut):
    env = await setup(dut, "full", instruments=tuple(range(64)))
    s = env.stream
    caps = env.model
    # Level total: the failed rest leaves no map entry behind
    await env.run([
        s.new(0, 0, BUY, 10, 0xFFFFFFF0),
        s.new(1, 0, BUY, 10, 0x20, clordid=5),
        s.new(1, 0, BUY, 11, 0x20, clordid=5),
        s.new(2, 0, SELL, 10, 0x30),
    ])
    # Levels: one per (instrument, side, price) until the pool is full
    reqs = []
    count = len(caps.levels)
    while count <= caps.level_cap:
        instrument = count % 64
        side = (count // 64) % 2
        price = 20 + count // 128 if side == BUY else 480 - count // 128
        reqs.append(s.new(count % 8, instrument, side, price, 1))
        count += 1
    reqs.append(s.new(3, 1, BUY, 20, 2))
    await env.run(reqs)
    # Handles (or map entries) until the first of them runs out, at existing levels
    limit = caps.store_cap if caps.map_cap is None else min(caps.store_cap, caps.map_cap)
    reqs = []
    while len(caps.orders) + len(reqs) < limit + 1:
        index = len(reqs)
        reqs.append(s.new(index % 8, index % 64, BUY, 20, 1))
    # Fills still stand when the remainder cannot rest
    reqs += [s.new(4, 0, SELL, 10, 3), s.new(5, 3, BUY, 478, 5)]
    await env.run(reqs)
    # Back to back: cancel on one instrument, rest on another with the handle it freed
    victim = next(o for o in caps.orders.values() if o.instrument == 5)
    await env.run([s.cancel(victim.session, victim.clordid), s.new(6, 9, BUY, 20, 1),
                   s.new(6, 9, BUY, 20, 1)])
    env.assert_clean()
    dut._log.info("resting orders %d, levels %d", len(caps.orders), len(caps.levels))


@cocotb.test()
async def test_order_types(dut):
    env = await setup(dut, "types", instruments=(14, 15))
    s = env.stream
    e = s.event
    market = dict(ord_type=ORD_MARKET)
    await env.run([
        # Market orders on an empty side, then through three levels
        s.new(0, 14, BUY, 0, 5, **market),
        s.new(1, 14, SELL, 300, 2),
        s.new(1, 14, SELL, 301, 2),
        s.new(2, 14, SELL, 305, 2),
        s.new(0, 14, BUY, 12345, 5, **market),
        s.new(0, 14, BUY, 7, 4, tif=TIF_IOC, **market),
        # IOC: partial, none crossing, whole
        s.new(3, 14, BUY, 310, 1),
        s.new(4, 14, SELL, 300, 3, tif=TIF_IOC),
        s.new(4, 14, SELL, 320, 3, tif=TIF_IOC),
        s.new(1, 14, SELL, 330, 6),
        s.new(4, 14, BUY, 330, 2, tif=TIF_IOC),
        # FOK: no cross, enough on one level, enough over two levels
        s.new(5, 14, BUY, 320, 2, tif=TIF_FOK),
        s.new(5, 14, BUY, 330, 2, tif=TIF_FOK),
        s.new(1, 14, SELL, 331, 3),
        s.new(5, 14, BUY, 331, 5, tif=TIF_FOK),
        s.new(5, 14, SELL, 0, 5, tif=TIF_FOK, **market),
        # Post-only: crosses, rests, rests at the touch on the other side
        s.new(1, 14, SELL, 290, 4),
        s.new(6, 14, BUY, 290, 3, post_only=1),
        s.new(6, 14, BUY, 289, 3, post_only=1),
        s.new(6, 14, SELL, 289, 3, post_only=1),
        s.new(6, 14, SELL, 291, 3, post_only=1),
        # Price checks are skipped for a market order
        e(CMD_SET_TICK, instrument=14, arg=2),
        e(CMD_SET_REF_PRICE, instrument=14, arg=290),
        e(CMD_SET_BANDS, instrument=14, arg=20),
        s.new(7, 14, BUY, 3, 1, **market),
        s.new(7, 14, BUY, 291, 1),
        s.new(7, 14, BUY, 320, 1),
        s.new(7, 14, BUY, 600, 1),
        s.new(7, 14, SELL, -77, 1, **market),
        e(CMD_SET_LIMITS, instrument=14, arg=(2 << 32) | 40),
        s.new(7, 14, BUY, 0, 41, **market),
        s.new(7, 14, BUY, 280, 1, clordid=9000),
        # Iceberg peak against display << shift, and its place among the checks
        s.new(7, 14, BUY, 200, 13, orig=3),
        s.new(7, 14, BUY, 201, 13, orig=3),
        s.new(7, 14, BUY, 200, 41, orig=3),
        s.new(7, 14, BUY, 200, 13, orig=3, clordid=9000),
        s.new(7, 14, BUY, 200, 12, orig=3, clordid=9000),
        e(CMD_SET_LIMITS, instrument=14, arg=31 << 32),
        s.new(7, 14, BUY, 200, 0xFFFFFFFF, orig=1),
        s.new(7, 14, BUY, 200, 0xFFFFFFFF, orig=2, clordid=9000),
    ])
    # Call phase: only limit day orders, and those may cross with the auction
    await env.run([
        e(CMD_INSTR_STATE, instrument=15, arg=STATE_PREOPEN),
        s.new(0, 15, BUY, 100, 5),
        s.new(1, 15, SELL, 100, 5, tif=TIF_IOC),
        s.new(1, 15, SELL, 100, 5, tif=TIF_FOK),
        s.new(1, 15, SELL, 0, 5, **market),
        s.new(1, 15, SELL, 98, 5),
        s.new(1, 15, SELL, 97, 5, post_only=1),
        s.new(0, 15, BUY, 100, 5, clordid=s.clordid - 5),
    ])
    env.assert_clean()


@cocotb.test()
async def test_fok_pass(dut):
    env = await setup(dut, "fok", instruments=(16,))
    s = env.stream
    await env.run([
        s.new(1, 16, SELL, 300, 2),
        s.new(2, 16, SELL, 301, 2),
        s.new(3, 16, SELL, 305, 2),
        # Short over the crossing levels: killed, and the book is unchanged
        s.new(0, 16, BUY, 301, 5, tif=TIF_FOK),
        s.new(0, 16, BUY, 0, 7, tif=TIF_FOK, ord_type=ORD_MARKET),
        s.new(0, 16, BUY, 305, 6, tif=TIF_FOK),
    ])
    env.assert_clean()


@cocotb.test()
async def test_fok_group_pass(dut):
    """FOK of an STP group over three ask levels with icebergs, under each action.

    Ports 0, 1 and 2 are in group 9 with cancel resting, cancel aggressor and cancel both, port 3
    rests orders of the group, ports 4 and 5 have no group. By the rules of the pass the book
    below gives 42 under cancel resting (the group order is passed over) and 29 under the other
    actions (level 202 counts 3 of its iceberg and 2 behind it before the group order).
    """
    instruments = (33, 34, 35)
    env = await setup(dut, "fok group", instruments=instruments)
    s = env.stream
    group = 9
    await env.run([s.event(EV_PORT_UP, port=port, cfg=group | action << 8)
                   for port, action in ((0, 0), (1, 1), (2, 2), (3, 0))])

    def layout(instrument):
        return [
            s.new(4, instrument, SELL, 200, 3),
            s.new(5, instrument, SELL, 200, 10, orig=2),
            s.new(4, instrument, SELL, 200, 5),
            s.new(5, instrument, SELL, 201, 6),
            s.new(4, instrument, SELL, 202, 9, orig=3),
            s.new(5, instrument, SELL, 202, 2),
            s.new(3, instrument, SELL, 202, 4),
            s.new(4, instrument, SELL, 202, 7),
        ]

    for port, instrument, exact in ((0, 33, 42), (1, 34, 29), (2, 35, 29)):
        await env.run([s.event(CMD_SET_LIMITS, instrument=instrument, arg=3 << 32)])
        await env.run(layout(instrument))
        _, outs = await env.run([s.new(port, instrument, BUY, 202, exact + 1, tif=TIF_FOK)])
        assert [kind for _, kind, _ in outs][-1] == OC_CANCELLED, f"port {port}: not killed"
        env.dut._log.info("action %d: pass over %d orders, 2 of them icebergs, accept to kill %d "
                          "cycles", port, 8 if port == 0 else 7, outs[-1][0] - outs[-2][0])
        _, outs = await env.run([s.new(port, instrument, BUY, 202, exact, tif=TIF_FOK)])
        fills = sum(1 for _, kind, _ in outs if kind == OC_FILL)
        assert fills and outs[-1][1] == OC_FILL, f"port {port}: exact quantity not filled"
        # A limit short of the last level
        await env.run([s.new(port, instrument, BUY, 201, 1, tif=TIF_FOK)])
        await env.run([s.mass(p) for p in (3, 4, 5)])

    # The group order first in its level ends the pass at once, or is passed over
    await env.run([s.new(3, 33, SELL, 210, 4), s.new(5, 33, SELL, 210, 6, orig=1),
                   s.new(3, 34, SELL, 210, 4), s.new(5, 34, SELL, 210, 6, orig=1)])
    await env.run([s.new(0, 33, BUY, 210, 6, tif=TIF_FOK), s.new(0, 33, BUY, 210, 1, tif=TIF_FOK),
                   s.new(1, 34, BUY, 210, 1, tif=TIF_FOK), s.new(2, 34, BUY, 210, 1, tif=TIF_FOK)],
                  out_prob=0.6)
    await env.run([s.mass(p) for p in (3, 4, 5)])

    # A level of icebergs, each visit a main and an extension read
    await env.run([s.new(5, 35, SELL, 220, 6, orig=2) for _ in range(6)])
    _, outs = await env.run([s.new(0, 35, BUY, 220, 37, tif=TIF_FOK)])
    cycles = outs[-1][0] - outs[-2][0]
    env.dut._log.info("pass over 6 icebergs, accept to kill %d cycles", cycles)
    assert cycles <= 16 + 6 * 6, f"pass over 6 icebergs took {cycles} cycles"
    await env.run([s.mass(5)])
    env.assert_clean()


@cocotb.test()
async def test_replace(dut):
    env = await setup(dut, "replace", instruments=(17,))
    s = env.stream
    e = s.event
    a = s.new(0, 17, BUY, 100, 10)
    b = s.new(1, 17, BUY, 100, 5)
    c = s.new(2, 17, BUY, 99, 4)
    lone = s.new(2, 17, BUY, 95, 4)
    await env.run([a, b, c, lone, s.new(3, 17, SELL, 110, 6), s.new(3, 17, SELL, 111, 6)])
    a2 = s.replace(0, a.msg.clordid, 17, BUY, 100, 7)
    a3 = s.replace(0, a2.msg.clordid, 17, BUY, 100, 6, clordid=a2.msg.clordid)
    b2 = s.replace(1, b.msg.clordid, 17, BUY, 100, 9)
    a4 = s.replace(0, a3.msg.clordid, 17, BUY, 110, 8)
    c2 = s.replace(2, c.msg.clordid, 17, BUY, 111, 3)
    await env.run([
        a2,                                                   # keeps its place, new ID
        a3,                                                   # keeps its place, same ID
        b2,                                                   # more quantity, to the tail
        a4,                                                   # crosses, fills, rests at 110
        c2,                                                   # fills in full
        s.replace(2, lone.msg.clordid, 17, BUY, 95, 4),       # same quantity, alone at 95
        s.replace(2, lone.msg.clordid, 17, BUY, 96, 1),       # moves to a new level
        s.cancel(0, a.msg.clordid),                           # the old ID is gone
        s.replace(0, a.msg.clordid, 17, BUY, 100, 1),         # unknown
        s.replace(2, c.msg.clordid, 17, BUY, 100, 1),         # ended by its fill
        s.replace(1, b2.msg.clordid, 18, BUY, 100, 1),        # other instrument
        s.replace(1, b2.msg.clordid, 17, SELL, 100, 1),       # other side
        s.replace(1, b2.msg.clordid, 17, BUY, 100, 5, clordid=a4.msg.clordid),
        s.replace(1, b2.msg.clordid, 17, BUY, 100, 5, clordid=lone.msg.clordid),
        s.replace(1, b2.msg.clordid, 17, BUY, 600, 5),        # window
        e(CMD_SET_TICK, instrument=17, arg=1),
        s.replace(1, b2.msg.clordid, 17, BUY, 101, 5),        # tick
        s.replace(1, 4242, 17, BUY, 101, 5),                  # tick comes after unknown
        e(CMD_INSTR_STATE, instrument=17, arg=STATE_HALT),
        s.replace(1, 4242, 17, BUY, 100, 5),                  # state comes first
        s.replace(1, b2.msg.clordid, 17, BUY, 100, 5),
        e(CMD_INSTR_STATE, instrument=17, arg=STATE_RESUME),
        s.cancel(0, a4.msg.clordid),
        s.cancel(1, b2.msg.clordid),
    ], out_prob=0.7)
    # In pre-open a replace rests without matching
    await env.run([
        e(CMD_INSTR_STATE, instrument=17, arg=STATE_HALT),
        e(CMD_INSTR_STATE, instrument=17, arg=STATE_CLOSE),
        e(CMD_INSTR_STATE, instrument=17, arg=STATE_PREOPEN),
        s.new(4, 17, BUY, 104, 2, clordid=70),
        s.replace(4, 70, 17, BUY, 112, 2, clordid=71),
        s.replace(4, 71, 17, BUY, 112, 1, clordid=72),
        s.cancel(4, 72),
    ])
    env.assert_clean()


@cocotb.test()
async def test_iceberg_rest(dut):
    env = await setup(dut, "iceberg", instruments=(24, 25))
    s = env.stream
    e = s.event
    first = s.new(1, 24, BUY, 100, 20, orig=5)
    whole = s.new(2, 24, BUY, 100, 4, orig=10)
    await env.run([
        e(CMD_SET_LIMITS, instrument=24, arg=3 << 32),
        first,                                   # shows 5 of 20
        s.new(2, 24, BUY, 100, 3),
        whole,                                   # display above quantity, still two handles
        s.new(3, 24, BUY, 100, 6),
        s.new(3, 24, SELL, 105, 16, orig=2),
        s.new(1, 24, SELL, 106, 9, orig=0x80001),
        s.new(1, 25, BUY, 50, 7, orig=1),
    ])
    await env.run([
        s.cancel(1, first.msg.clordid),          # head of its level
        s.cancel(2, whole.msg.clordid),          # between two plain orders
        s.new(4, 24, BUY, 100, 30, orig=7),      # tail
        s.mass(1),                               # both records of every iceberg of session 1
        s.new(1, 24, BUY, 99, 8, orig=3),
        s.event(CMD_KILL_SESSION, port=1, mass_cancel=1, cancel_reason=RSN_SESSION_KILL),
        s.event(CMD_UNKILL_SESSION, port=1),
        s.mass(4),
        s.mass(3),
        s.mass(2),
    ])
    # With one handle left an iceberg cannot rest, a plain order still can
    caps = env.model
    if caps.store_cap <= 64:
        reqs = []
        while caps.free_count() - len(reqs) > 1:
            reqs.append(s.new(len(reqs) % 8, 25, SELL, 200 + len(reqs) % 4, 1))
        await env.run(reqs)
        await env.run([s.new(5, 25, BUY, 60, 9, orig=3), s.new(5, 25, BUY, 60, 9),
                       s.new(6, 25, BUY, 60, 9, orig=3)])
    env.assert_clean()


@cocotb.test()
async def test_iceberg_replace(dut):
    env = await setup(dut, "iceberg replace", instruments=tuple(range(64)))
    s = env.stream
    e = s.event
    caps = env.model
    limits = [e(CMD_SET_LIMITS, instrument=i, arg=3 << 32) for i in (50, 51, 52, 53)]

    # In place: hidden only, displayed unchanged at the new quantity, displayed smaller
    a = s.new(1, 50, BUY, 100, 20, orig=5)
    b = s.new(2, 50, BUY, 100, 4)
    c = s.new(3, 50, BUY, 100, 9, orig=6)
    a2 = s.replace(1, a.msg.clordid, 50, BUY, 100, 12)
    a3 = s.replace(1, a2.msg.clordid, 50, BUY, 100, 5, clordid=a2.msg.clordid)
    a4 = s.replace(1, a3.msg.clordid, 50, BUY, 100, 3)
    c2 = s.replace(3, c.msg.clordid, 50, BUY, 100, 8)
    await env.run(limits + [a, b, c, a2, a3, a4, c2, s.cancel(3, c2.msg.clordid)])

    # More quantity, a new price and the peak, which is reckoned without truncation
    d = s.new(4, 50, BUY, 101, 10, orig=4)
    d2 = s.replace(4, d.msg.clordid, 50, BUY, 101, 30)
    d3 = s.replace(4, d2.msg.clordid, 50, BUY, 102, 30)
    big = s.new(5, 53, SELL, 300, 0xFFFFFFF0, orig=0x20000000)
    odd = s.new(6, 53, SELL, 301, 0x10, orig=0x1FFFFFFF)
    big2 = s.replace(5, big.msg.clordid, 53, SELL, 300, 0xFFFFFFFF)
    await env.run([
        d, s.new(5, 50, BUY, 101, 2), d2,
        s.replace(4, d2.msg.clordid, 50, BUY, 101, 33),           # above 4 << 3
        d3,
        big, odd,
        big2,                                                      # more, to the tail
        s.replace(5, big2.msg.clordid, 53, SELL, 300, 0xFFFFFFFE, clordid=big2.msg.clordid),
        s.replace(6, odd.msg.clordid, 53, SELL, 301, 0xFFFFFFFF),  # above 0xFFFFFFF8
        s.replace(6, odd.msg.clordid, 53, SELL, 302, 0xFFFFFFF8, clordid=odd.msg.clordid),
        s.replace(6, odd.msg.clordid, 53, SELL, 302, 0xFFFFFFF9, clordid=odd.msg.clordid),
        s.replace(6, odd.msg.clordid, 53, SELL, 303, 0x30000000, clordid=odd.msg.clordid),
        s.replace(6, odd.msg.clordid, 53, SELL, 303, 0x1FFFFFFE, clordid=odd.msg.clordid),
        s.cancel(4, d3.msg.clordid),
        s.cancel(1, a4.msg.clordid),
    ], out_prob=0.7)

    # Crossing: fills and rests again with its own display, fills the whole side, fills in full
    e1 = s.new(7, 51, BUY, 105, 20, orig=6)
    e2 = s.replace(7, e1.msg.clordid, 51, BUY, 110, 20)
    f1 = s.new(0, 52, BUY, 100, 10, orig=4)
    f2 = s.replace(0, f1.msg.clordid, 52, BUY, 115, 9)
    g1 = s.new(0, 52, SELL, 140, 12, orig=2)
    g2 = s.replace(0, g1.msg.clordid, 52, SELL, 100, 4)
    await env.run([
        s.new(1, 51, SELL, 110, 3), s.new(2, 51, SELL, 109, 4), e1, e2,
        s.new(1, 52, SELL, 111, 2), s.new(2, 52, SELL, 112, 3), f1, f2,
        g1, g2,
        s.new(3, 52, BUY, 100, 1),                                 # takes a freed handle
        s.new(3, 52, BUY, 100, 1),
        s.cancel(7, e2.msg.clordid),
        s.cancel(0, f2.msg.clordid),
    ])

    # Rest fails on the level total, and its two handles go back
    h1 = s.new(4, 53, BUY, 200, 10, orig=4)
    await env.run([
        s.new(3, 53, BUY, 210, 0xFFFFFFF0),
        h1,
        s.replace(4, h1.msg.clordid, 53, BUY, 210, 0x20),
        s.new(3, 53, BUY, 205, 1, orig=1),
    ])

    # Rest fails on a full map, in place or after moving, where the stand-in map refuses an ID
    if "BOOK_MAP_REFUSED" in os.environ:
        refused = int(os.environ["BOOK_MAP_REFUSED"], 0)
        k1 = s.new(5, 53, BUY, 190, 10, orig=3)
        k2 = s.new(5, 53, BUY, 191, 10, orig=3)
        plain = s.new(5, 53, BUY, 190, 6)
        await env.run([
            k1, k2, plain,
            s.replace(5, k1.msg.clordid, 53, BUY, 190, 8, clordid=refused),
            s.replace(5, k2.msg.clordid, 53, BUY, 192, 8, clordid=refused + 1),
            s.replace(5, plain.msg.clordid, 53, BUY, 190, 4, clordid=refused + 2),
            s.new(3, 53, BUY, 205, 1, orig=1),
        ])

    # Rest fails on a full level directory
    m1 = s.new(6, 53, BUY, 180, 10, orig=3)
    await env.run([s.new(6, 53, BUY, 180, 1), m1])
    await env.run([s.new(index % 8, index % 50, BUY, 20 + index // 50, 1)
                   for index in range(caps.level_cap - len(caps.levels))])
    await env.run([s.replace(6, m1.msg.clordid, 53, BUY, 181, 10),
                   s.new(3, 53, BUY, 180, 1, orig=1)])
    env.assert_clean()


@cocotb.test()
async def test_random(dut):
    instruments = (10, 11, 12, 13)
    env = await setup(dut, "random", instruments=instruments)
    s = env.stream
    rng = env.rng
    live = []
    for _ in range(int(os.environ.get("BOOK_RANDOM_ROUNDS", "6"))):
        reqs = []
        if len(env.model.orders) > env.model.store_cap // 2:
            reqs = [s.mass(port) for port in range(8)]
            live = []
        for _ in range(250):
            roll = rng.random()
            instrument = rng.choice(instruments)
            if roll < 0.62:
                side = rng.choice((BUY, SELL))
                price = 250 + rng.randint(-5, 5)
                req = s.new(rng.randrange(8), instrument, side, price, rng.randint(1, 12))
                live.append((req.port, req.msg.clordid))
            elif roll < 0.85 and live:
                port, clordid = live.pop(rng.randrange(len(live)))
                req = s.cancel(port, clordid if rng.random() < 0.9 else clordid + 1)
            elif roll < 0.88:
                req = s.mass(rng.randrange(8),
                             instrument=instrument if rng.random() < 0.5 else None,
                             side=rng.choice((BUY, SELL)) if rng.random() < 0.5 else None)
            elif roll < 0.91:
                req = s.event(CMD_INSTR_STATE, instrument=instrument,
                              arg=rng.choice((STATE_HALT, STATE_RESUME, STATE_RESUME,
                                              STATE_OPEN, STATE_OPEN, STATE_PREOPEN,
                                              STATE_CLOSE)))
            elif roll < 0.93:
                req = s.event(CMD_SET_BANDS, instrument=instrument,
                              arg=rng.choice((0, 20, 4 << 32, 0)))
            elif roll < 0.95:
                req = s.event(rng.choice((EV_PORT_DOWN, CMD_KILL_SESSION)),
                              port=rng.randrange(8), mass_cancel=1,
                              cancel_reason=RSN_DISCONNECT)
            else:
                req = s.new(rng.randrange(8), instrument, BUY, 250, 1,
                            verdict=RSN_THROTTLED)
            reqs.append(req)
        await env.run(reqs, in_prob=0.7, out_prob=0.6)
    env.assert_clean()
    dut._log.info("random: %d requests, %d fills", s.gseq, env.model.fills)


@cocotb.test()
async def test_throughput(dut):
    env = await setup(dut, "speed", instruments=(20, 21, 22, 23))
    s = env.stream
    clear = [s.mass(port) for port in range(8)]

    # Resting limit orders on alternating instruments and sides
    reqs = [s.new(i % 8, 20 + i % 2, i % 2, 100 + 100 * (i % 2) + i // 2 % 2, 5)
            for i in range(16)]
    accepted, _ = await env.run(reqs)
    rest = [b - a for a, b in zip(accepted, accepted[1:])]
    await env.run(clear)
    clear = [s.mass(port) for port in range(8)]

    # One fill each, back to back on one instrument
    await env.run([s.new(1, 20, BUY, 150, 3) for _ in range(12)])
    accepted, _ = await env.run([s.new(2, 20, SELL, 150, 3) for _ in range(12)])
    one_fill = [b - a for a, b in zip(accepted, accepted[1:])]
    await env.run(clear)

    # Sweep: six levels of four orders
    await env.run([s.new(p % 8, 22, SELL, 300 + p // 4, 2) for p in range(24)])
    sweep = s.new(0, 22, BUY, 400, 48)
    accepted, outs = await env.run([sweep])
    env.assert_clean()

    # The model says which level each fill took
    fills = [cycle for cycle, kind, _ in outs if kind == OC_FILL]
    assert len(fills) == 24, f"{len(fills)} fills in the sweep"
    same, move = [], []
    for index in range(1, len(fills)):
        (move if index % 4 == 0 else same).append(fills[index] - fills[index - 1])
    dut._log.info("cycles per resting limit order: %s", summary(rest))
    dut._log.info("cycles per limit order with one fill (one instrument): %s",
                  summary(one_fill))
    dut._log.info("cycles between fills in one level: %s", summary(same))
    dut._log.info("cycles between fills across a level move: %s", summary(move))
    dut._log.info("cycles from request accept to first fill outcome: %d",
                  fills[0] - accepted[0])


@cocotb.test()
async def test_kill_instrument(dut):
    env = await setup(dut, "kill", instruments=(29, 30))
    s = env.stream
    e = s.event
    reqs = []
    for port, (side, price, qty) in enumerate([(BUY, 100, 3), (BUY, 101, 4), (BUY, 100, 5),
                                                (SELL, 110, 6), (SELL, 108, 7), (SELL, 110, 8),
                                                (BUY, 99, 2), (SELL, 108, 1)]):
        reqs.append(s.new(port, 29, side, price, qty))
    reqs += [s.new(1, 29, BUY, 101, 12, orig=4), s.new(2, 30, BUY, 101, 3),
             s.new(3, 29, SELL, 109, 9, orig=2)]
    await env.run(reqs)
    await env.run([
        e(CMD_KILL_INSTR, instrument=29),
        s.new(0, 29, BUY, 100, 1),                 # halted
        e(CMD_KILL_INSTR, instrument=29),          # empty and halted already
        e(CMD_INSTR_STATE, instrument=29, arg=STATE_RESUME),
        s.new(0, 29, BUY, 100, 1),
        e(EV_JOURNAL_STALL),
        e(CMD_KILL_INSTR, instrument=30),          # taken under the global halt
        e(CMD_INSTR_STATE, instrument=30, arg=STATE_RESUME),
        e(CMD_RESUME_ALL),
        e(CMD_INSTR_STATE, instrument=30, arg=STATE_RESUME),
        s.mass(2),
    ], out_prob=0.6)
    env.assert_clean()


@cocotb.test()
async def test_interruption_ticks(dut):
    env = await setup(dut, "ticks", instruments=(26, 27))
    s = env.stream
    e = s.event
    market = dict(ord_type=ORD_MARKET)
    await env.run([
        e(CMD_SET_REF_PRICE, instrument=26, arg=500),
        e(CMD_SET_BANDS, instrument=26, arg=5 << 32),
        e(CMD_SET_LIMITS, instrument=26, arg=2 << 40),
        s.new(1, 26, SELL, 504, 2),
        s.new(1, 26, SELL, 508, 2),
        s.new(2, 26, BUY, 510, 10, tif=TIF_IOC),   # 504 fills, 508 breaches
        s.new(3, 26, BUY, 507, 1),                 # rests in the interruption
        s.new(3, 26, BUY, 0, 1, **market),         # call phase
        e(EV_TICK),                                # first of two
        e(EV_TICK),                                # ends it
        s.new(1, 26, SELL, 512, 3),
        s.new(2, 26, BUY, 515, 5, clordid=300),    # 508 fills, 512 breaches, rests
        s.cancel(2, 300),
        e(CMD_INSTR_STATE, instrument=26, arg=STATE_HALT),
        e(EV_TICK),                                # no count while halted
        e(EV_TICK),
        e(CMD_INSTR_STATE, instrument=26, arg=STATE_RESUME),
        e(EV_TICK),
        e(EV_TICK),
    ])
    # Snapshots in turn from instrument 0, one per tick
    await env.run([s.new(4, 27, side, price, 3 + price % 5)
                   for side, prices in ((BUY, (90, 91, 92)), (SELL, (95, 96)))
                   for price in prices])
    await env.run([e(EV_TICK, arg=2) for _ in range(30)])
    await env.run([e(EV_TICK, arg=2) for _ in range(4)], out_prob=0.7)
    await env.run([e(EV_TICK, arg=0x1209)])
    await env.run([e(EV_TICK), e(CMD_KILL_INSTR, instrument=28)])
    env.assert_clean()


@cocotb.test()
async def test_random_types(dut):
    instruments = (40, 41)
    env = await setup(dut, "random types", instruments=instruments)
    s = env.stream
    rng = env.rng
    live = []
    for _ in range(int(os.environ.get("BOOK_RANDOM_ROUNDS", "4"))):
        reqs = []
        for _ in range(200):
            roll = rng.random()
            instrument = rng.choice(instruments)
            side = rng.choice((BUY, SELL))
            price = 250 + rng.randint(-4, 4)
            port = rng.randrange(8)
            if roll < 0.45:
                req = s.new(port, instrument, side, price, rng.randint(1, 9),
                            post_only=int(rng.random() < 0.1))
                live.append((port, req.msg.clordid, instrument, side))
            elif roll < 0.55:
                extra = rng.choice((dict(ord_type=ORD_MARKET), dict(tif=TIF_IOC),
                                    dict(ord_type=ORD_MARKET, tif=TIF_IOC)))
                req = s.new(port, instrument, side, price, rng.randint(1, 9), **extra)
            elif roll < 0.7 and live:
                port, clordid, instrument, side = live.pop(rng.randrange(len(live)))
                req = s.replace(port, clordid, instrument, side, price, rng.randint(1, 9))
                live.append((port, req.msg.clordid, instrument, side))
            elif roll < 0.75:
                req = s.replace(port, 77777, instrument, side, price, 3)
            elif roll < 0.9 and live:
                port, clordid, _, _ = live.pop(rng.randrange(len(live)))
                req = s.cancel(port, clordid)
            elif roll < 0.95:
                req = s.event(EV_TICK)
            else:
                req = s.mass(port)
            reqs.append(req)
        await env.run(reqs, in_prob=0.8, out_prob=0.5)
    env.assert_clean()


def same_bucket(session, clordid, other_session, start):
    """A client order ID of other_session whose table-0 map bucket is that of (session, clordid)."""
    bucket = map_hash(0, session << 32 | clordid)[0]
    candidate = start
    while map_hash(0, other_session << 32 | candidate)[0] != bucket:
        candidate += 1
    return candidate


@cocotb.test()
async def test_overlap_hazards(dut):
    a, b, c = 33, 34, 35
    env = await setup(dut, "overlap", instruments=(a, b, c))
    s = env.stream

    def pairs():
        reqs = []
        # Cancel of the order just rested, on its own and behind an order on another instrument
        first = s.new(0, a, BUY, 100, 5)
        reqs += [first, s.cancel(0, first.msg.clordid)]
        second = s.new(0, a, BUY, 101, 5)
        reqs += [second, s.new(1, b, SELL, 300, 1), s.cancel(0, second.msg.clordid)]

        # Two orders creating the same new level, back to back and with another order between
        reqs += [s.new(1, a, SELL, 120, 3), s.new(2, a, SELL, 120, 4)]
        reqs += [s.new(1, b, SELL, 120, 3), s.new(3, c, BUY, 50, 1), s.new(2, b, SELL, 120, 4)]

        # A fill that empties a level, then an order resting at that price on either side
        reqs += [s.new(3, a, BUY, 120, 7), s.new(4, a, SELL, 120, 2), s.new(5, a, BUY, 120, 2),
                 s.new(5, a, BUY, 120, 3)]

        # The handles freed by a fill, taken by the next order on another instrument and on the
        # same one
        reqs += [s.new(6, b, BUY, 120, 7), s.new(7, c, SELL, 60, 5)]
        reqs += [s.new(0, a, SELL, 130, 1), s.new(1, a, BUY, 130, 1), s.new(2, a, SELL, 131, 1)]

        # The key of the order ahead: still resting, never rested, and just filled
        rests = s.new(3, b, BUY, 90, 2)
        reqs += [rests, s.new(3, c, SELL, 70, 1, clordid=rests.msg.clordid)]
        ioc = s.new(3, a, SELL, 400, 1, tif=TIF_IOC)
        reqs += [ioc, s.new(3, c, SELL, 71, 1, clordid=ioc.msg.clordid)]
        filled = s.new(4, a, SELL, 140, 2)
        reqs += [filled, s.new(5, b, BUY, 80, 1), s.new(6, a, BUY, 140, 2),
                 s.new(4, b, SELL, 200, 1, clordid=filled.msg.clordid)]
        gone = s.new(4, c, SELL, 141, 2)
        reqs += [gone, s.new(6, c, BUY, 141, 2),
                 s.new(4, b, SELL, 201, 1, clordid=gone.msg.clordid)]

        # Two keys on one map bucket, one behind the other
        s.clordid += 1
        key = s.clordid
        other = same_bucket(4, key, 5, key + 1)
        s.clordid = other
        reqs += [s.new(4, a, BUY, 95, 1, clordid=key), s.new(5, b, SELL, 300, 1, clordid=other),
                 s.new(4, c, BUY, 40, 1, clordid=other), s.new(5, a, BUY, 94, 1, clordid=key)]

        # A mass cancel, then orders of the session whose ownership words it cleared
        reqs += [s.new(7, a, BUY, 99, 1), s.new(7, b, BUY, 99, 1), s.mass(7),
                 s.new(7, a, BUY, 99, 2), s.new(7, b, SELL, 99, 1), s.mass(7, instrument=a),
                 s.new(7, a, SELL, 130, 1)]

        # Market and IOC orders behind resting ones
        reqs += [s.new(0, b, SELL, 120, 2), s.new(1, b, BUY, 0, 3, ord_type=ORD_MARKET),
                 s.new(2, c, BUY, 100, 9, tif=TIF_IOC), s.new(2, a, SELL, 90, 9, tif=TIF_IOC)]
        return reqs

    await env.run(pairs())
    await env.run([s.mass(port) for port in range(8)])
    await env.run(pairs(), out_prob=0.5)
    env.assert_clean()


@cocotb.test()
async def test_random_one_side(dut):
    instrument = 36
    env = await setup(dut, "one side", instruments=(instrument,))
    s = env.stream
    rng = env.rng
    live = []
    for _ in range(int(os.environ.get("BOOK_RANDOM_ROUNDS", "4"))):
        reqs = []
        for _ in range(250):
            roll = rng.random()
            port = rng.randrange(8)
            price = 250 + rng.randint(-3, 3)
            if roll < 0.6:
                req = s.new(port, instrument, BUY, price, rng.randint(1, 6))
                live.append((port, req.msg.clordid))
            elif roll < 0.7:
                # Sells that take out the best levels
                req = s.new(port, instrument, SELL, price - 2, rng.randint(1, 12),
                            tif=rng.choice((TIF_IOC, 0)))
                live.append((port, req.msg.clordid))
            elif roll < 0.88 and live:
                port, clordid = live.pop(rng.randrange(len(live)))
                req = s.cancel(port, clordid)
            elif roll < 0.93 and live:
                port, clordid = live[rng.randrange(len(live))]
                req = s.new(port, instrument, BUY, price, 1, clordid=clordid)
            elif roll < 0.97 and live:
                port, clordid = live.pop(rng.randrange(len(live)))
                req = s.replace(port, clordid, instrument, BUY, price, rng.randint(1, 6))
                live.append((port, req.msg.clordid))
            else:
                req = s.mass(port)
            reqs.append(req)
        await env.run(reqs, in_prob=1.0, out_prob=rng.choice((1.0, 0.6)))
    env.assert_clean()


async def count_front_events(dut, counts):
    """Counts the writes of the order ahead that the front stage acted on."""
    front = dut.u_match.u_front
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if int(front.state_q.value) != 0 and int(front.own_hit.value):
            applied = int(front.own_drop.value)
            key = "own remove" if applied else "own find again"
            counts[key] = counts.get(key, 0) + 1
        if int(front.watching.value) and int(front.other_hit.value):
            counts["cache again"] = counts.get("cache again", 0) + 1
        if int(front.last_hit.value):
            counts["last price"] = counts.get("last price", 0) + 1
        if int(front.vi_hit.value):
            counts["interruption"] = counts.get("interruption", 0) + 1


@cocotb.test()
async def test_front_hazards(dut):
    a, b = 44, 45
    banded = (46, 47, 48)
    env = await setup(dut, "front hazards", instruments=(a, b) + banded)
    s = env.stream
    e = s.event
    counts = {}
    watch = cocotb.start_soon(count_front_events(dut, counts))

    def rounds(c):
        reqs = []
        # The sweep ahead removes the level of our own key
        reqs += [s.new(0, a, SELL, 120, 1), s.new(1, a, BUY, 120, 1), s.new(2, a, SELL, 120, 2)]

        # The rest ahead creates the level of our own key after its sweep
        reqs += [s.new(3, a, SELL, 111, 1), s.new(4, a, BUY, 111, 3), s.new(5, a, BUY, 111, 1)]

        # The rest ahead creates the best level of the other side: a post-only order now crosses
        # it, and a plain one fills against it
        reqs += [s.new(6, a, BUY, 105, 1), s.new(7, a, SELL, 105, 1, post_only=1),
                 s.new(0, a, SELL, 105, 1)]

        # The sweep ahead removes the best level of the other side
        reqs += [s.new(1, b, SELL, 130, 1), s.new(2, b, SELL, 132, 1), s.new(3, b, BUY, 130, 1),
                 s.new(4, b, BUY, 131, 1, post_only=1)]

        # The fill ahead moves the band reference from 300 to 304, so 307 is inside the band
        reqs += [e(CMD_SET_REF_PRICE, instrument=c, arg=300),
                 e(CMD_SET_BANDS, instrument=c, arg=5 << 32),
                 s.new(5, c, SELL, 304, 1), s.new(5, c, SELL, 307, 1), s.new(5, c, SELL, 311, 1),
                 s.new(5, c, SELL, 313, 1),
                 s.new(6, c, BUY, 304, 1), s.new(7, c, BUY, 309, 1, tif=TIF_IOC)]

        # The sweep ahead breaches the band at 313, and the orders behind it meet the interruption
        reqs += [s.new(6, c, BUY, 315, 2, tif=TIF_IOC), s.new(7, c, BUY, 0, 1, ord_type=ORD_MARKET),
                 s.new(0, c, BUY, 308, 1), e(EV_TICK)]
        reqs += [s.mass(port) for port in range(8)]
        return reqs

    await env.run(rounds(banded[0]))
    await env.run(rounds(banded[1]), out_prob=0.5)
    await env.run(rounds(banded[2]), out_prob=0.8, in_prob=0.9)
    watch.kill()
    env.assert_clean()
    dut._log.info("front stage events: %s", counts)
    missing = {"own remove", "own find again", "cache again", "last price",
               "interruption"} - set(counts)
    assert not missing, f"not exercised: {sorted(missing)}"


@cocotb.test()
async def test_last_fill_marks(dut):
    """The sweep marks the last fill of a sweep that leaves a remainder from its own registers: with the reason
    of the remainder cancel that folds into it (market IOC, limit IOC at its limit), or to send at once (limit
    day whose remainder rests, and orders filled whole). Every fill is checked against what follows it."""
    from book_env import FILL_END_FOLD, FILL_END_SEND
    from book_model import RSN_IOC_REMAINDER, RSN_MARKET_REMAINDER
    env = await setup(dut, "last-fill", instruments=(7,))
    s = env.stream
    bids = lambda: [s.new(1 + level % 3, 7, BUY, 31 - level, 2) for level in range(8)]
    want = []
    await env.run(bids())
    await env.run([s.new(5, 7, SELL, 0, 20, ord_type=ORD_MARKET, tif=TIF_IOC)])
    want.append((FILL_END_FOLD, RSN_MARKET_REMAINDER))
    await env.run(bids())
    await env.run([s.new(5, 7, SELL, 24, 20)])
    want.append((FILL_END_SEND, 0))
    await env.run([s.new(4, 7, BUY, 24, 4)])
    want.append((FILL_END_SEND, 0))
    await env.run(bids())
    await env.run([s.new(5, 7, SELL, 28, 20, tif=TIF_IOC)])
    want.append((FILL_END_FOLD, RSN_IOC_REMAINDER))
    await env.run([s.new(5, 7, SELL, 26, 3)])
    want.append((FILL_END_SEND, 0))
    got = [(end, reason) for _, end, reason in env.last_fills]
    assert got == want, f"last fills marked {got}, expected {want}"
    dut._log.info("fills marked open, send, fold: %s", env.fill_ends)
    env.assert_clean()


@cocotb.test()
async def test_wide_instrument_fields(dut):
    """Instrument fields above 63 are repeated whole: the session stage's rejects of a new order, a cancel and
    a filtered mass cancel, the mass-cancel-done of a mass cancel without the filter (with its client order ID
    and side), and the reject of an instrument command. A session event's mass-cancel-done has them zero."""
    from book_env import OrderMsg, Req
    from book_model import MSG_MASS_CANCEL
    env = await setup(dut, "wide-instrument", instruments=(3,))
    s = env.stream

    def mass(port, instrument, side, clordid, instr_filter, verdict=0):
        msg = OrderMsg(MSG_MASS_CANCEL, instrument, side, 0, 0, clordid, mc_instr_filter=instr_filter)
        return Req(s._next(), port, msg=msg, verdict=verdict)

    await env.run([
        s.new(1, 64, BUY, 100, 1, verdict=RSN_BAD_FIELD),
        s.new(1, 200, SELL, 100, 1, verdict=RSN_BAD_FIELD),
        s.cancel(1, 5, instrument=64, verdict=RSN_BAD_FIELD),
        mass(1, 200, 0, 0x51, 1, verdict=RSN_BAD_FIELD),
        s.new(2, 3, BUY, 100, 4),
        s.new(2, 3, SELL, 120, 4),
        mass(2, 200, 1, 0x52, 0),
        s.event(CMD_INSTR_STATE, instrument=255, arg=STATE_HALT),
        s.event(CMD_INSTR_STATE, instrument=64, arg=STATE_OPEN),
        s.new(3, 3, BUY, 100, 4),
        s.event(EV_PORT_DOWN, port=3, mass_cancel=1, cancel_reason=RSN_DISCONNECT),
    ])
    env.assert_clean()

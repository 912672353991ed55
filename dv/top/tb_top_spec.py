"""Top-level tests of the interface specification's cycle bounds, the journal stall hold and a leaving port."""

import pyuvm
from cocotb.triggers import RisingEdge

from model.codes import Ev, Md, Msg, Rsn, Rtype, Side
from model.layouts import JournalRecord, OrderMsg, SessionCfg
from tb_book import ACCEPT, BookTest, cancelled, md_messages
from tb_env import REG_DROP_COUNT, REG_RELEASED, REG_STALL_BOUND, REG_STATUS, REG_TICK_INTERVAL
from tb_top import wait_sent

BUY, SELL = Side.BUY, Side.SELL
QUIET = 10 ** 9


def journal_inputs(env):
    """Input records of the journal as (frame index, item), with the frames for their cycles."""
    frames = env.jnl.frames
    inputs = []
    for index, frame in enumerate(frames):
        record = JournalRecord.from_beats(frame.beats)
        if record.is_input:
            inputs.append((index, record.item))
    return frames, inputs


def hold_after(env, match):
    """Holds behind the items that match picks: cycles from the first beat of the item's input record to the first
    beat of the next one, and whether the next item was stamped before the first record left."""
    frames, inputs = journal_inputs(env)
    holds = []
    for position, (index, item) in enumerate(inputs):
        if not match(item) or position + 1 == len(inputs):
            continue
        after_index, after = inputs[position + 1]
        waiting = env.time.edge_of_time(after.timestamp) <= frames[index].first
        holds.append((frames[after_index].first - frames[index].first, waiting, item, after))
    return holds


@pyuvm.test()
class FokPassTimeTest(BookTest):
    """A killed FOK holds the sequence for at most 16 cycles plus 4 a level, or with an STP group 4 an order and 2
    more an iceberg, measured on the journal port against a limit IOC that does not cross."""

    PORTS = (1,)
    CONFIGS = {2: SessionCfg(stp_group=7, stp_action=0)}
    INSTRUMENTS = (1, 2)
    LEVELS = 40
    ORDERS = 24
    ICEBERG_EVERY = 4
    REPEATS = 3

    async def scenario(self, env):
        await env.cycles(200)

        # Plain levels of one lot every 8 ticks on instrument 1, so the pass crosses six leaf words, and one level
        # of orders and icebergs on instrument 2
        env.gateways[1].gap = (0, 1)
        for index in range(self.LEVELS):
            self.order(env, 1, SELL, 160 + 8 * index, 1, 1)
        self.icebergs = 0
        self.level_total = 0
        for index in range(self.ORDERS):
            if index % self.ICEBERG_EVERY == 1:
                self.order(env, 1, SELL, 201, 3, 2, display=1)
                self.icebergs += 1
                self.level_total += 3
            else:
                self.order(env, 1, SELL, 201, 1, 2)
                self.level_total += 1
        await self.settle(env, (1,), cycles=400)

        # Each aggressor is measured as the only live port, so no watermark holds its next message back
        await env.leave(1)
        await env.cycles(100)
        await self.measure(env, 0, 1, self.LEVELS + 1)
        await env.leave(0)
        await env.cycles(100)
        await self.measure(env, 2, 2, self.level_total + 1)

    async def measure(self, env, port, instr, quantity):
        await env.join(port)
        await env.cycles(100)
        gateway = env.gateways[port]
        gateway.gap = (0, 0)
        for _ in range(self.REPEATS):
            ids = self.fok(env, port, BUY, 480, quantity, instr)
            self.expect(port, ids, [ACCEPT, cancelled(Rsn.FOK_KILL)], [], note="FOK over the whole side")
            self.order(env, port, BUY, 100, 1, instr)
            await self.settle(env, (port,), cycles=300)
            ids = self.ioc(env, port, BUY, 150, quantity, instr)
            self.expect(port, ids, [ACCEPT, cancelled(Rsn.IOC_REMAINDER)], [], note="IOC short of the asks")
            self.order(env, port, BUY, 100, 1, instr)
            await self.settle(env, (port,), cycles=300)
        gateway.gap = (0, 4)

    def check(self, env):
        def picked(tif, instr):
            return lambda item: (not item.is_event and item.message().tif == tif
                                 and item.message().instrument == instr and item.message().msg_type == Msg.NEW_ORDER)

        cases = (("plain levels", 1, 16 + 4 * self.LEVELS),
                 ("one level with an STP group", 2, 16 + 4 * self.ORDERS + 2 * self.icebergs))
        for name, instr, bound in cases:
            fok = hold_after(env, picked(2, instr))
            ioc = hold_after(env, picked(1, instr))
            self.errors.expect(len(fok) == len(ioc) == self.REPEATS,
                               f"{name}: {len(fok)} FOK and {len(ioc)} IOC holds measured, {self.REPEATS} wanted")
            if not fok or not ioc:
                continue
            self.errors.expect(all(waiting for _, waiting, _, _ in fok + ioc),
                               f"{name}: a message behind an FOK or IOC was not waiting when its record left")
            longest = max(cycles for cycles, _, _, _ in fok)
            base = min(cycles for cycles, _, _, _ in ioc)
            env.log.info("FOK pass, %s: FOK holds %s, IOC holds %s, bound %d over the IOC", name,
                         [c for c, _, _, _ in fok], [c for c, _, _, _ in ioc], bound)
            self.errors.expect(longest - base <= bound,
                               f"{name}: the FOK holds the sequence {longest} cycles against {base} for an IOC "
                               f"that does not cross, {longest - base} more, bound {bound}")


@pyuvm.test()
class SnapshotTimeTest(BookTest):
    """A snapshot of depth d on a book deeper than d holds the sequence at most 8 d cycles longer than one of an
    empty book, and its messages leave within 8 d + 24 cycles."""

    PORTS = (0, 1)
    INSTRUMENTS = (0, 2)
    SNAPSHOT_DEPTH = 32
    LEVELS = 40
    INTERVAL = 1024
    STREAM = 400

    async def scenario(self, env):
        await env.cycles(200)
        env.gateways[1].gap = (0, 1)
        for index in range(self.LEVELS):
            self.order(env, 1, BUY, 199 - index, 1 + index % 3, 0)
            self.order(env, 1, SELL, 201 + index, 1 + index % 4, 0)
        await self.settle(env, (1,), cycles=400)
        await env.leave(1)
        await env.cycles(100)

        # A stream of cheap rejects keeps a message waiting behind every tick
        gateway = env.gateways[0]
        gateway.gap = (3, 3)
        for _ in range(self.STREAM):
            self.order(env, 0, BUY, 700, 1, 2)
        await env.cycles(40)
        env.tick_interval = self.INTERVAL
        await env.host.write64(REG_TICK_INTERVAL, self.INTERVAL)
        await wait_sent(env, (0,))
        await env.host.write64(REG_TICK_INTERVAL, 0)
        await self.settle(env, (0,), cycles=600)

    def check(self, env):
        depth = self.SNAPSHOT_DEPTH
        md = md_messages(env)
        frames = env.md.frames
        begins = [i for i, m in enumerate(md) if m.mtype == Md.SNAP_BEGIN]
        ends = [i for i, m in enumerate(md) if m.mtype == Md.SNAP_END]
        holds = hold_after(env, lambda item: item.is_event and item.message().code == Ev.TICK)
        self.errors.expect(len(begins) == len(ends) and len(begins) - 1 <= len(holds) <= len(begins)
                           and len(holds) >= 4, f"{len(holds)} ticks with a message behind them, {len(begins)} "
                                                f"snapshot begins and {len(ends)} ends, at least 4 wanted")

        # A tick late in the run may find the stream over, and is left out
        deep = []
        empty = []
        for (cycles, waiting, _, _), begin, end in zip(holds, begins, ends):
            instrument = md[begin].instrument
            levels = md[end].quantity
            span = frames[end].last - frames[begin].first
            if instrument == 0:
                self.errors.expect(waiting, "no message was waiting behind the tick of the deep snapshot")
                self.errors.expect(levels == 2 * depth, f"deep snapshot sent {levels} levels, {2 * depth} wanted")
                self.errors.expect(span <= 8 * depth + 24,
                                   f"deep snapshot messages took {span} cycles on the port, bound {8 * depth + 24}")
                deep.append(cycles)
            elif levels == 0 and waiting:
                empty.append(cycles)
        env.log.info("snapshot holds: deep %s, empty %s", deep, empty)
        self.errors.expect(deep and empty, f"holds measured: deep {deep}, empty {empty}")
        if deep and empty:
            self.errors.expect(max(deep) - min(empty) <= 8 * depth,
                               f"a snapshot of depth {depth} holds the sequence {max(deep)} cycles against "
                               f"{min(empty)} for an empty book, {max(deep) - min(empty)} more, bound {8 * depth}")


@pyuvm.test()
class MarketDataStallTest(BookTest):
    """A market data port held past STALL_BOUND stops the release of port messages, while the journal still
    flows, until the outputs drain. Messages sequenced after the stall meet the global halt."""

    PORTS = (0, 1)
    INSTRUMENTS = (1,)
    STALLS = True
    BOUND = 40
    HOLD = 400

    async def scenario(self, env):
        dut = env.dut
        await env.cycles(200)
        await env.host.write(REG_STALL_BOUND, self.BOUND)

        # Rejects outside the window need no market data, so only the stall can stop them
        env.gateways[0].gap = (6, 6)
        for _ in range(160):
            self.order(env, 0, BUY, 600, 1, 1)
        await env.cycles(150)

        # One level message held on the port
        env.md.sink.pause = True
        self.order(env, 1, BUY, 190, 2, 1)
        for _ in range(600):
            await RisingEdge(dut.clk_i)
            if int(dut.md_tvalid_o.value):
                break
        else:
            raise AssertionError("the level message of the resting order never reached the market data port")
        for _ in range(100):
            if await env.host.read(REG_STATUS) & 2:
                break
            await env.cycles(8)
        else:
            raise AssertionError("STATUS.journal_stall not set with the market data port held")
        self.released_at_stall = await env.host.read64(REG_RELEASED)
        await env.cycles(self.HOLD)
        self.released_late = await env.host.read64(REG_RELEASED)
        self.late_edge = env.time.edge
        env.md.sink.pause = False
        await self.settle(env, (0,), cycles=300)

        await env.host.write(REG_STALL_BOUND, 0)
        await self.command(env, Ev.CMD_RESUME_ALL)
        await env.cycles(100)
        ids = self.order(env, 0, BUY, 191, 1, 1)
        self.expect(0, ids, [ACCEPT], [], note="after resume-all")
        await self.settle(env, (0,))

    def check(self, env):
        frames, inputs = journal_inputs(env)
        items = [item for _, item in inputs]
        first, last = self.released_at_stall, self.released_late
        during = [item for item in items if first < item.gseq <= last and not item.is_event]
        self.errors.expect(not during, f"{len(during)} port messages released while the market data port was "
                                       f"held past the bound (gseq {[i.gseq for i in during][:8]})")

        # The stream was still waiting when the hold ended, so the stop was the stall's doing
        waiting = [item for item in items if item.gseq > last and not item.is_event and item.port == 0
                   and env.time.edge_of_time(item.timestamp) < self.late_edge]
        self.errors.expect(len(waiting) >= 4, f"only {len(waiting)} messages of port 0 were waiting at the end of "
                                              f"the hold")
        stalls = [item for item in items if item.is_event and item.message().code == Ev.JOURNAL_STALL]
        self.errors.expect(len(stalls) == 1, f"{len(stalls)} journal-stall events, one wanted")
        reasons = [g.of(Rtype.REJECTED)[0].reason for g in self.groups
                   if not g.item.is_event and g.port == 0 and g.msg.price == 600 and g.of(Rtype.REJECTED)]
        self.errors.expect(Rsn.WINDOW in reasons and Rsn.INSTR_STATE in reasons,
                           f"stream rejects {sorted(set(reasons))}, WINDOW before the stall and INSTR_STATE after "
                           f"it wanted")


@pyuvm.test()
class LeavingPortTest(BookTest):
    """A leaving port's buffered messages are still released in order before its port-down, and a message stamped
    after the port-down is dropped from its buffer and counted."""

    PORTS = (0, 1)
    INSTRUMENTS = (1,)
    HELD = 5

    async def scenario(self, env):
        await env.cycles(200)

        # Port 0 goes quiet, so its watermark holds back everything of port 1
        blocker = env.gateways[0]
        blocker.heartbeat_every = QUIET
        await env.cycles(200)
        before = await env.host.read64(REG_RELEASED)
        self.held_ids = [self.order(env, 1, BUY, 180 + index, 1, 1) for index in range(self.HELD)]
        await wait_sent(env, (1,))
        await env.cycles(100)
        blocked = await env.host.read64(REG_RELEASED)
        if blocked != before:
            raise AssertionError(f"{blocked - before} items released while port 0 was quiet")

        # A message stamped well after the port-down, taken just before the disable write
        gateway = env.gateways[1]
        self.future_id = 9000
        future = OrderMsg(msg_type=Msg.NEW_ORDER, instrument=1, side=BUY, price=170, quantity=1,
                          clordid=self.future_id, session_seq=gateway.next_seq, timestamp=env.time.now + 20000)
        taken = len(gateway.taken)
        gateway.post_frame(future.to_bytes())
        while len(gateway.taken) == taken:
            await RisingEdge(env.dut.clk_i)
        await env.leave(1)
        await env.cycles(100)
        still = await env.host.read64(REG_RELEASED)
        if still != before:
            raise AssertionError(f"{still - before} items released before port 0 spoke again")

        blocker.heartbeat_every = 40
        await self.settle(env, (0,), cycles=400)
        self.drops = await env.host.read(REG_DROP_COUNT + 4)
        for clordid in self.held_ids:
            self.expect(1, clordid, [ACCEPT], [], note="buffered when the port left")

    def check(self, env):
        _, inputs = journal_inputs(env)
        items = [item for _, item in inputs]
        downs = [item.gseq for item in items if item.is_event and item.message().code == Ev.PORT_DOWN
                 and item.message().session == 1]
        released = [(item.gseq, item.message().clordid) for item in items if not item.is_event and item.port == 1]
        self.errors.expect(len(downs) == 1, f"{len(downs)} port-down events of port 1")
        ahead = [clordid for gseq, clordid in released if downs and gseq < downs[0]]
        self.errors.expect(ahead == self.held_ids, f"port 1 released {ahead} ahead of its port-down, "
                                                   f"{self.held_ids} wanted")
        self.errors.expect(all(clordid != self.future_id for _, clordid in released),
                           "the message stamped after the port-down was released")
        self.errors.expect(self.drops == 1, f"DROP_COUNT[1] reads {self.drops}, the flushed message makes 1")


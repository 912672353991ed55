"""ame_ingress against a frame-level model of the drop rules and the buffer."""

from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import ame_tb

DEPTH = 64
MASK64 = (1 << 64) - 1
FULL_KEEP = 0xFF

PORT_DOWN, PORT_JOINING, PORT_LIVE, PORT_LEAVING, PORT_DEAD = range(5)
MSG_NEW_ORDER, MSG_CANCEL, MSG_REPLACE, MSG_MASS_CANCEL, MSG_HEARTBEAT = 1, 2, 3, 4, 5


class Frame:
    """One frame as sent on the stream: beats of (data, keep, last)."""

    def __init__(self, beats, kind="good"):
        self.beats = beats
        self.kind = kind
        self.first_time = None

    @property
    def timestamp(self):
        return self.beats[0][0]

    @property
    def msg_type(self):
        return (self.beats[1][0] >> 32) & 0xFF if len(self.beats) > 1 else None

    def message(self):
        value = 0
        for index, (data, _, _) in enumerate(self.beats[:4]):
            value |= data << (64 * index)
        return value


def make_frame(rng, timestamp, msg_type=MSG_NEW_ORDER, length=4, bad_keep_beat=None,
               kind="good"):
    beats = []
    for index in range(length):
        if index == 0:
            data = timestamp & MASK64
        elif index == 1:
            data = (rng.getrandbits(24) << 40) | (msg_type << 32) | rng.getrandbits(32)
        else:
            data = rng.getrandbits(64)
        keep = FULL_KEEP
        if index == bad_keep_beat:
            keep = rng.choice([0x00, 0x7F, 0xFE, 0x0F])
        beats.append([data, keep, index == length - 1])
    return Frame(beats, kind)


class Model:
    """Drop rules of one port, applied when a frame completes."""

    def __init__(self):
        self.watermark = 0
        self.join_ts = 0
        self.future_bound = 0
        self.buffer = deque()
        self.drops = 0

    def judge(self, frame, state_ok):
        ts = frame.timestamp
        framing = len(frame.beats) == 4 and all(
            last == (index == 3) for index, (_, _, last) in enumerate(frame.beats))
        keep = all(k == FULL_KEEP for _, k, _ in frame.beats)
        msg_type = frame.msg_type
        known = msg_type is not None and 1 <= msg_type <= 5
        ok = framing and keep and known and state_ok
        ok = ok and ts >= self.watermark and ts > self.join_ts
        if self.future_bound and frame.first_time + self.future_bound <= MASK64:
            ok = ok and ts <= frame.first_time + self.future_bound
        if not ok:
            self.drops += 1
            return "drop"
        self.watermark = ts
        if msg_type == MSG_HEARTBEAT:
            return "heartbeat"
        self.buffer.append(frame.message())
        return "buffered"


class Harness:
    """Drives one cycle per falling edge and checks pops as they happen.

    Outputs read at a falling edge come from flops, so they hold for the
    handshake at the next rising edge, where the inputs driven now are taken.
    """

    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = ame_tb.rng(salt)
        self.model = Model()
        self.time = 1000
        self.time_step = 3
        self.frames = deque()
        self.current = None
        self.beat = 0
        self.driving = False
        self.drop_pulses = 0
        self.popped = 0
        self.pop_wait = 0
        self.pop_enabled = True
        self.pop_rate = 0.5
        self.valid_rate = 0.8
        self.min_pop_spacing = 3
        self.state = PORT_LIVE
        self.state_ok_during = True
        self.flush_next = False

    def drive_idle(self):
        dut = self.dut
        dut.init_done_i.value = 1
        dut.time_i.value = self.time
        dut.future_bound_i.value = 0
        dut.s_tvalid_i.value = 0
        dut.s_tdata_i.value = 0
        dut.s_tkeep_i.value = 0
        dut.s_tlast_i.value = 0
        dut.port_state_i.value = self.state
        dut.join_ts_i.value = 0
        dut.flush_i.value = 0
        dut.pop_i.value = 0

    async def start(self):
        self.drive_idle()
        await ame_tb.start(self.dut)

    def set_state(self, state, join_ts=None):
        self.state = state
        self.dut.port_state_i.value = state
        if join_ts is not None:
            self.model.join_ts = join_ts
            self.dut.join_ts_i.value = join_ts
            if state == PORT_JOINING:
                self.model.watermark = join_ts

    def set_future_bound(self, bound):
        self.model.future_bound = bound
        self.dut.future_bound_i.value = bound

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if int(dut.drop_o.value):
            self.drop_pulses += 1
        ready = int(dut.s_tready_o.value)
        head_valid = int(dut.head_valid_o.value)
        head = int(dut.head_o.value) if head_valid else None

        self.time += self.time_step
        dut.time_i.value = self.time

        # Flush
        flushing = self.flush_next
        self.flush_next = False
        dut.flush_i.value = int(flushing)
        if flushing:
            self.model.drops += len(self.model.buffer)
            self.model.buffer.clear()

        # Pop, at least min_pop_spacing cycles apart
        popping = (self.pop_enabled and head_valid and not flushing and self.pop_wait == 0
                   and self.rng.random() < self.pop_rate)
        dut.pop_i.value = int(popping)
        if self.pop_wait:
            self.pop_wait -= 1
        if popping:
            self.pop_wait = self.min_pop_spacing - 1
            assert self.model.buffer, f"popped {head:#x} with nothing buffered in the model"
            expected = self.model.buffer.popleft()
            assert head == expected, f"head {head:#066x} expected {expected:#066x}"
            self.popped += 1

        # Stream: a driven beat stays until taken
        if self.current is not None and self.beat > 0 and self.state not in (
                PORT_JOINING, PORT_LIVE):
            self.state_ok_during = False
        if not self.driving:
            if self.current is None and self.frames:
                self.current = self.frames.popleft()
                self.beat = 0
            if self.current is not None and self.rng.random() < self.valid_rate:
                data, keep, last = self.current.beats[self.beat]
                dut.s_tdata_i.value = data
                dut.s_tkeep_i.value = keep
                dut.s_tlast_i.value = int(last)
                self.driving = True
        dut.s_tvalid_i.value = int(self.driving)
        if self.driving and ready:
            if self.beat == 0:
                self.current.first_time = self.time
                self.state_ok_during = self.state in (PORT_JOINING, PORT_LIVE)
            elif self.state not in (PORT_JOINING, PORT_LIVE):
                self.state_ok_during = False
            self.driving = False
            self.beat += 1
            if self.beat == len(self.current.beats):
                state_ok = self.state_ok_during and self.state in (PORT_JOINING, PORT_LIVE)
                self.model.judge(self.current, state_ok)
                self.current = None
                self.beat = 0

    async def run_until_idle(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if self.current is None and not self.frames:
                break
        for _ in range(12):
            await self.step()

    async def drain(self, limit=2000):
        self.pop_enabled = True
        self.pop_rate = 1.0
        for _ in range(limit):
            await self.step()
            if not self.model.buffer and self.current is None and not self.frames:
                break
        for _ in range(8):
            await self.step()

    def check(self):
        assert not self.model.buffer, f"{len(self.model.buffer)} messages never came out"
        assert not int(self.dut.head_valid_o.value), "head left after the model drained"
        assert self.drop_pulses == self.model.drops, (
            f"drop pulses {self.drop_pulses}, model drops {self.model.drops}")
        assert int(self.dut.watermark_o.value) == self.model.watermark, (
            f"watermark {int(self.dut.watermark_o.value)} model {self.model.watermark}")


def random_frames(harness, count, future_bound=0):
    rng = harness.rng
    frames = []
    ts = harness.time + 50
    for _ in range(count):
        roll = rng.random()
        step = rng.choice([0, 0, 1, 2, 5, 17])
        ts += step
        if roll < 0.45:
            frames.append(make_frame(rng, ts, rng.choice([1, 2, 3, 4])))
        elif roll < 0.55:
            frames.append(make_frame(rng, ts, MSG_HEARTBEAT, kind="heartbeat"))
        elif roll < 0.60:
            frames.append(make_frame(rng, ts, length=rng.choice([1, 2, 3]), kind="short"))
        elif roll < 0.65:
            frames.append(make_frame(rng, ts, length=rng.choice([5, 6, 9]), kind="long"))
        elif roll < 0.70:
            frames.append(make_frame(rng, ts, bad_keep_beat=rng.randrange(4), kind="keep"))
        elif roll < 0.75:
            frames.append(make_frame(rng, ts, rng.choice([0, 6, 7, 0x10, 0xFF]), kind="type"))
        elif roll < 0.82:
            frames.append(make_frame(rng, max(0, ts - rng.randint(1, 40)), kind="regress"))
        elif roll < 0.87:
            frames.append(make_frame(rng, rng.randint(0, harness.model.join_ts), kind="stale"))
        elif roll < 0.93 and future_bound:
            frames.append(make_frame(rng, ts + future_bound + rng.randint(100, 400), kind="future"))
        else:
            frames.append(make_frame(rng, ts, MSG_NEW_ORDER))
    return frames


@cocotb.test()
async def mixed_traffic(dut):
    """Framing, tkeep, type, regression, stale, future and heartbeats."""
    h = Harness(dut, "mixed")
    await h.start()
    h.set_state(PORT_LIVE, join_ts=500)
    h.set_future_bound(300)
    h.time_step = 1
    h.frames.extend(random_frames(h, 600, future_bound=300))
    await h.run_until_idle()
    await h.drain()
    h.check()
    assert h.model.drops > 50 and h.popped > 100, (h.model.drops, h.popped)


@cocotb.test()
async def future_bound_edges(dut):
    """Exactly at the bound passes, one above drops, bound zero turns it off."""
    h = Harness(dut, "future")
    await h.start()
    h.set_state(PORT_LIVE, join_ts=0)
    h.valid_rate = 1.0
    h.time_step = 0
    h.set_future_bound(100)
    base = h.time
    frames = [
        make_frame(h.rng, base + 100),
        make_frame(h.rng, base + 101, kind="future"),
        make_frame(h.rng, base + 100, MSG_HEARTBEAT),
        make_frame(h.rng, base + 100),
    ]
    h.frames.extend(frames)
    await h.run_until_idle()
    h.set_future_bound(0)
    h.frames.append(make_frame(h.rng, base + 10**12))
    await h.run_until_idle()
    await h.drain()
    h.check()
    assert h.model.drops == 1 and h.popped == 3


@cocotb.test()
async def credit_and_backpressure(dut):
    """With no pops exactly 64 messages are taken, then tready stays low."""
    h = Harness(dut, "credit")
    await h.start()
    h.set_state(PORT_LIVE, join_ts=0)
    h.pop_enabled = False
    h.valid_rate = 1.0
    ts = h.time
    h.frames.extend(make_frame(h.rng, ts + i) for i in range(70))
    for _ in range(600):
        await h.step()
    assert len(h.model.buffer) == DEPTH, f"model took {len(h.model.buffer)}"
    assert h.current is not None and h.beat == 0, "a message after the 64th was started"
    assert int(dut.s_tready_o.value) == 0

    # One pop frees one whole slot
    h.pop_enabled = True
    h.pop_rate = 1.0
    await h.step()
    h.pop_enabled = False
    for _ in range(40):
        await h.step()
    assert h.popped == 1 and len(h.model.buffer) == DEPTH
    await h.drain(limit=5000)
    h.check()
    assert h.model.drops == 0


@cocotb.test()
async def heartbeat_only(dut):
    """Heartbeats move the watermark and never reach the buffer."""
    h = Harness(dut, "heartbeat")
    await h.start()
    h.set_state(PORT_LIVE, join_ts=0)
    ts = h.time
    for i in range(20):
        h.frames.append(make_frame(h.rng, ts + 7 * i, MSG_HEARTBEAT))
    await h.run_until_idle()
    assert not int(dut.head_valid_o.value)
    assert int(dut.watermark_o.value) == ts + 7 * 19
    h.check()


@cocotb.test()
async def flush_counts_buffered(dut):
    """A flush drops every stored message, one drop pulse each."""
    h = Harness(dut, "flush")
    await h.start()
    h.set_state(PORT_LIVE, join_ts=0)
    h.pop_enabled = False
    h.valid_rate = 1.0
    ts = h.time
    h.frames.extend(make_frame(h.rng, ts + i) for i in range(30))
    await h.run_until_idle()
    assert len(h.model.buffer) == 30
    h.flush_next = True
    for _ in range(50):
        await h.step()
    assert not int(dut.head_valid_o.value)

    # Traffic after the flush goes through
    h.pop_enabled = True
    h.frames.extend(make_frame(h.rng, ts + 100 + i) for i in range(10))
    await h.run_until_idle()
    await h.drain()
    h.check()
    assert h.model.drops == 30 and h.popped == 10


@cocotb.test()
async def port_states(dut):
    """tready follows the port state, and a message cut by a state change drops."""
    h = Harness(dut, "states")
    await h.start()
    for state in (PORT_DOWN, PORT_LEAVING, PORT_DEAD):
        h.set_state(state)
        for _ in range(3):
            await h.step()
        assert int(dut.s_tready_o.value) == 0, f"tready high in state {state}"

    # Joining sets the watermark to the join time and drops stale stamps
    h.set_state(PORT_JOINING, join_ts=h.time + 40)
    h.valid_rate = 1.0
    join = h.time + 40
    h.frames.extend([make_frame(h.rng, join, kind="stale"), make_frame(h.rng, join + 1)])
    await h.run_until_idle()
    assert int(dut.watermark_o.value) == join + 1

    # Leave in the middle of a message
    h.set_state(PORT_LIVE)
    h.frames.append(make_frame(h.rng, join + 5))
    while h.beat < 2:
        await h.step()
    h.set_state(PORT_LEAVING)
    for _ in range(20):
        await h.step()
    assert h.current is None, "message in progress was not completed"
    h.set_state(PORT_LIVE)
    h.frames.append(make_frame(h.rng, join + 6))
    await h.run_until_idle()
    await h.drain()
    h.check()
    assert h.model.drops == 2 and h.popped == 2


@cocotb.test()
async def init_done_gates_ready(dut):
    """tready stays low until init_done."""
    h = Harness(dut, "init")
    h.drive_idle()
    dut.init_done_i.value = 0
    await ame_tb.start(dut)
    for _ in range(10):
        await FallingEdge(dut.clk_i)
        assert int(dut.s_tready_o.value) == 0
    dut.init_done_i.value = 1
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    assert int(dut.s_tready_o.value) == 1


@cocotb.test()
async def reset_mid_message(dut):
    """Reset cuts a message, and a message right after reset is taken whole."""
    h = Harness(dut, "reset")
    await h.start()
    h.set_state(PORT_LIVE, join_ts=0)
    h.valid_rate = 1.0
    h.frames.extend(make_frame(h.rng, h.time + i) for i in range(3))
    await h.run_until_idle()
    h.frames.append(make_frame(h.rng, h.time + 10))
    while h.beat < 2:
        await h.step()

    # Reset with the stream still driven
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    assert int(dut.s_tready_o.value) == 0
    assert int(dut.head_valid_o.value) == 0
    h.model = Model()
    h.drop_pulses = 0
    h.popped = 0
    h.frames.clear()

    # First beat of a new message waits on the stream as reset ends
    frame = make_frame(h.rng, h.time + 20)
    data, keep, last = frame.beats[0]
    dut.s_tvalid_i.value = 1
    dut.s_tdata_i.value = data
    dut.s_tkeep_i.value = keep
    dut.s_tlast_i.value = int(last)
    dut.pop_i.value = 0
    dut.rst_ni.value = 1
    h.current = frame
    h.beat = 0
    h.driving = True
    await h.run_until_idle()
    await h.drain()
    h.check()
    assert h.popped == 1 and h.model.drops == 0


@cocotb.test()
async def refill_at_full_rate(dut):
    """Back-to-back messages and pops three cycles apart keep the head filled."""
    h = Harness(dut, "refill")
    await h.start()
    h.set_state(PORT_LIVE, join_ts=0)
    h.valid_rate = 1.0
    h.pop_rate = 1.0
    ts = h.time
    h.frames.extend(make_frame(h.rng, ts + i // 3) for i in range(400))
    h.pop_enabled = False
    for _ in range(200):
        await h.step()
    assert len(h.model.buffer) > 40
    h.pop_enabled = True
    await h.run_until_idle()
    await h.drain()
    h.check()
    assert h.popped == 400 and h.model.drops == 0

"""ame_sequencer with eight modelled ingress ports, checked against seq_reference."""

from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import ame_tb
import seq_reference

NUM_PORTS = 8
MASK64 = (1 << 64) - 1
MASK256 = (1 << 256) - 1

PORT_DOWN, PORT_JOINING, PORT_LIVE, PORT_LEAVING, PORT_DEAD = range(5)
EV_TICK, EV_PORT_UP, EV_PORT_DOWN, EV_PORT_DEAD, EV_SLOW_CONSUMER, EV_JOURNAL_STALL = range(1, 7)
CMD_INSTR_STATE, CMD_KILL_SESSION = 0x10, 0x17
CONNECTIONS = 64


class Released:
    def __init__(self, value):
        self.payload = value & MASK256
        self.port = (value >> 256) & 7
        self.is_event = (value >> 259) & 1
        self.gseq = value >> 260
        self.timestamp = self.payload & MASK64
        self.code = (self.payload >> 64) & 0xFF
        self.session = (self.payload >> 72) & 0xFF
        self.instrument = (self.payload >> 80) & 0xFF
        self.arg = (self.payload >> 128) & MASK64
        self.tag = (self.payload >> 128) & 0xFFFFFFFF

    def __repr__(self):
        kind = f"event {self.code:#x}" if self.is_event else f"port {self.port}"
        return f"<gseq {self.gseq} {kind} ts {self.timestamp}>"


class PortModel:
    """An ingress port as the sequencer sees it.

    Arrivals move stream items into the buffer and the watermark together, a
    pop shows the next head in the following cycle, and a flush empties it.
    """

    def __init__(self, index):
        self.index = index
        self.stream = deque()
        self.buffer = deque()
        self.watermark = 0
        self.flushed = 0
        self.dropped = 0
        self.state = PORT_DOWN
        self.join_ts = 0
        self.rate = 0.5
        self.lead = 0
        self.auto_heartbeat = False

    def arrive(self, now, rng):
        if self.state not in (PORT_JOINING, PORT_LIVE):
            return
        if self.auto_heartbeat and not self.stream:
            ts = now - 3
            if ts > self.join_ts and ts >= self.watermark:
                self.watermark = ts
            return
        if not self.stream:
            return
        ts, kind, tag = self.stream[0]
        if now + self.lead < ts or rng.random() >= self.rate:
            return
        self.stream.popleft()
        if ts <= self.join_ts or ts < self.watermark:
            self.dropped += 1
            return
        self.watermark = ts
        if kind == "data":
            self.buffer.append((ts, tag))


def order_message(ts, tag):
    # tag goes in clordid (beat 2 [31:0]), a data message type in beat 1
    return (ts & MASK64) | (1 << 96) | (tag << 128)


class Harness:
    def __init__(self, dut, salt):
        self.dut = dut
        self.rng = ame_tb.rng(salt)
        self.ports = [PortModel(p) for p in range(NUM_PORTS)]
        self.time = 10_000
        self.time_steps = (1, 2, 3)
        self.released = []
        self.out_ready_rate = 1.0
        self.hold = 0
        self.init_done = 1
        self.enable_write = None
        self.commands = deque()
        self.command_driven = None
        self.commands_taken = []
        self.command_times = []
        self.write_times = []
        self.slow_pulse = 0
        self.slow_connection = {}
        self.stall_pulse = 0
        self.cycles = 0
        self.tick_interval = 0
        self.silence_bound = 0
        self.time_log = []
        self.enabled_log = []
        self.before_drive = None

    def drive_defaults(self):
        dut = self.dut
        dut.init_done_i.value = self.init_done
        dut.time_i.value = self.time
        dut.silence_bound_i.value = 0
        dut.tick_interval_i.value = 0
        dut.port_enable_write_i.value = 0
        dut.port_enable_data_i.value = 0
        dut.cmd_valid_i.value = 0
        dut.cmd_i.value = 0
        dut.journal_stall_i.value = 0
        dut.hold_i.value = 0
        dut.out_ready_i.value = 1
        for p in range(NUM_PORTS):
            dut.head_valid_i[p].value = 0
            dut.head_i[p].value = 0
            dut.watermark_i[p].value = 0
            dut.session_cfg_i[p].value = 0x1000 + p
            dut.slow_consumer_i[p].value = 0
            dut.connection_i[p].value = 0

    async def start(self):
        self.drive_defaults()
        await ame_tb.start(self.dut)

    def write_enable(self, mask):
        self.enable_write = mask

    async def cycle(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if self.before_drive is not None:
            self.before_drive()
        self.cycles += 1
        self.time += self.rng.choice(self.time_steps)
        self.time_log.append(self.time)
        dut.time_i.value = self.time
        dut.init_done_i.value = self.init_done
        dut.hold_i.value = self.hold
        dut.tick_interval_i.value = self.tick_interval
        dut.silence_bound_i.value = self.silence_bound
        dut.out_ready_i.value = int(self.rng.random() < self.out_ready_rate)

        if self.enable_write is not None:
            dut.port_enable_write_i.value = 1
            dut.port_enable_data_i.value = self.enable_write
            self.write_times.append(self.time)
            self.enable_write = None
        else:
            dut.port_enable_write_i.value = 0

        slow = self.slow_pulse
        self.slow_pulse = 0
        for p in range(NUM_PORTS):
            dut.slow_consumer_i[p].value = (slow >> p) & 1
            dut.connection_i[p].value = self.connection(p) if (slow >> p) & 1 else 0
        dut.journal_stall_i.value = self.stall_pulse
        self.stall_pulse = 0

        if self.command_driven is None and self.commands:
            self.command_driven = self.commands.popleft()
            self.command_times.append([self.time, None])
        if self.command_driven is not None:
            code, session, instrument, arg = self.command_driven
            dut.cmd_valid_i.value = 1
            dut.cmd_i.value = (code << 80) | (session << 72) | (instrument << 64) | arg
        else:
            dut.cmd_valid_i.value = 0

        # Ingress side
        for port in self.ports:
            port.arrive(self.time, self.rng)
            head_valid = bool(port.buffer)
            dut.head_valid_i[port.index].value = int(head_valid)
            if head_valid:
                ts, tag = port.buffer[0]
                dut.head_i[port.index].value = order_message(ts, tag)
            dut.watermark_i[port.index].value = port.watermark

        await ReadOnly()

        # Outputs that act at the coming edge
        self.enabled_log.append(int(dut.port_enabled_o.value))
        if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
            self.released.append(Released(int(dut.out_o.value)))
        if self.command_driven is not None and int(dut.cmd_ready_o.value):
            self.commands_taken.append(self.command_driven)
            self.command_times[-1][1] = self.time
            self.command_driven = None
        for port in self.ports:
            p = port.index
            if int(dut.pop_o[p].value):
                assert port.buffer, f"pop of empty port {p}"
                port.buffer.popleft()
            if int(dut.flush_o[p].value):
                port.flushed += len(port.buffer)
                port.buffer.clear()
            state = int(dut.port_state_o[p].value)
            if state == PORT_JOINING and port.state != PORT_JOINING:
                port.join_ts = int(dut.join_ts_o[p].value)
                port.watermark = port.join_ts
            port.state = state

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            await self.cycle()
            if condition():
                return
        raise AssertionError(f"timed out waiting for {what}")

    async def enable_all(self, mask=0xFF):
        """Enable ports, which heartbeat until every port-up event is out."""
        for port in self.ports:
            port.auto_heartbeat = True
        self.write_enable(mask)
        await self.run_until(
            lambda: all(self.ports[p].state == PORT_LIVE for p in range(NUM_PORTS)
                        if (mask >> p) & 1), 400, "ports live")
        await self.run(10)
        for port in self.ports:
            port.auto_heartbeat = False

    def check_common(self):
        """gseq runs from 1 without gaps and released stamps never go back."""
        previous_ts = 0
        for index, item in enumerate(self.released):
            assert item.gseq == index + 1, f"gseq {item.gseq} at position {index}"
            assert item.timestamp >= previous_ts, f"{item} after stamp {previous_ts}"
            previous_ts = item.timestamp

    def connection(self, port):
        """The connection a slow-consumer request names: the one given by the test, else that of the latest
        port-up released, as from an egress queue that has seen every report."""
        if port in self.slow_connection:
            return self.slow_connection[port] % CONNECTIONS
        return len([e for e in self.events(EV_PORT_UP) if e.session == port]) % CONNECTIONS

    def port_releases(self):
        return [(r.port, r.tag) for r in self.released if not r.is_event]

    def events(self, code=None):
        return [r for r in self.released if r.is_event and (code is None or r.code == code)]


def make_streams(rng, start, span, heartbeat_only=(), grain=10, data_rate=0.7):
    """Random per-port streams with many equal stamps across ports."""
    streams = []
    tag = 1
    for p in range(NUM_PORTS):
        stream = []
        ts = start
        for _ in range(rng.randint(10, 40)):
            ts += grain * rng.choice([0, 0, 1, 1, 2, 3])
            if ts > start + span:
                break
            if p in heartbeat_only or rng.random() > data_rate:
                stream.append((ts, "hb", 0))
            else:
                stream.append((ts, "data", tag))
                tag += 1
        streams.append(stream)
    return streams


def expected_order(streams):
    data = [[(ts, tag) for ts, kind, tag in stream if kind == "data"] for stream in streams]
    return [(entry[1], entry[2]) for entry in seq_reference.merge(data)]


async def run_streams(h, streams, end_ts):
    """Load streams after a final heartbeat, run until every message is out."""
    for port, stream in zip(h.ports, streams):
        port.stream.extend(stream)
        port.stream.append((end_ts, "hb", 0))
    total = sum(1 for s in streams for e in s if e[1] == "data")
    await h.run_until(lambda: len(h.port_releases()) >= total, 60_000, "all releases")
    await h.run(50)


@cocotb.test()
async def random_order_two_timings(dut):
    """Random streams, two arrival timings, both equal to the reference merge."""
    rng = ame_tb.rng("streams")
    h = Harness(dut, "timing-a")
    await h.start()
    await h.enable_all()
    start = h.time + 200
    streams = make_streams(rng, start, 1500, heartbeat_only=(3, 6))
    for port in h.ports:
        port.rate = h.rng.choice([0.05, 0.3, 0.9])
        port.lead = h.rng.choice([0, 50, 400])
    h.out_ready_rate = 0.7
    await run_streams(h, streams, start + 5000)
    expected = expected_order(streams)
    first = h.port_releases()
    assert first == expected, f"order differs from the reference at {first_difference(first, expected)}"
    h.check_common()
    assert len(h.events(EV_PORT_UP)) == NUM_PORTS

    # Same streams, other timing, after a reset
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    h2 = Harness(dut, "timing-b")
    h2.time = h.time + 10
    h2.drive_defaults()
    dut.rst_ni.value = 1
    await h2.enable_all()
    shift = h2.time + 200 - start
    shifted = [[(ts + shift, kind, tag) for ts, kind, tag in s] for s in streams]
    for port in h2.ports:
        port.rate = h2.rng.choice([0.1, 0.5, 1.0])
        port.lead = h2.rng.choice([0, 10, 1000])
    h2.out_ready_rate = 0.4
    await run_streams(h2, shifted, start + shift + 5000)
    second = h2.port_releases()
    assert second == first, f"timings differ at {first_difference(second, first)}"
    h2.check_common()


def first_difference(got, expected):
    for index, (a, b) in enumerate(zip(got, expected)):
        if a != b:
            return f"position {index}: got {a}, expected {b}"
    return f"lengths {len(got)} and {len(expected)}"


@cocotb.test()
async def equal_stamps_rotate(dut):
    """Every port sends the same stamps, so ranks alone decide."""
    h = Harness(dut, "equal")
    await h.start()
    await h.enable_all()
    start = h.time + 100
    streams = []
    tag = 1
    for p in range(NUM_PORTS):
        stream = []
        for k in range(12):
            stream.append((start + 10 * (k // 4), "data", tag))
            tag += 1
        streams.append(stream)
    for port in h.ports:
        port.rate = 1.0
        port.lead = 10_000
    await run_streams(h, streams, start + 1000)
    assert h.port_releases() == expected_order(streams)
    h.check_common()


@cocotb.test()
async def throughput(dut):
    """With heads waiting on every port there is a release every four cycles."""
    h = Harness(dut, "rate")
    await h.start()
    await h.enable_all()
    start = h.time + 100
    streams = [[(start + k, "data", 100 * p + k) for k in range(30)] for p in range(NUM_PORTS)]
    for port, stream in zip(h.ports, streams):
        port.stream.extend(stream)
        port.stream.append((start + 10_000, "hb", 0))
        port.rate = 1.0
        port.lead = 100_000
    await h.run(80)
    h.time += 1000
    # Let every head and watermark settle, then count releases in a window
    before = len(h.released)
    await h.run(200)
    count = len(h.released) - before
    await h.run_until(lambda: len(h.port_releases()) == 240, 5000, "all releases")
    assert h.port_releases() == expected_order(streams)
    h.check_common()
    figures = ame_tb.Figures()
    figures.expect(count >= 200 // 4 - 1, f"{count} releases in 200 cycles")
    figures.check("throughput")


@cocotb.test()
async def death_releases_tied_port(dut):
    """A silent port ranked ahead blocks a tie until it dies, then the tie goes."""
    h = Harness(dut, "death")
    await h.start()
    h.silence_bound = 300
    await h.enable_all(0b11)
    t = h.time + 50
    # Port 0 (rank 0) heartbeats at t and falls silent, port 1 holds a message at t
    h.ports[0].stream.append((t, "hb", 0))
    h.ports[1].stream.extend([(t, "data", 77), (t + 250, "hb", 0)])
    for port in h.ports[:2]:
        port.rate = 1.0
        port.lead = 1000
    await h.run(40)
    assert not h.port_releases(), "released past a lower-ranked port with an equal watermark"
    await h.run_until(lambda: h.ports[0].state == PORT_DEAD, 2000, "port 0 death")
    assert h.time > t + 300
    await h.run_until(lambda: h.port_releases() == [(1, 77)], 200, "tied message")
    h.silence_bound = 0
    assert h.ports[1].state == PORT_LIVE
    # The death event waits for port 1 to pass its stamp
    h.ports[1].auto_heartbeat = True
    await h.run_until(lambda: len(h.events(EV_PORT_DEAD)) == 1, 200, "death event")
    dead = h.events(EV_PORT_DEAD)[0]
    assert dead.session == 0 and dead.timestamp > t
    h.check_common()

    # A dead port stays dead and joins again on an enable write
    await h.run(20)
    assert h.ports[0].state == PORT_DEAD
    h.ports[0].auto_heartbeat = True
    h.write_enable(0b11)
    await h.run_until(lambda: h.ports[0].state == PORT_LIVE, 400, "rejoin")
    await h.run(10)
    h.ports[0].auto_heartbeat = False
    h.ports[1].auto_heartbeat = False
    ups = h.events(EV_PORT_UP)
    assert len(ups) == 3 and ups[-1].session == 0
    assert h.ports[0].join_ts == ups[-1].timestamp
    base = max(port.watermark for port in h.ports[:2]) + 10
    h.ports[0].stream.extend([(base + 5, "data", 91), (base + 20, "hb", 0)])
    h.ports[1].stream.extend([(base + 5, "data", 92), (base + 20, "hb", 0)])
    await h.run_until(lambda: len(h.port_releases()) == 3, 2000, "after rejoin")
    # Port 0 kept rank 0 while port 1 went last with its release
    assert h.port_releases()[1:] == [(0, 91), (1, 92)]
    h.check_common()


@cocotb.test()
async def port_leave(dut):
    """A leaving port drains its buffered heads in order, then goes down."""
    h = Harness(dut, "leave")
    await h.start()
    await h.enable_all(0b111)
    t = h.time + 100
    h.ports[0].stream.extend([(t + 10 * k, "data", k + 1) for k in range(5)])
    h.ports[1].stream.extend([(t + 10 * k + 5, "data", k + 11) for k in range(5)])
    h.ports[2].stream.append((t, "hb", 0))
    for port in h.ports[:3]:
        port.rate = 1.0
        port.lead = 10_000
    await h.run(10)
    assert not h.port_releases()
    # Port 2 leaves with an empty buffer, so it no longer blocks anything
    h.write_enable(0b011)
    await h.run_until(lambda: h.ports[2].state == PORT_DOWN, 2000, "port 2 down")
    downs = h.events(EV_PORT_DOWN)
    assert len(downs) == 1 and downs[0].session == 2
    h.ports[0].stream.append((t + 1000, "hb", 0))
    h.ports[1].stream.append((t + 1000, "hb", 0))
    await h.run_until(lambda: len(h.port_releases()) == 10, 2000, "releases")
    order = [tag for _, tag in h.port_releases()]
    assert order == [1, 11, 2, 12, 3, 13, 4, 14, 5, 15]

    # Port 1 leaves with messages buffered: stamps below the leave go out, the
    # rest are flushed when the down event is released
    mark = h.ports[1].watermark
    h.ports[1].stream.extend([(mark + 10, "data", 21), (mark + 50_000, "data", 22)])
    h.ports[0].stream.extend([(mark + 100_000, "hb", 0)])
    for port in h.ports[:2]:
        port.lead = 1_000_000
    await h.run(20)
    h.time = max(h.time, mark + 100)
    await h.run(5)
    h.write_enable(0b001)
    await h.run_until(lambda: h.ports[1].state == PORT_DOWN, 3000, "port 1 down")
    assert [tag for _, tag in h.port_releases()][-1] == 21
    assert h.ports[1].flushed == 1
    h.check_common()


@cocotb.test()
async def timer_ticks(dut):
    """Ticks at every multiple, a jump gives one tick at the largest multiple."""
    h = Harness(dut, "ticks")
    await h.start()
    h.time_steps = (1,)
    await h.run(5)
    interval = 2500
    set_at = len(h.time_log)
    h.tick_interval = interval
    await h.run(30_000)
    h.time += 10 * interval + 7
    await h.run(15_000)
    h.tick_interval = 0
    await h.run(300)
    ticks = [r.timestamp for r in h.events(EV_TICK)]
    # The design sees the interval in the cycle it is set here, and counts it
    # from the time two cycles before
    expected = seq_reference.tick_stamps(interval, h.time_log[set_at - 2], h.time_log[set_at - 1:])
    assert ticks == expected[:len(ticks)], f"ticks {ticks[:8]} expected {expected[:8]}"
    assert len(expected) - len(ticks) <= 1, f"{len(ticks)} ticks, expected {len(expected)}"
    assert len(ticks) > 15
    h.check_common()


@cocotb.test()
async def ticks_interleave_with_ports(dut):
    """Ticks and messages come out in stamp order, ticks first on a tie."""
    h = Harness(dut, "tick-order")
    await h.start()
    h.time_steps = (1,)
    await h.enable_all(0b1)
    h.tick_interval = 1024
    start = (h.time // 1024 + 3) * 1024
    stream = [(start + 256 * k, "data", k + 1) for k in range(20)]
    h.ports[0].stream.extend(stream)
    h.ports[0].stream.append((start + 10_000, "hb", 0))
    h.ports[0].rate = 1.0
    h.ports[0].lead = 100_000
    await h.run_until(lambda: len(h.port_releases()) == 20, 12_000, "releases")
    items = [r for r in h.released if r.timestamp >= start]
    for a, b in zip(items, items[1:]):
        assert (a.timestamp, not a.is_event) <= (b.timestamp, not b.is_event), f"{a} before {b}"
    assert any(r.is_event and r.code == EV_TICK and r.timestamp == start for r in items)
    h.check_common()


def tick_expectation(h, segments):
    """Reference ticks for a run split into (interval, first index) segments.

    Each interval counts from the time two cycles before the cycle it is set
    in, and the one before it covers times up to there.
    """
    expected = []
    ends = [start - 1 for _, start in segments[1:]] + [len(h.time_log)]
    for (value, start), end in zip(segments, ends):
        interval = seq_reference.effective_interval(value)
        expected += seq_reference.tick_stamps(interval, h.time_log[start - 2],
                                              h.time_log[start - 1:end])
    return expected


async def set_interval_between_ticks(h, value, segments):
    """Change the interval halfway between two multiples of the current one."""
    interval = seq_reference.effective_interval(segments[-1][0])
    if interval > 100_000:
        # Too far to wait for, so time jumps there and its tick goes out first
        h.time += (2 * interval // 5 - h.time % interval) % interval
        await h.run(400)
    await h.run_until(lambda: interval // 3 < h.time % interval < interval // 2, 2 * interval,
                      "the middle of an interval")
    h.tick_interval = value
    segments.append((value, len(h.time_log)))


def check_ticks(h, expected, minimum):
    ticks = [r.timestamp for r in h.events(EV_TICK)]
    assert ticks == expected[:len(ticks)], \
        f"ticks differ at {first_difference(ticks, expected)}"
    assert len(expected) - len(ticks) <= 1, f"{len(ticks)} ticks, expected {len(expected)}"
    assert len(ticks) >= minimum, f"only {len(ticks)} ticks"
    h.check_common()
    return ticks


@cocotb.test()
async def tick_minimum_interval(dut):
    """Small intervals run at 1,024 ns, with one tick at every multiple."""
    h = Harness(dut, "tick-minimum")
    await h.start()
    h.time_steps = (2, 3)
    await h.run(5)

    # 1 ns, then 1,023 ns and exactly 1,024 ns, each changed between ticks
    segments = [(1, len(h.time_log))]
    h.tick_interval = 1
    await h.run(4000)
    for value in (1023, 1024, 600):
        await set_interval_between_ticks(h, value, segments)
        await h.run(4000)
    h.tick_interval = 0
    segments.append((0, len(h.time_log)))
    await h.run(300)

    expected = tick_expectation(h, segments)
    ticks = check_ticks(h, expected, 35)

    # At the minimum every multiple gets its own tick, across every change
    gaps = {after - before for before, after in zip(ticks, ticks[1:])}
    assert gaps == {1024}, f"tick gaps {sorted(gaps)}"


@cocotb.test()
async def tick_interval_changes(dut):
    """A small and a large interval take turns, with jumps of time at the minimum."""
    h = Harness(dut, "tick-changes")
    await h.start()
    h.time_steps = (2, 3)
    await h.run(5)

    segments = [(300, len(h.time_log))]
    h.tick_interval = 300
    await h.run(2000)

    # Jumps across one or more multiples give one tick at the largest
    for jump in (1024 + 100, 3 * 1024 + 5, 512, 7 * 1024):
        h.time += jump
        await h.run(600)

    # Just above the minimum the value is used as it is
    await set_interval_between_ticks(h, 1025, segments)
    await h.run(3000)

    # Past 32 bits, where the high half of every add and compare is used
    large = (1 << 33) + 12_345
    await set_interval_between_ticks(h, large, segments)
    await h.run(300)
    for _ in range(4):
        h.time += large - 1000
        await h.run(400)
        h.time += 1500
        await h.run(400)

    await set_interval_between_ticks(h, 1000, segments)
    await h.run(3000)
    h.tick_interval = 0
    segments.append((0, len(h.time_log)))
    await h.run(300)

    expected = tick_expectation(h, segments)
    check_ticks(h, expected, 25)
    assert sum(1 for stamp in expected if stamp % large == 0 and stamp % 1024) >= 3


@cocotb.test()
async def commands_and_requests(dut):
    """Commands, slow-consumer and journal-stall requests become events."""
    h = Harness(dut, "commands")
    await h.start()
    commands = [(CMD_INSTR_STATE + (k % 3), k % 8, k, 0x1234_0000 + k) for k in range(6)]
    h.slow_pulse = 0b1010_0000
    h.stall_pulse = 1
    await h.run(1)
    h.commands.extend(commands)
    await h.run(200)
    events = h.events()
    assert [e.code for e in events[:3]] == [EV_SLOW_CONSUMER, EV_SLOW_CONSUMER, EV_JOURNAL_STALL]
    assert [e.session for e in events[:2]] == [5, 7]
    cmds = [(e.code, e.session, e.instrument, e.arg) for e in events[3:]]
    assert cmds == h.commands_taken and len(cmds) == 6
    h.check_common()

    # Hold stops port releases only, init_done low stops everything
    await h.enable_all(0b1)
    h.hold = 1
    t = h.time + 20
    h.ports[0].stream.extend([(t, "data", 5), (t + 1000, "hb", 0)])
    h.ports[0].rate = 1.0
    h.ports[0].lead = 10_000
    h.commands.append((CMD_KILL_SESSION, 0, 0, 0))
    await h.run(300)
    assert not h.port_releases()
    assert h.events()[-1].code == CMD_KILL_SESSION
    h.init_done = 0
    h.hold = 0
    h.commands.append((CMD_KILL_SESSION, 1, 0, 0))
    count = len(h.released)
    await h.run(100)
    assert len(h.released) == count
    h.init_done = 1
    await h.run(100)
    assert h.port_releases() == [(0, 5)]
    assert h.events()[-1].code == CMD_KILL_SESSION and h.events()[-1].session == 1
    h.check_common()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during traffic, then a clean start with gseq from 1."""
    rng = ame_tb.rng("reset-streams")
    h = Harness(dut, "reset")
    await h.start()
    await h.enable_all()
    streams = make_streams(rng, h.time + 100, 800)
    for port, stream in zip(h.ports, streams):
        port.stream.extend(stream)
        port.rate = 0.5
    await h.run(150)
    assert h.released
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    h2 = Harness(dut, "reset-after")
    h2.time = h.time + 5
    h2.drive_defaults()
    dut.rst_ni.value = 1
    await h2.run(5)
    for p in range(NUM_PORTS):
        assert int(dut.port_state_o[p].value) == PORT_DOWN
    assert not int(dut.out_valid_o.value)
    await h2.enable_all()
    streams = make_streams(rng, h2.time + 100, 800)
    await run_streams(h2, streams, h2.time + 3000)
    assert h2.port_releases() == expected_order(streams)
    h2.check_common()


def enabled_states(h):
    return sum(1 << port.index for port in h.ports if port.state in (PORT_JOINING, PORT_LIVE))


@cocotb.test()
async def silence_bound_written_while_live(dut):
    """Writing the silence bound while ports heartbeat kills nobody, a silent port dies after it."""
    h = Harness(dut, "bound-write")
    await h.start()
    h.time_steps = (2, 3)
    bound = 200
    await h.enable_all(0b1111)
    for port in h.ports[:4]:
        port.auto_heartbeat = True

    # Every port is in the check pipeline at some write, because the offsets vary
    for _ in range(12):
        h.silence_bound = bound
        await h.run(h.rng.randint(20, 60))
        h.silence_bound = 0
        await h.run(h.rng.randint(1, 11))
    h.silence_bound = bound
    await h.run(100)
    states = [port.state for port in h.ports[:4]]
    assert states == [PORT_LIVE] * 4, f"states {states} after bound writes"
    assert not h.events(EV_PORT_DEAD)

    # Port 3 falls silent and dies once time passes its watermark by the bound
    h.ports[3].auto_heartbeat = False
    mark = h.ports[3].watermark
    await h.run_until(lambda: h.ports[3].state == PORT_DEAD, 400, "port 3 death")
    assert mark + bound < h.time <= mark + bound + 3 * 16, f"died at {h.time}, watermark {mark}"
    await h.run_until(lambda: h.events(EV_PORT_DEAD), 200, "death event")
    assert [e.session for e in h.events(EV_PORT_DEAD)] == [3]
    assert [port.state for port in h.ports[:3]] == [PORT_LIVE] * 3
    h.check_common()


@cocotb.test()
async def enable_view_follows_writes(dut):
    """The PORT_ENABLE view shows a write at once, during initialisation too, and join stamps keep the queue time."""
    h = Harness(dut, "enable-view")
    h.init_done = 0
    await h.start()
    await h.run(5)
    for port in h.ports:
        port.auto_heartbeat = True

    # Ports 0 and 2 join before init_done
    h.write_enable(0b0101)
    first = len(h.enabled_log)
    written_at = h.time
    await h.run(1)
    assert h.enabled_log[-1] == 0b0101, f"view {h.enabled_log[-1]:#x} in the write cycle"
    await h.run_until(lambda: h.ports[0].state == PORT_JOINING and h.ports[2].state == PORT_JOINING,
                      20, "joining")
    joined_by = h.time
    await h.run(30)
    assert set(h.enabled_log[first:]) == {0b0101}
    for p in (0, 2):
        assert written_at < h.ports[p].join_ts < joined_by, f"port {p} join stamp {h.ports[p].join_ts}"
    assert h.ports[0].join_ts <= h.ports[2].join_ts

    # Port 2 leaves while still joining, port 1 joins
    h.write_enable(0b0011)
    first = len(h.enabled_log)
    await h.run(30)
    assert set(h.enabled_log[first:]) == {0b0011}
    assert [port.state for port in h.ports[:3]] == [PORT_JOINING, PORT_JOINING, PORT_LEAVING]
    assert not h.released

    # After init the events are released in queue order and the view holds
    h.init_done = 1
    first = len(h.enabled_log)
    await h.run_until(lambda: len(h.events()) == 4, 400, "port events")
    await h.run(10)
    assert set(h.enabled_log[first:]) == {0b0011}
    events = [(e.code, e.session) for e in h.events()]
    assert events[:2] == [(EV_PORT_UP, 0), (EV_PORT_UP, 2)], events
    assert sorted(events[2:]) == [(EV_PORT_UP, 1), (EV_PORT_DOWN, 2)], events
    ups = {e.session: e.timestamp for e in h.events(EV_PORT_UP)}
    assert ups[0] == h.ports[0].join_ts and ups[1] == h.ports[1].join_ts
    assert [port.state for port in h.ports[:3]] == [PORT_LIVE, PORT_LIVE, PORT_DOWN]
    assert enabled_states(h) == 0b0011
    h.check_common()


@cocotb.test()
async def enable_write_in_death_cycle(dut):
    """A write of 1 in the cycle a port dies queues the death, then a port-up."""
    h = Harness(dut, "death-write")
    await h.start()
    h.time_steps = (2, 3)
    h.silence_bound = 100
    await h.enable_all(0b11)
    h.ports[0].auto_heartbeat = True
    death_cycles = []

    # Drive the write in the death cycle itself, seen before the inputs are set
    def write_on_death():
        if not death_cycles and int(dut.dying.value) and int(dut.dying_port.value) == 1:
            death_cycles.append(h.cycles)
            h.write_enable(0b11)

    h.before_drive = write_on_death
    await h.run_until(lambda: death_cycles, 400, "port 1 death")
    h.before_drive = None
    assert h.enabled_log[-1] == 0b11, f"view {h.enabled_log[-1]:#x} in the death cycle"
    await h.run_until(lambda: h.ports[1].state == PORT_LIVE, 400, "port 1 back")
    codes = [(e.code, e.session) for e in h.events() if e.session == 1]
    assert codes[-2:] == [(EV_PORT_DEAD, 1), (EV_PORT_UP, 1)], codes
    h.check_common()


@cocotb.test()
async def requests_into_full_queue(dut):
    """Every kind of request raised while the event queue is full comes out once, in a sound order."""
    h = Harness(dut, "full-queue")
    await h.start()
    h.time_steps = (2, 3)
    await h.enable_all(0b1111)
    for port in h.ports[:4]:
        port.auto_heartbeat = True
    h.silence_bound = 300
    h.tick_interval = 1024
    await h.run_until(lambda: h.events(EV_TICK), 2000, "first tick")

    # Stop the output, then fill the queue with commands behind the ticks
    h.out_ready_rate = 0.0
    await h.run(10)
    held = len(h.released)
    commands = [(CMD_INSTR_STATE, k % 8, k, 0x5a00 + k) for k in range(24)]
    h.commands.extend(commands)
    await h.run(100)
    taken = len(h.commands_taken)
    assert taken < len(commands), "the queue never filled"
    await h.run(50)
    assert len(h.commands_taken) == taken, "commands still enter a full queue"

    # Port 3 falls silent and dies while the queue is full
    h.ports[3].auto_heartbeat = False
    await h.run_until(lambda: h.ports[3].state == PORT_DEAD, 2000, "port 3 death")

    # Two slow-consumer requests of port 1 and one journal stall
    h.slow_pulse = 0b10
    await h.run(3)
    h.stall_pulse = 1
    await h.run(20)
    h.slow_pulse = 0b10
    await h.run(3)

    # Port 2 leaves and port 5 joins, then port 5's old connection is shut
    h.ports[5].auto_heartbeat = True
    h.write_enable(0b0010_0011)
    await h.run(3)
    assert h.ports[2].state == PORT_LIVE and h.ports[5].state == PORT_DOWN
    h.slow_pulse = 0b10_0000
    await h.run(3)

    # A tick waits for room, more multiples pass, then the interval changes
    await h.run(1500)
    waiting = (int(dut.tick_valid.value), int(dut.tick_stamp.value))
    changed_at = h.time
    h.tick_interval = 2048
    await h.run(400)
    assert len(h.released) == held, "released while the output was stopped"

    h.out_ready_rate = 1.0
    await h.run_until(lambda: len(h.commands_taken) == len(commands), 3000, "every command")
    await h.run_until(lambda: h.ports[5].state == PORT_LIVE and h.ports[2].state == PORT_DOWN,
                      3000, "port events")
    await h.run(6000)
    h.check_common()

    events = h.events()
    kinds = [(e.code, e.session) for e in events if e.code != EV_TICK and e.code < CMD_INSTR_STATE]
    assert sorted(kinds[:4]) == [(EV_PORT_UP, p) for p in range(4)], kinds
    late = kinds[4:]
    assert sorted(late) == sorted([(EV_PORT_DEAD, 3), (EV_SLOW_CONSUMER, 1), (EV_JOURNAL_STALL, 0),
                                   (EV_PORT_DOWN, 2), (EV_SLOW_CONSUMER, 5), (EV_PORT_UP, 5)]), late
    assert late.index((EV_SLOW_CONSUMER, 5)) < late.index((EV_PORT_UP, 5)), \
        f"port 5 came up before its old connection was shut: {late}"
    cmds = [(e.code, e.session, e.instrument, e.arg) for e in events if e.code >= CMD_INSTR_STATE]
    assert cmds == commands

    # Ticks: the one waiting at the change goes out with its own stamp, with
    # a tick at every multiple before and after it up to the change, then the
    # new interval
    assert waiting[0] and waiting[1] % 1024 == 0 and waiting[1] <= changed_at, waiting
    ticks = [e.timestamp for e in events if e.code == EV_TICK]
    assert waiting[1] in ticks, f"the waiting tick {waiting[1]} was lost, ticks {ticks}"
    split = next(i for i in range(1, len(ticks)) if ticks[i] - ticks[i - 1] != 1024)
    old, new = ticks[:split], ticks[split:]
    assert all(t % 1024 == 0 for t in old), old
    assert max(old) >= (changed_at - 10) // 1024 * 1024, \
        f"last tick of the old interval {max(old)}, interval changed at {changed_at}"
    assert all(t % 2048 == 0 for t in new) and len(new) >= 3, new
    assert {b - a for a, b in zip(new, new[1:])} == {2048}, new


@cocotb.test()
async def stale_slow_consumer(dut):
    """A slow-consumer request of a connection whose successor's port-up is already in the event queue is
    dropped, also when both arrive in the same cycle, and a current one goes ahead of a waiting port-up."""
    h = Harness(dut, "stale-slow")
    await h.start()
    await h.enable_all(0b100)
    h.ports[2].auto_heartbeat = True

    async def reconnect():
        h.write_enable(0)
        await h.run_until(lambda: h.ports[2].state == PORT_DOWN, 400, "port 2 down")
        h.write_enable(0b100)

    def port_2_events():
        return [e.code for e in h.events() if e.session == 2 and e.code != EV_TICK]

    # Port-up 2 is in the queue behind a stopped output, and egress still counts 1
    await reconnect()
    h.out_ready_rate = 0.0
    await h.run(20)
    h.slow_connection = {2: 1}
    h.slow_pulse = 0b100
    await h.run(5)
    h.slow_connection = {2: 2}
    h.slow_pulse = 0b100
    await h.run(5)
    h.out_ready_rate = 1.0
    await h.run_until(lambda: h.ports[2].state == PORT_LIVE, 400, "port 2 live")
    await h.run(50)
    assert port_2_events() == [EV_PORT_UP, EV_PORT_DOWN, EV_PORT_UP, EV_SLOW_CONSUMER], port_2_events()

    # A request of connection 2 in the cycle port-up 3 is taken
    raced = []

    def race():
        if not raced and int(dut.u_events.take_port.value) and (int(dut.u_events.up_q.value) >> 2) & 1:
            raced.append(h.cycles)
            h.slow_connection = {2: 2}
            h.slow_pulse = 0b100

    await reconnect()
    h.before_drive = race
    await h.run_until(lambda: raced, 400, "port-up 3 taken")
    h.before_drive = None
    await h.run_until(lambda: h.ports[2].state == PORT_LIVE, 400, "port 2 live")
    await h.run(50)
    assert port_2_events()[4:] == [EV_PORT_DOWN, EV_PORT_UP], port_2_events()

    # A request of connection 3 while port-up 4 waits in its latch goes first
    h.out_ready_rate = 0.0
    await h.run(10)
    h.commands.extend((CMD_INSTR_STATE, 0, k, 0) for k in range(20))
    await h.run(80)
    h.write_enable(0)
    await h.run(5)
    h.out_ready_rate = 1.0
    await h.run_until(lambda: h.ports[2].state == PORT_DOWN, 1000, "port 2 down")
    h.out_ready_rate = 0.0
    await h.run(10)
    h.commands.extend((CMD_INSTR_STATE, 0, k, 0) for k in range(20))
    await h.run(80)
    h.write_enable(0b100)
    await h.run(5)
    assert int(dut.u_events.up_q.value) >> 2 & 1, "port-up 4 is not waiting"
    h.slow_connection = {2: 3}
    h.slow_pulse = 0b100
    await h.run(5)
    h.out_ready_rate = 1.0
    await h.run_until(lambda: h.ports[2].state == PORT_LIVE, 2000, "port 2 live")
    await h.run(50)
    assert port_2_events()[6:] == [EV_PORT_DOWN, EV_SLOW_CONSUMER, EV_PORT_UP], port_2_events()
    h.check_common()


def check_internal_order(h):
    """Internal events rise in stamp order, a tick going first on equal stamps."""
    events = h.events()
    for a, b in zip(events, events[1:]):
        assert a.timestamp <= b.timestamp, f"{a} before {b}"
        assert not (a.timestamp == b.timestamp and a.code != EV_TICK and b.code == EV_TICK), \
            f"{a} before the tick {b}"


def check_commands_stamped_on_entry(h, limit):
    """Every command enters within limit cycles and carries the time it entered."""
    cmds = [e for e in h.events() if e.code >= CMD_INSTR_STATE]
    assert len(cmds) == len(h.commands_taken)
    for event, (shown, taken) in zip(cmds, h.command_times):
        assert taken is not None and taken - shown <= 2 * limit, f"command shown at {shown} taken at {taken}"
        assert event.timestamp == taken, f"{event} entered at {taken}"


@cocotb.test()
async def tick_races(dut):
    """Events that enter around a tick, during the timer setup or after a step keep every tick on its multiple."""
    h = Harness(dut, "tick-race")
    await h.start()
    h.time_steps = (2,)
    await h.enable_all(0b1111)
    for port in h.ports:
        port.auto_heartbeat = True
    segments = [(1024, len(h.time_log))]
    h.tick_interval = 1024
    await h.run_until(lambda: h.events(EV_TICK), 2000, "first tick")

    # A command, then a port event, enters from four cycles before to four
    # cycles after time reaches a multiple. Time moves 2 ns a cycle, so it
    # meets every multiple exactly.
    toggled = 0
    writes_before = len(h.write_times)
    for offset in range(-4, 5):
        multiple = (h.time // 1024 + 2) * 1024
        await h.run_until(lambda: h.time == multiple + 2 * offset - 2, 2000, "the command cycle")
        h.commands.append((CMD_INSTR_STATE, 0, offset + 4, 0x7100 + offset + 4))
        await h.run(10)
        multiple += 1024
        await h.run_until(lambda: h.time == multiple + 2 * offset - 2, 2000, "the write cycle")
        toggled ^= 1 << (4 + (offset + 4) % 4)
        h.write_enable(0b1111 | toggled)
        await h.run(10)
    await h.run(600)
    changes = [e for e in h.events() if e.code in (EV_PORT_UP, EV_PORT_DOWN) and e.session >= 4]
    assert len(changes) == 9, changes
    for event, write in zip(changes, h.write_times[writes_before:]):
        assert write < event.timestamp <= write + 2 * 3, f"{event} written at {write}"

    # The new interval's first multiple comes about 60 cycles into the
    # setup, and ports join and commands enter before and after it
    h.write_enable(0b1111)
    await h.run(50)
    await h.run_until(lambda: h.time % 2048 == 2048 - 120, 2000, "the interval write")
    segments.append((2048, len(h.time_log)))
    h.tick_interval = 2048
    writes_before = len(h.write_times)
    for step, wait in enumerate((10, 30, 18, 4)):
        await h.run(wait)
        h.write_enable((1 << (5 + step)) - 1)
        h.commands.extend((CMD_INSTR_STATE, 1, step, 0x7200 + 2 * step + k) for k in range(2))
    await h.run(600)
    joins = {e.session: e.timestamp for e in h.events(EV_PORT_UP) if e.session >= 4}
    for port, write in zip(range(4, 8), h.write_times[writes_before:]):
        assert write < joins[port] <= write + 2 * 3, f"port {port} joined at {joins[port]}, written at {write}"
        assert h.ports[port].state == PORT_LIVE

    # A step of time passes several multiples while commands enter during
    # the division that finds the largest
    h.time += 5 * 2048 + 6
    for k in range(8):
        h.commands.append((CMD_INSTR_STATE, 2, k, 0x7300 + k))
        await h.run(15)
    await h.run(600)
    h.tick_interval = 0
    segments.append((0, len(h.time_log)))
    await h.run(300)

    expected = tick_expectation(h, segments)
    check_ticks(h, expected, 20)
    check_internal_order(h)
    check_commands_stamped_on_entry(h, 4)

    # Messages sent after the joins all go out in the reference order
    for port in h.ports:
        port.auto_heartbeat = False
    start = h.time + 100
    streams = make_streams(ame_tb.rng("race-streams"), start, 1500)
    for port in h.ports:
        port.rate = 0.5
    await run_streams(h, streams, start + 3000)
    assert sum(port.dropped for port in h.ports) == 0
    assert h.port_releases() == expected_order(streams)
    h.check_common()

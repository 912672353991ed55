"""ame_egress against a queue model: numbering, high-water shutdown, the disconnect notice, reopen and reset."""

from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb_bus.bus import Bus
from cocotbext.axi import AxiStreamBus, AxiStreamSink

import ame_tb
from model.codes import WIRE_NO_HANDLE, Ev, Rsn, Rtype
from model.layouts import Report, bytes_to_beats

PORT = 3
CONNECTIONS = 64
REPORT_TYPES = (Rtype.ACCEPTED, Rtype.REJECTED, Rtype.FILL, Rtype.FILL_SELF, Rtype.CANCELLED,
                Rtype.MASS_DONE, Rtype.SESSION)


def axis_bus(dut, prefix):
    """An AXI4-Stream bus over ports named <prefix>_t*_o and <prefix>_tready_i."""
    bus = AxiStreamBus.__new__(AxiStreamBus)
    Bus.__init__(bus, dut, None, {"tdata": f"{prefix}_tdata_o"},
                 optional_signals={"tvalid": f"{prefix}_tvalid_o", "tready": f"{prefix}_tready_i",
                                   "tlast": f"{prefix}_tlast_o", "tkeep": f"{prefix}_tkeep_o"})
    return bus


def random_report(rng, rtype=None):
    # seq and the reserved bits are not kept by the queue
    return Report(seq=rng.getrandbits(32), rtype=rtype or rng.choice(REPORT_TYPES),
                  reason=rng.getrandbits(8), instrument=rng.getrandbits(8), side=rng.getrandbits(1),
                  aggressor=rng.getrandbits(1), session=PORT, reserved0=rng.getrandbits(3),
                  clordid=rng.getrandbits(32), handle=rng.getrandbits(16),
                  other_session=rng.getrandbits(3), reserved1=rng.getrandbits(13),
                  price=rng.getrandbits(32), quantity=rng.getrandbits(32),
                  leaves=rng.getrandbits(32), match_or_leaves2=rng.getrandbits(32))


def port_up_report():
    return Report(rtype=Rtype.SESSION, session=PORT, handle=WIRE_NO_HANDLE, quantity=Ev.PORT_UP)


def slow_report():
    return Report(rtype=Rtype.SESSION, session=PORT, handle=WIRE_NO_HANDLE, quantity=Ev.SLOW_CONSUMER)


def is_slow_report(rpt):
    return rpt.rtype == Rtype.SESSION and rpt.quantity == Ev.SLOW_CONSUMER


class EgressModel:
    """Queue as seen from the ports, numbered at enqueue."""

    def __init__(self):
        self.reset()
        self.delivered = []
        self.drops = 0
        self.slow = []

    def reset(self):
        self.queue = []
        self.shut = False
        self.owed = False
        self.next_number = 1
        self.connection = 0

    def _enqueue(self, rpt):
        entry = replace(rpt, seq=self.next_number, reserved0=0, reserved1=0)
        self.queue.append(Report.unpack(entry.pack()))
        self.next_number += 1

    def edge(self, cycle, high_water, arrival, reopen, tvalid, done):
        """One rising edge: the arrival sees the queue before this edge's completion."""
        if tvalid and not self.queue:
            raise AssertionError(f"cycle {cycle}: tvalid with an empty model queue")
        if reopen:
            keep = self.queue[:1] if tvalid else []
            self.drops += len(self.queue) - len(keep)
            self.queue = keep
            self.shut = False
            self.owed = False
            self.next_number = 1
            self.connection = (self.connection + 1) % CONNECTIONS
            if arrival is not None:
                self._enqueue(arrival)
        elif arrival is not None:
            if self.shut:
                # The slow-consumer session report leaves as the notice and is counted as dropped
                self.drops += 1
                if self.owed and is_slow_report(arrival):
                    self._enqueue(Report(rtype=Rtype.DISCONNECTED, reason=Rsn.DISCONNECT, session=PORT,
                                         handle=WIRE_NO_HANDLE))
                    self.owed = False
            elif len(self.queue) >= high_water:
                self.shut = True
                self.owed = True
                self.drops += 1
                self.slow.append((cycle + 1, self.connection))
            else:
                self._enqueue(arrival)
        if done:
            self.delivered.append(self.queue.pop(0))


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.model = EgressModel()
        self.cycle = 0
        self.drop_pulses = 0
        self.slow_pulses = []
        self.frames = []
        self.sink = None

    async def reset(self, high_water=224):
        dut = self.dut
        dut.in_valid_i.value = 0
        dut.in_i.value = 0
        dut.reopen_i.value = 0
        dut.high_water_i.value = high_water
        self.sink = AxiStreamSink(axis_bus(dut, "m"), dut.clk_i, dut.rst_ni, reset_active_level=False)
        await ame_tb.start(dut)

    def pause(self, generator):
        if generator is None:
            self.sink.clear_pause_generator()
            self.sink.pause = False
        elif generator is True:
            self.sink.clear_pause_generator()
            self.sink.pause = True
        else:
            self.sink.set_pause_generator(generator)

    async def step(self, arrival=None, reopen=False, reset=False, high_water=None):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if high_water is not None:
            dut.high_water_i.value = high_water
        dut.in_valid_i.value = int(arrival is not None)
        dut.in_i.value = arrival.pack() if arrival is not None else 0
        dut.reopen_i.value = int(reopen)
        dut.rst_ni.value = int(not reset)
        await ReadOnly()
        self.cycle += 1
        self.drop_pulses += int(dut.drop_o.value)
        if int(dut.slow_consumer_o.value):
            self.slow_pulses.append((self.cycle, int(dut.connection_o.value)))
        if reset:
            assert not int(dut.m_tvalid_o.value), "tvalid during reset"
            self.model.reset()
            return
        tvalid = bool(int(dut.m_tvalid_o.value))
        done = tvalid and bool(int(dut.m_tready_i.value)) and bool(int(dut.m_tlast_o.value))
        if tvalid:
            assert int(dut.m_tkeep_o.value) == 0xFF, "tkeep not all ones"
        self.model.edge(self.cycle, int(dut.high_water_i.value), arrival, reopen, tvalid, done)

    async def idle(self, cycles=40):
        """Run until the queue has drained and the drop debt is paid, then a few more cycles."""
        quiet = 0
        while quiet < cycles:
            await self.step()
            busy = self.model.queue or int(self.dut.drop_o.value)
            quiet = 0 if busy else quiet + 1

    def collect(self):
        while not self.sink.empty():
            frame = self.sink.recv_nowait(compact=False)
            assert all(frame.tkeep), "tkeep not all ones"
            beats = bytes_to_beats(bytes(frame.tdata))
            assert len(beats) == 4, f"report of {len(beats)} beats"
            self.frames.append(Report.from_beats(beats))

    def check(self, drops=True):
        self.collect()
        delivered = self.model.delivered
        assert len(self.frames) == len(delivered), (
            f"{len(self.frames)} reports on the wire, model delivered {len(delivered)}")
        for n, (got, want) in enumerate(zip(self.frames, delivered)):
            diff = got.diff(want)
            assert not diff, f"report {n} (model seq {want.seq}): {diff}"
        assert self.slow_pulses == self.model.slow, (
            f"slow-consumer pulses at {self.slow_pulses}, expected {self.model.slow}")
        if drops:
            assert self.drop_pulses == self.model.drops, (
                f"{self.drop_pulses} drop pulses, model dropped {self.model.drops}")


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


@cocotb.test()
async def random_traffic(dut):
    """Random enqueue with random tready, shutdowns at several marks, and reopens."""
    h = Harness(dut)
    rng = ame_tb.rng("egress-random")
    await h.reset()
    shutdowns = 0
    reopens = 0
    notices = 0
    for phase in range(30):
        high_water = rng.choice([1, 8, 40, 224, 224, 255])
        rate = rng.choice([0.02, 0.05, 0.1, 0.2, 1.0])
        h.pause(pause_pattern(rng, rng.choice([0.0, 0.2, 0.5, 0.9])))
        for n in range(rng.randrange(300, 1500)):
            if rng.random() < 0.001 or (h.model.shut and rng.random() < 0.02):
                reopens += 1
                await h.step(port_up_report(), reopen=True, high_water=high_water if n == 0 else None)
            elif h.model.shut and rng.random() < 0.03:
                notices += int(h.model.owed)
                await h.step(slow_report(), high_water=high_water if n == 0 else None)
            elif rng.random() < rate:
                was_shut = h.model.shut
                await h.step(random_report(rng), high_water=high_water if n == 0 else None)
                shutdowns += int(h.model.shut and not was_shut)
            else:
                await h.step(high_water=high_water if n == 0 else None)
    h.pause(None)
    await h.idle()
    h.check()
    dut._log.info("%d reports delivered, %d dropped, %d shutdowns, %d notices, %d reopens",
                  len(h.frames), h.model.drops, shutdowns, notices, reopens)
    assert shutdowns >= 5 and reopens >= 10 and notices >= 3


@cocotb.test()
async def high_water_burst(dut):
    """A burst into a stalled consumer: 224 reports, the rest dropped, and RPT_DISCONNECTED as 225 once the
    slow-consumer session report arrives."""
    h = Harness(dut)
    rng = ame_tb.rng("egress-burst")
    await h.reset(high_water=224)
    h.pause(True)
    # An arrival into an empty queue is on the wire in the next cycle
    await h.step(random_report(rng))
    await h.step()
    assert int(dut.m_tvalid_o.value), "no bypass into the output register"
    for _ in range(299):
        await h.step(random_report(rng))
    await h.step()
    assert len(h.model.queue) == 224 and h.model.drops == 76
    await h.step(slow_report())
    assert len(h.model.queue) == 225 and h.model.drops == 77
    h.pause(None)
    await h.idle()
    h.check()
    seqs = [f.seq for f in h.frames]
    assert seqs == list(range(1, 226))
    assert h.frames[-1].rtype == Rtype.DISCONNECTED and h.frames[-1].reason == Rsn.DISCONNECT
    assert [connection for _, connection in h.slow_pulses] == [0] and h.drop_pulses == 77

    # Still shut: everything is dropped, a second slow-consumer report too, and nothing is raised again
    for _ in range(20):
        await h.step(random_report(rng))
    await h.step(slow_report())
    await h.idle()
    h.check()
    assert h.drop_pulses == 98 and len(h.slow_pulses) == 1

    # Port up reopens at number 1; at a mark of 255 the notice takes the 256th entry
    await h.step(port_up_report(), reopen=True, high_water=255)
    h.pause(True)
    for _ in range(300):
        await h.step(random_report(rng))
    await h.step(slow_report())
    await h.step()
    assert len(h.model.queue) == 256
    h.pause(None)
    await h.idle()
    h.check()
    assert [f.seq for f in h.frames[225:]] == list(range(1, 257))
    assert h.frames[225].rtype == Rtype.SESSION and h.frames[-1].rtype == Rtype.DISCONNECTED
    assert [connection for _, connection in h.slow_pulses] == [0, 1]

    # Reopen with a full queue behind a stalled consumer flushes all but the report on the wire
    await h.step(port_up_report(), reopen=True)
    h.pause(True)
    for _ in range(100):
        await h.step(random_report(rng))
    before = h.model.drops
    await h.step(port_up_report(), reopen=True)
    assert h.model.drops - before == 100
    h.pause(pause_pattern(rng, 0.5))
    for _ in range(200):
        await h.step(random_report(rng) if rng.random() < 0.5 else None)
    h.pause(None)
    await h.idle()
    h.check()


@cocotb.test()
async def notice_waits_for_event(dut):
    """A shut session sends nothing more, however long the consumer reads, until the slow-consumer session
    report arrives. A port-up before it ends the connection without a notice, and the request names the
    connection."""
    h = Harness(dut)
    rng = ame_tb.rng("egress-notice")
    await h.reset(high_water=8)

    # Shut at the mark, then drain the queue while reports keep arriving
    h.pause(True)
    for _ in range(12):
        await h.step(random_report(rng))
    assert h.model.shut and len(h.model.queue) == 8
    h.pause(None)
    for _ in range(300):
        await h.step(random_report(rng) if rng.random() < 0.3 else None)
    h.collect()
    assert [f.seq for f in h.frames] == list(range(1, 9)), "a report left after the shut"
    assert not int(dut.m_tvalid_o.value), "the notice left ahead of the slow-consumer session report"

    # The session report becomes the notice, numbered after the last report sent
    await h.step(slow_report())
    await h.idle()
    h.check()
    assert h.frames[-1].rtype == Rtype.DISCONNECTED and h.frames[-1].seq == 9
    assert h.frames[-1].session == PORT and h.frames[-1].handle == WIRE_NO_HANDLE

    # Two port-ups, then a shut that is ended by a third port-up before its notice
    for _ in range(2):
        await h.step(port_up_report(), reopen=True)
        await h.idle()
    h.pause(True)
    for _ in range(10):
        await h.step(random_report(rng))
    assert h.model.shut and h.model.owed
    await h.step(port_up_report(), reopen=True)
    h.pause(None)
    await h.step(slow_report())
    await h.idle()
    h.check()
    assert h.frames[-1].rtype == Rtype.SESSION and h.frames[-1].quantity == Ev.SLOW_CONSUMER
    assert h.frames[-1].seq == 2, "the reopened session's report was not numbered on"
    assert [connection for _, connection in h.slow_pulses] == [0, 2]

    # The number wraps after 64 port-ups
    for _ in range(62):
        await h.step(port_up_report(), reopen=True)
    await h.idle()
    h.pause(True)
    for _ in range(10):
        await h.step(random_report(rng))
    h.pause(None)
    await h.idle()
    h.check()
    assert h.slow_pulses[-1][1] == 1


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in the middle of frames and of a drop debt, then numbering starts again at 1."""
    h = Harness(dut)
    rng = ame_tb.rng("egress-reset")
    await h.reset(high_water=30)
    for round_ in range(6):
        h.pause(pause_pattern(rng, rng.choice([0.2, 0.6, 0.9])))
        for _ in range(rng.randrange(50, 400)):
            await h.step(random_report(rng) if rng.random() < 0.6 else None,
                         reopen=rng.random() < 0.005)
        dropped_before = h.model.drops
        pulses_before = h.drop_pulses
        for _ in range(rng.randrange(1, 4)):
            await h.step(random_report(rng), reset=True)
        h.collect()
        # Drop pulses still owed when the reset came are lost with it
        assert h.drop_pulses <= dropped_before
        h.model.drops = h.drop_pulses = 0
        assert pulses_before <= dropped_before
    h.pause(None)
    await h.idle()
    h.check()
    restarts = sum(1 for f in h.frames if f.seq == 1)
    assert restarts >= 6

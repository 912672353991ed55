"""ame_journal: record framing under backpressure, the stall watchdog, hold and resume."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb_bus.bus import Bus
from cocotbext.axi import AxiStreamBus, AxiStreamSink

import ame_tb
from model.layouts import bytes_to_beats

MASK32 = 0xFFFFFFFF
MD_ENTRY_WIDTH = 74


def axis_bus(dut, prefix):
    """An AXI4-Stream bus over ports named <prefix>_t*_o and <prefix>_tready_i."""
    bus = AxiStreamBus.__new__(AxiStreamBus)
    Bus.__init__(bus, dut, None, {"tdata": f"{prefix}_tdata_o"},
                 optional_signals={"tvalid": f"{prefix}_tvalid_o", "tready": f"{prefix}_tready_i",
                                   "tlast": f"{prefix}_tlast_o", "tkeep": f"{prefix}_tkeep_o"})
    return bus


def random_journal(rng):
    beats = [rng.getrandbits(64) for _ in range(6 if rng.random() < 0.4 else 4)]
    return beats


def random_md(rng):
    return rng.getrandbits(MD_ENTRY_WIDTH)


def numbered_record(beats, seq):
    """The record as the journal port sends it, beat 0 numbered."""
    return [(beats[0] & ~MASK32) | (seq & MASK32)] + beats[1:]


def md_wire(entry, seq):
    """The 128-bit wire message of an md_entry_t (quantity, price, side, instrument, type code)."""
    mcode = entry & 0x7
    instrument = (entry >> 3) & 0x3F
    side = (entry >> 9) & 1
    price_quantity = entry >> 10
    beat0 = (seq & MASK32) | mcode << 32 | instrument << 40 | side << 48
    return beat0 | price_quantity << 64


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.jnl_sent = []
        self.md_sent = []
        self.stall_pulses = []
        self.jnl_pending = None
        self.md_pending = None
        self.jnl_stalled = 0
        self.md_stalled = 0
        self.over_bound = []
        self.jnl_seq = 1
        self.md_seq = 1
        self.taken = 0

    async def reset(self, stall_bound=0, sinks=True):
        """Without sinks the testbench drives tready itself, for exact stall lengths."""
        dut = self.dut
        self.sinks = sinks
        self.ready = {"jnl": True, "md": True}
        self.beats = {"jnl": [], "md": []}
        self.own_frames = {"jnl": [], "md": []}
        dut.stall_bound_i.value = stall_bound
        dut.resume_i.value = 0
        dut.jnl_valid_i.value = 0
        dut.jnl_beat_i.value = 0
        dut.jnl_last_i.value = 0
        dut.md_valid_i.value = 0
        dut.md_i.value = 0
        if sinks:
            self.jnl_sink = AxiStreamSink(axis_bus(dut, "jnl"), dut.clk_i, dut.rst_ni,
                                          reset_active_level=False)
            self.md_sink = AxiStreamSink(axis_bus(dut, "md"), dut.clk_i, dut.rst_ni,
                                         reset_active_level=False)
        else:
            dut.jnl_tready_i.value = 1
            dut.md_tready_i.value = 1
        await ame_tb.start(dut)

    @staticmethod
    def pause(sink, value):
        sink.clear_pause_generator()
        if value is True or value is False:
            sink.pause = value
        else:
            sink.set_pause_generator(value)

    async def step(self, jnl=None, md=None, resume=False):
        """One cycle. A record offered here is sent a beat a cycle and each beat held until taken, as
        ame_report does. The count of records taken is checked in every cycle."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if self.jnl_pending is None and jnl is not None:
            self.jnl_pending = list(jnl)
            self.jnl_record = list(jnl)
        if self.md_pending is None and md is not None:
            self.md_pending = md
        dut.jnl_valid_i.value = int(self.jnl_pending is not None)
        dut.jnl_beat_i.value = self.jnl_pending[0] if self.jnl_pending else 0
        dut.jnl_last_i.value = int(self.jnl_pending is not None and len(self.jnl_pending) == 1)
        dut.md_valid_i.value = int(self.md_pending is not None)
        dut.md_i.value = self.md_pending if self.md_pending is not None else 0
        dut.resume_i.value = int(resume)
        if not self.sinks:
            dut.jnl_tready_i.value = int(self.ready["jnl"])
            dut.md_tready_i.value = int(self.ready["md"])
        await ReadOnly()
        self.cycle += 1
        assert int(dut.jnl_taken_o.value) == self.taken & 0xFF, (
            f"taken count {int(dut.jnl_taken_o.value)} after {self.taken} records")
        if (int(dut.jnl_tvalid_o.value) and int(dut.jnl_tready_i.value) and int(dut.jnl_tlast_o.value)):
            self.taken += 1
        if not self.sinks:
            for feed in ("jnl", "md"):
                if int(getattr(dut, f"{feed}_tvalid_o").value) and self.ready[feed]:
                    assert int(getattr(dut, f"{feed}_tkeep_o").value) == 0xFF
                    self.beats[feed].append(int(getattr(dut, f"{feed}_tdata_o").value))
                    if int(getattr(dut, f"{feed}_tlast_o").value):
                        self.own_frames[feed].append(self.beats[feed])
                        self.beats[feed] = []
        if int(dut.stall_o.value):
            self.stall_pulses.append(self.cycle)
        if self.jnl_pending is not None and int(dut.jnl_ready_o.value):
            self.jnl_pending.pop(0)
            if not self.jnl_pending:
                self.jnl_sent.append(numbered_record(self.jnl_record, self.jnl_seq))
                self.jnl_seq += 1
                self.jnl_pending = None
        if self.md_pending is not None and int(dut.md_ready_o.value):
            self.md_sent.append(md_wire(self.md_pending, self.md_seq))
            self.md_seq += 1
            self.md_pending = None

        # Stall runs, counted over the edges seen so far
        bound = int(dut.stall_bound_i.value)
        jnl_stall = int(dut.jnl_tvalid_o.value) and not int(dut.jnl_tready_i.value)
        md_stall = int(dut.md_tvalid_o.value) and not int(dut.md_tready_i.value)
        self.jnl_stalled = self.jnl_stalled + 1 if jnl_stall else 0
        self.md_stalled = self.md_stalled + 1 if md_stall else 0
        if bound and (self.jnl_stalled == bound + 1 or self.md_stalled == bound + 1):
            self.over_bound.append(self.cycle)

    def drained(self):
        dut = self.dut
        return (self.jnl_pending is None and self.md_pending is None
                and not int(dut.jnl_tvalid_o.value) and not int(dut.md_tvalid_o.value))

    def frames(self):
        if not self.sinks:
            md = []
            for beats in self.own_frames["md"]:
                assert len(beats) == 2, f"md message of {len(beats)} beats"
                md.append(beats[0] | beats[1] << 64)
            return self.own_frames["jnl"], md
        jnl = []
        while not self.jnl_sink.empty():
            frame = self.jnl_sink.recv_nowait(compact=False)
            assert all(frame.tkeep), "journal tkeep not all ones"
            jnl.append(bytes_to_beats(bytes(frame.tdata)))
        md = []
        while not self.md_sink.empty():
            frame = self.md_sink.recv_nowait(compact=False)
            assert all(frame.tkeep), "md tkeep not all ones"
            beats = bytes_to_beats(bytes(frame.tdata))
            assert len(beats) == 2, f"md message of {len(beats)} beats"
            md.append(beats[0] | beats[1] << 64)
        return jnl, md


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


@cocotb.test()
async def backpressure(dut):
    """Random records against random tready: every record arrives whole and in order."""
    h = Harness(dut)
    rng = ame_tb.rng("journal-backpressure")
    await h.reset(stall_bound=0)
    for phase in range(16):
        h.pause(h.jnl_sink, pause_pattern(rng, rng.choice([0.0, 0.3, 0.7, 0.95])))
        h.pause(h.md_sink, pause_pattern(rng, rng.choice([0.0, 0.3, 0.7, 0.95])))
        jnl_rate = rng.choice([0.1, 0.3, 1.0])
        md_rate = rng.choice([0.1, 0.5, 1.0])
        for _ in range(rng.randrange(200, 600)):
            await h.step(jnl=random_journal(rng) if rng.random() < jnl_rate else None,
                         md=random_md(rng) if rng.random() < md_rate else None)
    h.pause(h.jnl_sink, False)
    h.pause(h.md_sink, False)
    while not h.drained():
        await h.step()
    for _ in range(10):
        await h.step()
    jnl, md = h.frames()
    assert jnl == h.jnl_sent, "journal records differ"
    assert md == h.md_sent, "md messages differ"
    assert not h.stall_pulses, "stall raised with STALL_BOUND 0"
    assert not int(dut.hold_o.value) and not int(dut.stalled_o.value)
    dut._log.info("%d journal records, %d md messages", len(jnl), len(md))


@cocotb.test()
async def full_rate(dut):
    """With tready high the outputs run without a bubble, a fill every 4 cycles on both sides."""
    h = Harness(dut)
    rng = ame_tb.rng("journal-rate")
    await h.reset(stall_bound=0)
    # A beat taken at one edge is on the wire two edges later
    await h.step(jnl=[1, 2, 3, 4], md=5)
    assert h.jnl_pending == [2, 3, 4] and h.md_sent
    await h.step()
    assert not int(dut.jnl_tvalid_o.value) and not int(dut.md_tvalid_o.value)
    await h.step()
    assert int(dut.jnl_tvalid_o.value) and int(dut.md_tvalid_o.value)
    busy_jnl = 0
    busy_md = 0
    for n in range(800):
        await h.step(jnl=[rng.getrandbits(64) for _ in range(4)], md=random_md(rng))
        if n >= 20:
            busy_jnl += int(dut.jnl_tvalid_o.value)
            busy_md += int(dut.md_tvalid_o.value)
    assert busy_jnl == 780 and busy_md == 780, f"output bubbles: jnl {busy_jnl} md {busy_md} of 780"
    while not h.drained():
        await h.step()
    await h.step()
    jnl, md = h.frames()
    assert jnl == h.jnl_sent and md == h.md_sent
    assert h.taken == len(jnl)


@cocotb.test()
async def stall_bound(dut):
    """Exactly STALL_BOUND stalled cycles pass; one more raises one request and the hold."""
    bound = 25
    h = Harness(dut)
    rng = ame_tb.rng("journal-stall")
    await h.reset(stall_bound=bound, sinks=False)

    async def stall(feed, cycles):
        """Hold tready low on one side for a number of edges with tvalid high."""
        while not int(getattr(dut, f"{feed}_tvalid_o").value):
            await h.step(jnl=random_journal(rng) if feed == "jnl" else None,
                         md=random_md(rng) if feed == "md" else None)
        h.ready[feed] = False
        for _ in range(cycles):
            await h.step()
        h.ready[feed] = True

    async def settle(cycles=8):
        for _ in range(cycles):
            await h.step()

    # A stall of exactly the bound on either side raises nothing
    for feed in ("jnl", "md"):
        await stall(feed, bound)
        await settle()
    assert not h.stall_pulses and not h.over_bound

    # One more cycle on the md side raises it, one cycle after the first cycle past the bound
    await stall("md", bound + 1)
    await settle()
    assert h.over_bound and h.stall_pulses == [h.over_bound[0] + 1], (
        f"stall pulses {h.stall_pulses}, bound passed at {h.over_bound}")
    assert int(dut.stalled_o.value)

    # While stalled is set a second long stall raises nothing
    await stall("jnl", 3 * bound)
    await settle()
    assert len(h.stall_pulses) == 1 and int(dut.stalled_o.value)

    # Resume clears stalled, and the next long stall raises again
    await h.step(resume=True)
    await h.step()
    assert not int(dut.stalled_o.value)
    mark = len(h.over_bound)
    await stall("jnl", bound + 4)
    await settle()
    assert h.stall_pulses[1:] == [h.over_bound[mark] + 1]
    while not h.drained():
        await h.step()
    await settle()
    jnl, md = h.frames()
    assert jnl == h.jnl_sent and md == h.md_sent


@cocotb.test()
async def bound_zero_never(dut):
    """STALL_BOUND 0 never raises, however long the stall."""
    h = Harness(dut)
    await h.reset(stall_bound=0, sinks=False)
    h.ready["jnl"] = False
    for _ in range(2000):
        await h.step(jnl=[1, 2, 3, 4])
    assert int(dut.jnl_tvalid_o.value) and h.jnl_stalled > 1900
    assert not h.stall_pulses and not int(dut.hold_o.value) and not int(dut.stalled_o.value)


@cocotb.test()
async def hold_until_drained(dut):
    """Hold rises with the request and falls only once both sides are empty."""
    bound = 10
    h = Harness(dut)
    rng = ame_tb.rng("journal-hold")
    await h.reset(stall_bound=bound, sinks=False)
    h.ready["jnl"] = False
    # Fill both FIFOs while the journal consumer is stopped
    for _ in range(60):
        await h.step(jnl=random_journal(rng), md=random_md(rng))
    assert len(h.stall_pulses) == 1 and int(dut.hold_o.value)
    # Release both sides at a crawl and keep some md coming
    holds = []
    for _ in range(4000):
        h.ready["jnl"] = rng.random() < 0.4
        h.ready["md"] = rng.random() < 0.4
        await h.step(md=random_md(rng) if rng.random() < 0.03 else None)
        holds.append((int(dut.hold_o.value), h.drained()))
        if not int(dut.hold_o.value):
            break
    assert not int(dut.hold_o.value), "hold never fell"
    # hold falls one cycle after both outputs are idle with nothing queued
    last_busy = max(i for i, (_, drained) in enumerate(holds) if not drained)
    first_low = min(i for i, (hold, _) in enumerate(holds) if not hold)
    assert first_low == last_busy + 2, f"hold fell at {first_low}, outputs idle from {last_busy + 1}"
    assert int(dut.stalled_o.value), "stalled must stay until resume"
    await h.step(resume=True)
    await h.step()
    assert not int(dut.stalled_o.value)
    h.ready["jnl"] = h.ready["md"] = True
    while not h.drained():
        await h.step()
    for _ in range(5):
        await h.step()
    jnl, md = h.frames()
    assert jnl == h.jnl_sent and md == h.md_sent
    assert len(h.stall_pulses) == 1


@cocotb.test()
async def resume_at_detection(dut):
    """A resume-all entering the event queue in the cycle before, of and after a new stall is detected."""
    bound = 12
    h = Harness(dut)
    rng = ame_tb.rng("journal-resume-race")
    await h.reset(stall_bound=bound, sinks=False)

    for offset in (-1, 0, 1):
        while not int(dut.jnl_tvalid_o.value):
            await h.step(jnl=random_journal(rng))
        h.ready["jnl"] = False
        first = len(h.stall_pulses)
        resumed_at = None

        # Detection is in the cycle after the first stalled cycle past the bound,
        # that is the step that starts with bound + 1 stalled cycles counted
        for _ in range(4 * bound):
            resume = h.jnl_stalled == bound + 1 + offset
            await h.step(resume=resume)
            if resume:
                resumed_at = h.cycle
        detected = h.over_bound[-1] + 1
        assert resumed_at == detected + offset

        # Stalls and resumes keep their order in the sequence: a resume before or
        # with the request leaves the stall standing, one after it lets the
        # stall that is still on raise the next request at once
        expected = [detected] + ([resumed_at + 1] if resumed_at > detected else [])
        pulses = h.stall_pulses[first:]
        assert pulses == expected, f"offset {offset}: stall pulses {pulses}, expected {expected}"
        assert int(dut.stalled_o.value) and int(dut.hold_o.value)

        h.ready["jnl"] = True
        while not h.drained():
            await h.step()
        await h.step(resume=True)
        await h.step()
        assert not int(dut.stalled_o.value) and not int(dut.hold_o.value)
        assert h.stall_pulses[first:] == expected

    jnl, md = h.frames()
    assert jnl == h.jnl_sent and md == h.md_sent

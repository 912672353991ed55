"""ame_egress corner cases: number wrap, a mark of zero and a reopen on the last beat."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import ame_tb
from egress_tb import Harness, port_up_report, random_report, slow_report
from model.codes import Rtype

M32 = (1 << 32) - 1


async def step_reopen_at_last(h):
    """One cycle as Harness.step, with a port-up reopen only when the last beat is leaving."""
    dut = h.dut
    await FallingEdge(dut.clk_i)
    last = (int(dut.m_tvalid_o.value) and int(dut.m_tlast_o.value)
            and int(dut.m_tready_i.value))
    arrival = port_up_report() if last else None
    dut.in_valid_i.value = int(last)
    dut.in_i.value = arrival.pack() if last else 0
    dut.reopen_i.value = int(last)
    await ReadOnly()
    h.cycle += 1
    h.drop_pulses += int(dut.drop_o.value)
    if int(dut.slow_consumer_o.value):
        h.slow_pulses.append((h.cycle, int(dut.connection_o.value)))
    tvalid = bool(int(dut.m_tvalid_o.value))
    done = tvalid and bool(int(dut.m_tready_i.value)) and bool(int(dut.m_tlast_o.value))
    h.model.edge(h.cycle, int(dut.high_water_i.value), arrival, last, tvalid, done)
    return last


@cocotb.test()
async def number_wrap(dut):
    """Report numbers run through 0xffffffff and wrap to 0 without a gap."""
    h = Harness(dut)
    rng = ame_tb.rng("egress-wrap")
    await h.reset(high_water=224)
    start = M32 - 2
    # The numbering check inside the unit follows the deposited counter
    dut.out_seq_q.value = start
    dut.last_load_seq_q.value = start - 1
    await FallingEdge(dut.clk_i)
    h.pause(None)
    for _ in range(6):
        await h.step(random_report(rng))
        await h.step()
    await h.idle()
    h.collect()
    seqs = [f.seq for f in h.frames]
    assert seqs == [(start + n) & M32 for n in range(6)], f"numbers {seqs}"


@cocotb.test()
async def mark_zero(dut):
    """With HIGH_WATER 0 the port-up report goes in, the next arrival shuts the session, and the notice still
    finds room."""
    h = Harness(dut)
    rng = ame_tb.rng("egress-zero")
    await h.reset(high_water=0)
    await h.step(random_report(rng))
    await h.step(slow_report())
    await h.step(port_up_report(), reopen=True)
    await h.step(random_report(rng))
    await h.step(slow_report())
    for _ in range(5):
        await h.step(random_report(rng))
    await h.idle()
    h.check()
    kinds = [(f.seq, f.rtype) for f in h.frames]
    assert kinds == [(1, Rtype.DISCONNECTED), (1, Rtype.SESSION), (2, Rtype.DISCONNECTED)], kinds
    assert [connection for _, connection in h.slow_pulses] == [0, 1] and h.drop_pulses == 9


@cocotb.test()
async def reopen_on_last_beat(dut):
    """A reopen in the cycle the last beat leaves, with a backlog in the RAM and the prefetch."""
    h = Harness(dut)
    rng = ame_tb.rng("egress-last-beat")
    await h.reset(high_water=224)
    for backlog in (0, 1, 2, 3, 9):
        h.pause(True)
        for _ in range(backlog + 1):
            await h.step(random_report(rng))
        for _ in range(4):
            await h.step()
        h.pause(None)
        # Let the report on the wire run to its last beat, then reopen in that cycle
        while not await step_reopen_at_last(h):
            pass
        await h.idle()
        h.check()
        assert h.frames[-1].seq == 1 and h.frames[-1].rtype == Rtype.SESSION

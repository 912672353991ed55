"""ame_fifo against a deque under random push, pop, backpressure and flush."""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import ame_tb


class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.width = int(dut.WIDTH.value)
        self.ram_backed = bool(int(dut.RAM_BACKED.value))
        self.model = deque()
        self.pushes = 0
        self.pops = 0

    async def reset(self):
        dut = self.dut
        dut.flush_i.value = 0
        dut.push_valid_i.value = 0
        dut.push_data_i.value = 0
        dut.pop_ready_i.value = 0
        await ame_tb.start(dut)

    async def cycle(self, push, data, pop, flush=False):
        """Drive one cycle and check it; returns (pushed, popped)."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.push_valid_i.value = int(push)
        dut.push_data_i.value = data
        dut.pop_ready_i.value = int(pop)
        dut.flush_i.value = int(flush)
        await ReadOnly()

        assert int(dut.level_o.value) == len(self.model), (
            f"level {int(dut.level_o.value)} model {len(self.model)}")
        push_ready = bool(dut.push_ready_o.value)
        pop_valid = bool(dut.pop_valid_o.value)
        assert push_ready == (not flush and len(self.model) < self.depth)
        if flush or not self.model:
            assert not pop_valid
        elif not self.ram_backed:
            assert pop_valid
        if pop_valid:
            head = int(dut.pop_data_o.value)
            assert head == self.model[0], f"pop data {head:#x} expected {self.model[0]:#x}"

        pushed = push and push_ready
        popped = pop and pop_valid
        if flush:
            self.model.clear()
        else:
            if popped:
                self.model.popleft()
                self.pops += 1
            if pushed:
                self.model.append(data)
                self.pushes += 1
        return pushed, popped


@cocotb.test()
async def random_traffic(dut):
    harness = Harness(dut)
    rng = ame_tb.rng(f"fifo{harness.depth}x{harness.width}:{harness.ram_backed}")
    await harness.reset()

    # Phases with different push and pop rates fill and drain the FIFO
    full_seen = 0
    empty_seen = 0
    flushes = 0
    for phase in range(40):
        push_rate = rng.choice([0.1, 0.5, 0.9, 1.0])
        pop_rate = rng.choice([0.1, 0.5, 0.9, 1.0])
        for _ in range(rng.randrange(20, max(40, 4 * harness.depth))):
            flush = rng.random() < 0.002
            flushes += flush
            await harness.cycle(rng.random() < push_rate, rng.getrandbits(harness.width),
                                rng.random() < pop_rate, flush)
            full_seen += len(harness.model) == harness.depth
            empty_seen += len(harness.model) == 0

    assert full_seen and empty_seen, f"full seen {full_seen}, empty seen {empty_seen}"
    dut._log.info("%d pushes, %d pops, %d flushes", harness.pushes, harness.pops, flushes)


@cocotb.test()
async def fill_and_drain(dut):
    harness = Harness(dut)
    rng = ame_tb.rng("fill")
    await harness.reset()

    # Fill until push_ready drops
    for _ in range(harness.depth + 8):
        await harness.cycle(True, rng.getrandbits(harness.width), False)
    assert len(harness.model) == harness.depth

    # Drain, allowing the RAM output stage time to refill
    for _ in range(3 * harness.depth + 8):
        await harness.cycle(False, 0, True)
    assert not harness.model

    # Flush with a full FIFO
    for _ in range(harness.depth):
        await harness.cycle(True, rng.getrandbits(harness.width), False)
    await harness.cycle(True, 0, True, flush=True)
    await harness.cycle(False, 0, True)
    assert not harness.model


@cocotb.test()
async def full_rate(dut):
    """One push and one pop every cycle, from empty and from half full."""
    harness = Harness(dut)
    rng = ame_tb.rng("rate")
    await harness.reset()

    for backlog in (0, harness.depth // 2):
        for _ in range(backlog):
            await harness.cycle(True, rng.getrandbits(harness.width), False)
        for _ in range(8):
            await harness.cycle(True, rng.getrandbits(harness.width), True)
        stalls = 0
        for _ in range(4 * harness.depth):
            pushed, popped = await harness.cycle(True, rng.getrandbits(harness.width), True)
            stalls += (not pushed) + (not popped)
        assert stalls == 0, f"{stalls} stalls at full rate with backlog {backlog}"
        await harness.cycle(False, 0, False, flush=True)

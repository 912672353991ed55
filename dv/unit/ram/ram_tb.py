"""Random traffic on ame_ram_sp checked against a dictionary."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import ame_tb

CYCLES = 4000


@cocotb.test()
async def random_traffic(dut):
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    rng = ame_tb.rng(f"ram{depth}x{width}")
    dut.req_i.value = 0
    dut.we_i.value = 0
    dut.addr_i.value = 0
    dut.wdata_i.value = 0
    await ame_tb.start(dut, reset=None)

    # A few hot addresses give read-after-write hits in a large array
    hot = [rng.randrange(depth) for _ in range(8)] + [0, depth - 1]
    memory = {}
    expected = None
    held = None
    reads = 0
    checked = 0

    for _ in range(CYCLES):
        await FallingEdge(dut.clk_i)
        kind = rng.random()
        address = rng.choice(hot) if rng.random() < 0.6 else rng.randrange(depth)
        if kind < 0.4:
            data = rng.getrandbits(width)
            dut.req_i.value = 1
            dut.we_i.value = 1
            dut.addr_i.value = address
            dut.wdata_i.value = data
            memory[address] = data
            read = None
        elif kind < 0.8:
            dut.req_i.value = 1
            dut.we_i.value = 0
            dut.addr_i.value = address
            dut.wdata_i.value = rng.getrandbits(width)
            read = address
        else:
            dut.req_i.value = 0
            dut.we_i.value = rng.getrandbits(1)
            dut.addr_i.value = address
            dut.wdata_i.value = rng.getrandbits(width)
            read = None

        await ReadOnly()
        value = dut.rdata_o.value
        if expected is not None:
            assert value.is_resolvable and int(value) == expected, (
                f"rdata {value} expected {expected:#x}")
            checked += 1
        if held is not None:
            assert str(value) == held, "rdata changed without a read"

        # What the next cycle must show
        if read is not None:
            reads += 1
            expected = memory.get(read)
            held = None
        else:
            held = str(value)

    assert checked > CYCLES // 10, f"only {checked} reads were checked"
    dut._log.info("%d reads, %d checked against the model", reads, checked)

"""Level lists on the order store: random insert, unlink and refresh under the bound list checks."""

import collections

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import ame_tb

OPS = ("INSERT", "ICEBERG", "UNLINK", "REFRESH")
OP_WEIGHTS = (4, 2, 4, 3)
CYCLES = 60_000


def position(dut):
    head = int(dut.at_head.value)
    tail = int(dut.at_tail.value)
    if head and tail:
        return "only"
    if head:
        return "head"
    if tail:
        return "tail"
    return "middle"


@cocotb.test()
async def random_lists(dut):
    rng = ame_tb.rng("level-lists")
    handles = int(dut.NumHandles.value)
    lists = int(dut.NumLists.value)
    await ame_tb.start(dut, reset=None)
    done = collections.Counter()
    for _ in range(CYCLES):
        await FallingEdge(dut.clk_i)
        dut.start_i.value = int(rng.random() < 0.7)
        dut.op_i.value = rng.choices(range(len(OPS)), OP_WEIGHTS)[0]
        dut.list_i.value = rng.randrange(lists)
        dut.pick_i.value = rng.randrange(handles)
        dut.session_i.value = rng.randrange(8)
        dut.display_i.value = rng.getrandbits(32)
        dut.ext_link_i.value = rng.getrandbits(14)
        dut.ext_body_i.value = rng.getrandbits(51)
        await ReadOnly()
        if int(dut.finish.value):
            op = OPS[int(dut.op_q.value)]
            kind = "iceberg" if int(dut.is_main_q.value) else "plain"
            where = position(dut) if op in ("UNLINK", "REFRESH") else "tail"
            done[(op, kind, where, int(dut.recycled_q.value))] += 1
    for key, count in sorted(done.items()):
        dut._log.info("%s %s at %s, recycled %d: %d", *key, count)

    # Every kind of change must have been made with recycled handles
    for op, kind, where in (("INSERT", "plain", "tail"), ("ICEBERG", "iceberg", "tail"),
                            ("UNLINK", "plain", "head"), ("UNLINK", "plain", "middle"),
                            ("UNLINK", "plain", "tail"), ("UNLINK", "plain", "only"),
                            ("UNLINK", "iceberg", "head"), ("UNLINK", "iceberg", "middle"),
                            ("UNLINK", "iceberg", "tail"), ("UNLINK", "iceberg", "only"),
                            ("REFRESH", "iceberg", "head"), ("REFRESH", "iceberg", "middle"),
                            ("REFRESH", "iceberg", "tail")):
        assert done[(op, kind, where, 1)] >= 5, f"too few {op} {kind} at {where}"

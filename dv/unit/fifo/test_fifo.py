"""Unit tests of ame_fifo with a flop array and with a RAM body."""

import pytest

import ame_sim

CONFIGS = [
    # depth, width, RAM backed, macro branch
    (2, 8, False, False),
    (5, 16, False, False),
    (16, 32, False, False),
    (8, 24, True, False),
    (64, 40, True, False),
    (256, 224, True, True),
    (64, 256, True, True),
]


@pytest.mark.parametrize(
    "depth,width,ram_backed,macros", CONFIGS,
    ids=[f"{d}x{w}{'-ram' if r else ''}{'-macros' if m else ''}" for d, w, r, m in CONFIGS])
def test_fifo(depth, width, ram_backed, macros):
    ame_sim.run(
        "fifo_tb",
        "ame_fifo",
        ame_sim.rtl("ame_fifo", "ame_ram_sp"),
        parameters={"DEPTH": depth, "WIDTH": width, "RAM_BACKED": int(ram_backed)},
        defines={"AME_SYNTH_MACROS": 1} if macros else {},
        expect_tests=3,
    )

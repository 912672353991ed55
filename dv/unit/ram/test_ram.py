"""Unit tests of ame_ram_sp in the behavioural and the macro branch."""

import subprocess

import pytest

import ame_sim

# Random traffic sizes (depth, width); the macro branch keeps 64x64 in
# flops, maps 2048x39 to one macro and tiles 4096x108 and 1024x76 in depth
# and width.
TRAFFIC = [
    (64, 32),
    (64, 64),
    (128, 64),
    (2048, 39),
    (1024, 76),
    (4096, 108),
    (20, 256),
]

# Every array shape the design uses
SHAPES = [
    (2048, 39), (16384, 15), (16384, 14), (16384, 51), (2048, 64),
    (1024, 76), (4096, 108), (4096, 14), (4096, 32), (4096, 16),
    (128, 64), (64, 256), (256, 224), (128, 448), (32, 512), (64, 64),
]


@pytest.mark.parametrize("macros", [False, True], ids=["behavioural", "macros"])
@pytest.mark.parametrize("depth,width", TRAFFIC, ids=[f"{d}x{w}" for d, w in TRAFFIC])
def test_ram_traffic(depth, width, macros):
    ame_sim.run(
        "ram_tb",
        "ame_ram_sp",
        ame_sim.rtl("ame_ram_sp"),
        parameters={"DEPTH": depth, "WIDTH": width},
        defines={"AME_SYNTH_MACROS": 1} if macros else {},
        expect_tests=1,
    )


@pytest.mark.parametrize("macros", [False, True], ids=["behavioural", "macros"])
@pytest.mark.parametrize("depth,width", SHAPES, ids=[f"{d}x{w}" for d, w in SHAPES])
def test_ram_elaborates(depth, width, macros):
    sources = ame_sim.rtl("ame_ram_sp")
    defines = []
    if macros:
        sources += ame_sim.macro_models()
        defines = ["-DAME_SYNTH_MACROS"]
    command = [
        str(ame_sim.VERILATOR), "--lint-only", "-Wall", f"-I{ame_sim.RTL}",
        "--top-module", "ame_ram_sp", f"-GDEPTH={depth}", f"-GWIDTH={width}",
        *defines, *map(str, sources),
    ]
    result = subprocess.run(command, capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr

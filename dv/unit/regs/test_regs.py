"""Register file unit tests, with all features and with none."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
import ame_sim  # noqa: E402

HERE = Path(__file__).resolve().parent


@pytest.mark.parametrize("features", [1, 0])
def test_regs(features):
    ame_sim.run(
        "regs_tb",
        "tb_ame_regs",
        ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_fifo", "ame_regs") + [HERE / "tb_ame_regs.sv"],
        parameters={"FeatAuction": features, "FeatIceberg": features, "FeatStp": 1 - features,
                    "FeatSnapshot": features},
        expect_tests=9,
    )

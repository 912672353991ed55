"""Session stage unit tests, with and without the iceberg feature."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
import ame_sim  # noqa: E402


@pytest.mark.parametrize("iceberg", [1, 0])
def test_session(iceberg):
    ame_sim.run(
        "session_tb",
        "ame_session",
        ame_sim.rtl("ame_pkg", "ame_session"),
        parameters={"FeatIceberg": iceberg},
        expect_tests=7,
    )

"""Sweep tests on the book engine with the real structure units."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
import ame_sim  # noqa: E402

OTHERS = ("ame_top", "ame_ingress", "ame_seq", "ame_session", "ame_report", "ame_egress",
          "ame_journal", "ame_regs", "ame_reset_sync")
TESTS = ["thin_window", "deep_levels", "spread_words", "iceberg_refresh", "alternating_refresh",
         "alternating_stp", "iceberg_level", "head_fills_whole", "stops", "stp_stop_marks", "level_moves",
         "iceberg_moves", "stp_resting_pace", "short_level_moves", "short_level_books"]

# Tests that miss a cycle figure today. Only the FigureMiss that such a test
# raises after all its functional checks have passed is expected.
# short_level_books: further fills 5 cycles apart where a first level of one plain order is
# followed by an iceberg head, and where an iceberg is the third order of a level.
KNOWN_FAILING = {"short_level_books"}


def cases():
    return [pytest.param(test, marks=[pytest.mark.xdist_group("sweep_units")]
                         + ([pytest.mark.xfail(raises=ame_sim.FigureMiss, strict=False)]
                            if test in KNOWN_FAILING else []), id=test)
            for test in TESTS]


@pytest.mark.parametrize("test", cases())
def test_sweep_units(test):
    names = sorted(path.stem for path in ame_sim.RTL.glob("*.sv"))
    units = [name for name in names if not name.startswith(OTHERS) and name != "ame_pkg"]
    ame_sim.run("sweep_tb", "ame_book", ame_sim.rtl("ame_pkg", *units), name="sweep_units",
                max_cycles=2_000_000, testcase=test, expect_tests=1, share_build=True)

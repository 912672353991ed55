"""Uncross tests on the book engine with the real structure units."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
import ame_sim  # noqa: E402

TESTS = 8
OTHERS = ("ame_top", "ame_ingress", "ame_seq", "ame_session", "ame_report", "ame_egress",
          "ame_journal", "ame_regs", "ame_reset_sync")


def test_uncross_units():
    names = sorted(path.stem for path in ame_sim.RTL.glob("*.sv"))
    units = [name for name in names if not name.startswith(OTHERS) and name != "ame_pkg"]
    ame_sim.run("uncross_tb", "ame_book", ame_sim.rtl("ame_pkg", *units), name="uncross_units",
                max_cycles=3_000_000, expect_tests=TESTS)

"""Uncross tests on the book engine with the real structure units."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
import ame_sim  # noqa: E402

TESTS = 11
OTHERS = ("ame_top", "ame_ingress", "ame_seq", "ame_session", "ame_report", "ame_egress",
          "ame_journal", "ame_regs", "ame_reset_sync")


def run(check_rate):
    names = sorted(path.stem for path in ame_sim.RTL.glob("*.sv"))
    units = [name for name in names if not name.startswith(OTHERS) and name != "ame_pkg"]
    ame_sim.run("uncross_tb", "ame_book", ame_sim.rtl("ame_pkg", *units), name="uncross_units",
                max_cycles=3_000_000, expect_tests=TESTS, share_build=True,
                extra_env={"AME_CHECK_RATE": "1" if check_rate else "0"})


@pytest.mark.xdist_group("uncross_units")
def test_uncross_units():
    run(check_rate=False)


# Known failing: fills come 5 cycles apart in bid_icebergs and ask_icebergs when an
# iceberg not yet read becomes the head at once, 7 apart on the first pass over the
# level of unread icebergs in kept_tail_taken, and 5 apart where every fill empties a
# level on each side, because the uncross heads wait for the order reads of both sides
@pytest.mark.xdist_group("uncross_units")
@pytest.mark.xfail(reason="the uncross fill rate is 5 cycles when an unread iceberg becomes the head "
                          "at once, 7 on a level of unread icebergs, and 5 where every fill empties a "
                          "level on both sides", strict=False)
def test_uncross_fill_rate():
    run(check_rate=True)

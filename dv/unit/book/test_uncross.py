"""Uncross tests on the book engine with the real structure units."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
import ame_sim  # noqa: E402

TESTS = ["one_order_levels", "deep_levels", "bid_icebergs", "ask_icebergs", "kept_tail_taken", "keep_full",
         "iceberg_behind_level", "icebergs_done", "self_fill", "whole_window", "interruption_end", "random_books"]
OTHERS = ("ame_top", "ame_ingress", "ame_seq", "ame_session", "ame_report", "ame_egress",
          "ame_journal", "ame_regs", "ame_reset_sync")

# Tests that miss the fill rate today. Only the FigureMiss that such a test
# raises after all its outcomes have been checked is expected.
ICEBERGS_DONE = ("the fill after one that ends an iceberg on each side comes 5 cycles later, because the four frees "
                 "and the read it needs share the store port")
KNOWN_FAILING = {"icebergs_done": ICEBERGS_DONE}


def run(check_rate, test=None):
    names = sorted(path.stem for path in ame_sim.RTL.glob("*.sv"))
    units = [name for name in names if not name.startswith(OTHERS) and name != "ame_pkg"]
    ame_sim.run("uncross_tb", "ame_book", ame_sim.rtl("ame_pkg", *units), name="uncross_units",
                max_cycles=3_000_000, testcase=test, expect_tests=1 if test else len(TESTS), share_build=True,
                run_name=f"rate_{test}" if test else "run_all",
                extra_env={"AME_CHECK_RATE": "1" if check_rate else "0"})


@pytest.mark.xdist_group("uncross_units")
def test_uncross_units():
    run(check_rate=False)


def rate_cases():
    return [pytest.param(test, marks=[pytest.mark.xdist_group("uncross_units")]
                         + ([pytest.mark.xfail(reason=KNOWN_FAILING[test], raises=ame_sim.FigureMiss, strict=False)]
                            if test in KNOWN_FAILING else []), id=test)
            for test in TESTS]


# Each test again with the fill rate checked last
@pytest.mark.parametrize("test", rate_cases())
def test_uncross_fill_rate(test):
    run(check_rate=True, test=test)

"""Unit tests of the uncross price search."""

import ame_sim

TESTS = 5


def test_auction():
    ame_sim.run(
        "auction_tb",
        "ame_auction",
        ame_sim.rtl("ame_pkg", "ame_auction"),
        max_cycles=1_000_000,
        expect_tests=TESTS,
    )

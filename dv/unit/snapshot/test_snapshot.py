"""Unit tests of the depth snapshot engine."""

import ame_sim


def test_snapshot():
    ame_sim.run(
        "snapshot_tb",
        "ame_match_snapshot",
        ame_sim.rtl("ame_pkg", "ame_match_snapshot"),
        max_cycles=1_000_000,
        expect_tests=3,
    )

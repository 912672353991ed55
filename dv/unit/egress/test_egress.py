"""Unit tests of the egress queue."""

import ame_sim


def test_egress():
    ame_sim.run(
        "egress_tb",
        "ame_egress",
        ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_egress"),
        expect_tests=4,
    )

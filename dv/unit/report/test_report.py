"""Unit tests of the report generator, with every option and without the auction and snapshot."""

import ame_sim

SOURCES = ("ame_pkg", "ame_fifo", "ame_ram_sp", "ame_report")


def test_report():
    ame_sim.run(
        "report_tb",
        "ame_report",
        ame_sim.rtl(*SOURCES),
        parameters={"FeatAuction": 1, "FeatSnapshot": 1},
        expect_tests=9,
    )


def test_report_reduced():
    """Only the random streams, which leave out the auction and snapshot outcomes here."""
    ame_sim.run(
        "report_tb",
        "ame_report",
        ame_sim.rtl(*SOURCES),
        parameters={"FeatAuction": 0, "FeatSnapshot": 0},
        testcase="random_streams",
        extra_env={"AME_FEAT_AUCTION": "0", "AME_FEAT_SNAPSHOT": "0"},
        expect_tests=1,
    )

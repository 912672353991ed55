"""Unit tests of the report generator."""

import ame_sim


def test_report():
    ame_sim.run(
        "report_tb",
        "ame_report",
        ame_sim.rtl("ame_pkg", "ame_fifo", "ame_ram_sp", "ame_report"),
        expect_tests=5,
    )

"""Unit tests of the journal and market data outputs."""

import ame_sim


def test_journal():
    ame_sim.run(
        "journal_tb",
        "ame_journal",
        ame_sim.rtl("ame_pkg", "ame_fifo", "ame_ram_sp", "ame_journal"),
        expect_tests=6,
    )

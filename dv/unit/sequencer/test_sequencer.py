"""Unit tests of ame_sequencer."""

import ame_sim

SOURCES = ame_sim.rtl("ame_pkg", "ame_fifo", "ame_seq_tick", "ame_seq_event_queue",
                      "ame_sequencer")


def test_sequencer():
    ame_sim.run("sequencer_tb", "ame_sequencer", SOURCES, expect_tests=15)

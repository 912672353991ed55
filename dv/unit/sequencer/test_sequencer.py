"""Unit tests of ame_sequencer."""

import pytest

import ame_sim

SOURCES = ame_sim.rtl("ame_pkg", "ame_fifo", "ame_seq_tick", "ame_seq_event_queue",
                      "ame_sequencer")
TESTS = ["random_order_two_timings", "equal_stamps_rotate", "throughput", "death_releases_tied_port",
         "port_leave", "timer_ticks", "ticks_interleave_with_ports", "tick_minimum_interval",
         "tick_interval_changes", "commands_and_requests", "reset_mid_traffic",
         "silence_bound_written_while_live", "enable_view_follows_writes", "enable_write_in_death_cycle",
         "requests_into_full_queue", "tick_races", "stale_slow_consumer"]

# Tests that miss a cycle figure today. Only the FigureMiss that such a test
# raises after all its functional checks have passed is expected.
KNOWN_FAILING = set()


def cases():
    return [pytest.param(test, marks=[pytest.mark.xdist_group("sequencer")]
                         + ([pytest.mark.xfail(raises=ame_sim.FigureMiss, strict=False)]
                            if test in KNOWN_FAILING else []), id=test)
            for test in TESTS]


@pytest.mark.parametrize("test", cases())
def test_sequencer(test):
    ame_sim.run("sequencer_tb", "ame_sequencer", SOURCES, testcase=test, expect_tests=1, share_build=True)

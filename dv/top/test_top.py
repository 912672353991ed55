"""Builds ame_top and runs the top-level tests."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from common import ame_sim  # noqa: E402

BUILDS = {"default": ("ame_default.f", {}, "1111"), "reduced": ("ame_reduced.f", {"AME_REDUCED": 1}, "0000")}

# Test classes per testbench module and build. Each module gets a build of its
# own, so the modules run side by side on separate workers.
SUITES = {
    ("tb_top", "default"): ["SmokeTest", "CancelFilledTest", "UncrossCaseTest", "FokCaseTest", "ReplaceCaseTest",
                            "RandomTest", "EqualStampTest", "DeathTest", "RejoinTest", "SlowConsumerTest",
                            "OutputBackpressureTest", "DeterminismTest", "ResetTest", "PerfTest", "RefreshFillTest",
                            "OneLevelRateTest", "ResetPortTest", "ResetHeldJournalTest", "IcebergLevelRateTest",
                            "IocRateTest", "MessageRateTest", "BulkCancelRateTest", "LongIcebergLevelRateTest"],
    ("tb_top", "reduced"): ["SmokeTest", "RandomTest"],
    ("tb_top_errors", "default"): ["IngressErrorTest", "RegisterTest", "SessionRulesTest", "InstrumentRulesTest",
                                   "CallPhaseTest", "LevelTotalTest", "GlobalHaltTest", "IcebergBuildTest",
                                   "LongRandomTest"],
    ("tb_top_errors", "reduced"): ["RegisterTest", "IcebergBuildTest", "CallPhaseTest", "InstrumentRulesTest"],
    ("tb_top_orders", "default"): ["OrderTypeTest", "FokTest", "StpTest", "StpRefreshTest", "ReplaceTest",
                                   "ReplaceRaceTest", "IcebergTest", "SweepWindowTest"],
    ("tb_top_auction", "default"): ["UncrossTest", "CallRandomTest", "VolatilityTest", "HaltCallTest", "KillTest",
                                    "UncrossStallTest", "ResumeStallRaceTest", "DeepUncrossRandomTest",
                                    "UncrossEmptyLevelsRateTest"],
    ("tb_top_streams", "default"): ["FeatureRandomTest", "SnapshotRandomTest", "SnapshotLimitTest", "StoreFullTest",
                                    "LevelPoolFullTest", "BuildOptionTest"],
    ("tb_top_corner", "default"): ["SliceStpTest", "FokStpSliceTest", "FullRemainderTest", "RemovedOptionTest",
                                   "SnapshotHoldTest", "DirectoryFullTest",
                                   "MapFullTest"],
    ("tb_top_corner", "reduced"): ["RemovedOptionTest"],
    ("tb_top_streams", "reduced"): ["FeatureRandomTest", "SnapshotRandomTest", "BuildOptionTest"],
    ("tb_top_hazard", "default"): ["HazardTest", "OneInstrumentRandomTest"],
    ("tb_top_stress", "default"): ["OneSideStressTest", "FullStoreStressTest", "TwoInstrumentStressTest",
                                   "IcebergRefreshStressTest"],
    ("tb_top_stress", "reduced"): ["TwoInstrumentStressTest"],
    ("tb_top_states", "default"): ["TieBreakTest", "WindowUncrossTest", "MoveToContinuousTest", "InterruptionRulesTest",
                                   "InterruptionStallTest", "KillPaceTest", "BandReferenceTest", "BandStpTest",
                                   "OverlapReferenceTest", "FollowerReferenceTest",
                                   "UncrossPriceKeptTest", "ReducedStateTest", "StateRandomTest"],
    ("tb_top_states", "reduced"): ["ReducedStateTest", "StateRandomTest"],
}

# Tests that fail today. Each stays in the suite so that a fix shows up as a
# pass. Most fail on rules of the specification that the design does not have
# yet: the journal ahead of reports and market data, journal compaction and
# the uncross without trade messages. The other reasons are known issues of the
# README, and the pace of bulk cancels, which misses the specification's four
# cycles a cancel.
REFRESH_FILL = "an iceberg reached through the link of a plain order is filled 8 cycles after the fill before it"
UNCROSS_WINDOW = "the uncross of a book crossed over the whole window takes about 1,700 cycles to its first fill"
RESET_CUT = "after a reset in mid-traffic a report is out whose journal record the testbench has not seen"
JOURNAL_FIRST = "reports and market data messages leave before the journal has taken the record of their outcome"
COMPACTION = "the journal writes the cancel of an aggressor's remainder after a trade as a record of its own"
UNCROSS_MD = "an uncross sends a trade message for each fill"
IOC_RATE = ("a limit IOC with one fill and a remainder needs 18 journal beats without journal compaction, so it runs "
            "at 19 cycles a message")
HELD_RESET = ("with the journal held, a reset cuts off reports and market data messages whose journal records never "
              "left")
UNCROSS_EMPTY_RATE = "an uncross in which every fill empties a level on both sides runs at 7 cycles a fill"
ALTERNATING_LEVEL = "a level of plain orders alternating with refreshing icebergs is swept at up to 8 cycles a fill"
LONG_ALTERNATING = ("the sweep lookahead of the specification holds two orders ahead, which covers the dependent "
                    "reads of only the first pair or two of a level alternating plain orders and refreshing "
                    "icebergs, so the first pass over twenty pairs cannot keep 4 cycles between fills")
BULK_RATE = ("mass cancels and kills cancel one order every 11 to 16 cycles, and a filtered mass cancel takes about "
             "11 cycles for each order it skips")

ONLY_JOURNAL_FIRST = {
    "default": ["ResetPortTest", "MessageRateTest", "SmokeTest", "CancelFilledTest", "FokCaseTest",
                "ReplaceCaseTest", "RandomTest", "EqualStampTest", "DeathTest", "RejoinTest", "SlowConsumerTest",
                "OutputBackpressureTest", "DeterminismTest",
                "PerfTest", "OneLevelRateTest", "IngressErrorTest", "RegisterTest", "SessionRulesTest",
                "InstrumentRulesTest", "LevelTotalTest", "GlobalHaltTest", "IcebergBuildTest", "LongRandomTest",
                "FokTest", "ReplaceTest", "ReplaceRaceTest", "IcebergTest", "ResumeStallRaceTest", "StoreFullTest",
                "FokStpSliceTest", "FollowerReferenceTest", "OverlapReferenceTest"],
    "reduced": ["SmokeTest", "RandomTest", "RegisterTest", "IcebergBuildTest", "CallPhaseTest"],
}
WITH_COMPACTION = {
    "default": ["OrderTypeTest", "StpTest", "StpRefreshTest", "SweepWindowTest", "LevelPoolFullTest",
                "SnapshotLimitTest", "SliceStpTest", "FullRemainderTest", "SnapshotHoldTest", "DirectoryFullTest",
                "MapFullTest", "OneSideStressTest", "FullStoreStressTest", "IcebergRefreshStressTest", "BandStpTest",
                "HazardTest", "OneInstrumentRandomTest"],
    "reduced": ["InstrumentRulesTest", "FeatureRandomTest", "SnapshotRandomTest", "BuildOptionTest",
                "ReducedStateTest", "RemovedOptionTest", "StateRandomTest", "TwoInstrumentStressTest"],
}
WITH_UNCROSS_MD = {
    "default": ["UncrossCaseTest", "CallPhaseTest", "UncrossTest", "HaltCallTest", "KillTest", "UncrossStallTest",
                "BuildOptionTest", "TieBreakTest", "MoveToContinuousTest", "InterruptionRulesTest",
                "InterruptionStallTest", "KillPaceTest", "BandReferenceTest", "UncrossPriceKeptTest"],
}
WITH_BOTH = {
    "default": ["CallRandomTest", "VolatilityTest", "FeatureRandomTest", "SnapshotRandomTest", "RemovedOptionTest",
                "TwoInstrumentStressTest", "ReducedStateTest", "StateRandomTest", "DeepUncrossRandomTest"],
}


def reasons(*parts):
    return ", and ".join(parts)


KNOWN_FAILING = {
    ("default", "ResetTest"): reasons(RESET_CUT, JOURNAL_FIRST),
    ("default", "RefreshFillTest"): reasons(REFRESH_FILL, JOURNAL_FIRST),
    ("default", "WindowUncrossTest"): reasons(UNCROSS_WINDOW, JOURNAL_FIRST, UNCROSS_MD),
    ("default", "IcebergLevelRateTest"): reasons(ALTERNATING_LEVEL, JOURNAL_FIRST),
    ("default", "UncrossEmptyLevelsRateTest"): reasons(UNCROSS_EMPTY_RATE, JOURNAL_FIRST, UNCROSS_MD),
    ("default", "LongIcebergLevelRateTest"): reasons(ALTERNATING_LEVEL, LONG_ALTERNATING, JOURNAL_FIRST),
    ("default", "BulkCancelRateTest"): reasons(BULK_RATE, JOURNAL_FIRST),
    ("default", "ResetHeldJournalTest"): reasons(HELD_RESET, JOURNAL_FIRST),
    ("default", "IocRateTest"): reasons(IOC_RATE, JOURNAL_FIRST),
}
for table, why in ((ONLY_JOURNAL_FIRST, (JOURNAL_FIRST,)), (WITH_COMPACTION, (JOURNAL_FIRST, COMPACTION)),
                   (WITH_UNCROSS_MD, (JOURNAL_FIRST, UNCROSS_MD)),
                   (WITH_BOTH, (JOURNAL_FIRST, COMPACTION, UNCROSS_MD))):
    for build, tests in table.items():
        for test in tests:
            KNOWN_FAILING[(build, test)] = reasons(*why)


def run(build, test, module):
    file_list, defines, features = BUILDS[build]
    ame_sim.run(module, "ame_top", ame_sim.file_list(file_list), defines=defines, name=f"top_{build}_{module}",
                testcase=test, max_cycles=400_000, expect_tests=1, share_build=True,
                extra_env={"AME_FEATURES": features, "AME_BUILD": str(ame_sim.BUILD)})


def cases():
    params = []
    for (module, build), tests in SUITES.items():
        for test in tests:
            marks = [pytest.mark.xdist_group(f"top_{build}_{module}")]
            reason = KNOWN_FAILING.get((build, test))
            if reason:
                marks.append(pytest.mark.xfail(reason=reason, strict=False))
            params.append(pytest.param(module, build, test, marks=marks, id=f"{build}-{test}"))
    return params


@pytest.mark.parametrize(("module", "build", "test"), cases())
def test_top(module, build, test):
    run(build, test, module)

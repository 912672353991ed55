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
                            "ReconnectInHoldTest", "SlowNoticeHeldJournalTest", "OutputBackpressureTest", "DeterminismTest", "ResetTest", "PerfTest", "RefreshFillTest",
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
                                   "IcebergRefreshStressTest", "ShortLevelSweepTest", "ShortLevelCallTest"],
    ("tb_top_stress", "reduced"): ["TwoInstrumentStressTest", "ShortLevelSweepTest"],
    ("tb_top_states", "default"): ["TieBreakTest", "WindowUncrossTest", "MoveToContinuousTest", "InterruptionRulesTest",
                                   "InterruptionStallTest", "KillPaceTest", "BandReferenceTest", "BandStpTest",
                                   "OverlapReferenceTest", "FollowerReferenceTest",
                                   "UncrossPriceKeptTest", "ReducedStateTest", "StateRandomTest", "RecordWriteTest"],
    ("tb_top_states", "reduced"): ["ReducedStateTest", "StateRandomTest"],
    ("tb_top_sessions", "default"): ["ReconnectHeldJournalTest", "SlowConsumerResetTest", "FullSessionBulkRateTest"],
    ("tb_top_spec", "default"): ["FokPassTimeTest", "SnapshotTimeTest", "MarketDataStallTest", "LeavingPortTest"],
    ("tb_top_spec2", "default"): ["ReportLatencyTest", "StaleHeartbeatTest", "KillReconnectTest", "TimerRulesTest"],
    ("tb_top_soak", "default"): ["SessionMixRandomTest"],
    ("tb_top_soak", "reduced"): ["SessionMixRandomTest"],
    ("tb_top_rates", "default"): ["MixedLevelRateTest", "IcebergOnlyLevelRateTest", "UncrossIcebergRateTest",
                                   "RemainderSweepRateTest"],
    ("tb_top_shapes", "default"): ["RandomShapeRateTest"],
    ("tb_top_bounds", "default"): ["RejectInstrumentTest", "BulkCancelPaceTest", "SweepLastFillTest",
                                   "SweepStpStopTest", "UncrossSecondFillTest", "UncrossKilledBookTest",
                                   "SweepLevelMoveTest", "SweepIcebergMoveTest"],
    ("tb_top_reset_ops", "default"): ["UncrossResetTest", "MassCancelResetTest", "HeldSweepResetTest",
                                      "SessionKillResetTest"],
    ("tb_top_reset_ops", "reduced"): ["MassCancelResetTest", "HeldSweepResetTest", "SessionKillResetTest"],
    ("tb_top_review", "default"): ["StpStopLastFillTest", "UncrossIcebergEndsTest"],
    ("tb_top_uncross_pace", "default"): ["UncrossOneSideEndsTest", "UncrossEndsLevelsTest", "UncrossLastSliceTest",
                                         "UncrossMixedEndsTest", "UncrossPartialEndTest", "UncrossHandleOrderTest",
                                         "SweepHandleOrderTest"],
    ("tb_top_refusals", "default"): ["MapRefusalTest", "DirectoryRefusalTest", "StoreRefusalTest", "FreedLevelTest"],
    ("tb_top_refusals", "reduced"): ["MapRefusalTest", "DirectoryRefusalTest", "StoreRefusalTest", "FreedLevelTest"],
    ("tb_top_pace", "default"): ["StpIcebergStopTest", "StpDeepLevelStopTest", "StpAskStopTest", "StpRestingMoveTest",
                                 "IcebergMoveTest", "RefreshedIcebergMoveTest", "ShortLevelChainTest",
                                 "GapLastFillTest", "PlainLevelMoveTest"],
    ("tb_top_pace", "reduced"): ["GapLastFillTest", "PlainLevelMoveTest"],
    ("tb_top_move_pace", "default"): ["IcebergAfterShortLevelTest", "FillBeforeRestingCancelTest",
                                      "RestingCancelMoveTest", "ShortBookPaceRandomTest"],
}

# Tests that miss a cycle figure today. Each is a known issue of the README,
# and stays in the suite so that a fix shows up as a pass. Only the FigureMiss
# that a test raises after all its functional checks have passed is expected;
# any other failure of these tests fails.
MIXED_LEVEL = ("a level mixing plain orders, refreshing icebergs and orders of the aggressor's STP group has further "
               "fills 5 cycles apart at the book output where a plain order is followed by an iceberg")
RANDOM_SHAPES = ("random book shapes give further fills up to 5 cycles apart on the journal port in continuous "
                 "trading and up to 6 in the uncross, in the shapes of the other known failures")
KNOWN_FAILING = {
    ("default", "MixedLevelRateTest"): MIXED_LEVEL,
    ("default", "RandomShapeRateTest"): RANDOM_SHAPES,
    ("default", "UncrossIcebergEndsTest"): "uncross fills that each end an iceberg on both sides with an unread iceberg "
                                           "behind each head come up to 9 cycles apart, because each "
                                           "fill needs four frees and four reads on the one store port",
    ("default", "UncrossOneSideEndsTest"): "uncross fills that each end a one-lot iceberg on one side and a one-lot "
                                           "plain order on the other come up to 7 cycles apart on the journal port "
                                           "when the bids are the icebergs and up to 6 when the asks are",
    ("default", "UncrossEndsLevelsTest"): "uncross fills that each end a one-lot iceberg on both sides, over four "
                                          "levels of three a side, come up to 9 cycles apart on the journal port",
    ("default", "UncrossLastSliceTest"): "uncross fills that end the last one-lot slices of icebergs on both sides, "
                                         "one after another, and then move to a level of unread icebergs come up to "
                                         "8 cycles apart on the journal port",
    ("default", "UncrossMixedEndsTest"): "uncross fills over levels that mix ending one-lot icebergs with plain "
                                         "orders come up to 8 cycles apart on the journal port",
    ("default", "UncrossPartialEndTest"): "uncross fills that end one-lot icebergs on both sides ahead of a plain "
                                          "order filled in part come up to 9 cycles apart on the journal port, with "
                                          "the plain order on either side",
}


# Tests whose stimulus is drawn from the run seed. Besides the suite's own
# power-up seed they run on two more, 2 and 3, whose power-up states stopped
# the top-level runs before the assertions waited for the first reset.
RANDOM_TESTS = ["RandomTest", "LongRandomTest", "CallRandomTest", "DeepUncrossRandomTest", "FeatureRandomTest",
                "SnapshotRandomTest", "OneInstrumentRandomTest", "StateRandomTest", "SessionMixRandomTest",
                "ShortLevelSweepTest", "ShortLevelCallTest", "ShortBookPaceRandomTest"]
POWER_UP_SEEDS = [2, 3]


# Level-list checks bound into the book engine
LIST_CHECKS = [ame_sim.ROOT / "formal" / "ame_book_list_check.sv", ame_sim.ROOT / "formal" / "ame_book_list_bind.sv"]


def group(build, module, sim_seed):
    """Build folder and worker group of a run. The runs on another power-up seed share one build of their own."""
    return f"top_{build}_{module}" if sim_seed is None else f"top_{build}_power_up_{sim_seed}"


def run(build, test, module, sim_seed=None):
    file_list, defines, features = BUILDS[build]
    ame_sim.run(module, "ame_top", ame_sim.file_list(file_list) + LIST_CHECKS, defines=defines,
                name=group(build, module, sim_seed), testcase=test, max_cycles=400_000, expect_tests=1,
                share_build=True, sim_seed=sim_seed,
                extra_env={"AME_FEATURES": features, "AME_BUILD": str(ame_sim.BUILD)})


def cases():
    params = []
    for (module, build), tests in SUITES.items():
        for test in tests:
            reason = KNOWN_FAILING.get((build, test))
            for sim_seed in [None] + (POWER_UP_SEEDS if test in RANDOM_TESTS else []):
                marks = [pytest.mark.xdist_group(group(build, module, sim_seed))]
                if reason:
                    marks.append(pytest.mark.xfail(reason=reason, raises=ame_sim.FigureMiss, strict=False))
                name = f"{build}-{test}" if sim_seed is None else f"{build}-{test}-power-up-{sim_seed}"
                params.append(pytest.param(module, build, test, sim_seed, marks=marks, id=name))
    return params


@pytest.mark.parametrize(("module", "build", "test", "sim_seed"), cases())
def test_top(module, build, test, sim_seed):
    run(build, test, module, sim_seed)

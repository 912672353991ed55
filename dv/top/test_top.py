"""Builds ame_top and runs the top-level tests."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from common import ame_sim  # noqa: E402

TESTS = ["SmokeTest", "CancelFilledTest", "UncrossCaseTest", "FokCaseTest", "ReplaceCaseTest", "RandomTest",
         "EqualStampTest", "DeathTest", "RejoinTest", "SlowConsumerTest", "OutputBackpressureTest", "DeterminismTest",
         "ResetTest", "PerfTest"]
REDUCED_TESTS = ["SmokeTest", "RandomTest"]
CHECK_TESTS = ["IngressErrorTest", "RegisterTest", "SessionRulesTest", "InstrumentRulesTest", "CallPhaseTest",
               "LevelTotalTest", "GlobalHaltTest", "IcebergBuildTest", "LongRandomTest"]
REDUCED_CHECK_TESTS = ["RegisterTest", "IcebergBuildTest", "CallPhaseTest", "InstrumentRulesTest"]
ORDER_TESTS = ["OrderTypeTest", "FokTest", "StpTest", "StpRefreshTest", "ReplaceTest", "ReplaceRaceTest", "IcebergTest",
               "SweepWindowTest"]
AUCTION_TESTS = ["UncrossTest", "CallRandomTest", "VolatilityTest", "HaltCallTest", "KillTest", "UncrossStallTest",
                 "ResumeStallRaceTest"]
STREAM_TESTS = ["FeatureRandomTest", "SnapshotRandomTest", "SnapshotLimitTest", "StoreFullTest", "LevelPoolFullTest",
                "BuildOptionTest"]
REDUCED_STREAM_TESTS = ["FeatureRandomTest", "SnapshotRandomTest", "SnapshotLimitTest", "BuildOptionTest"]
BUILDS = {"default": ("ame_default.f", {}, "1111"), "reduced": ("ame_reduced.f", {"AME_REDUCED": 1}, "0000")}


def run(build, test, module="tb_top"):
    file_list, defines, features = BUILDS[build]
    ame_sim.run(module, "ame_top", ame_sim.file_list(file_list), defines=defines, name=f"top_{build}",
                testcase=test, max_cycles=400_000, expect_tests=1, share_build=True,
                extra_env={"AME_FEATURES": features, "AME_BUILD": str(ame_sim.BUILD)})


@pytest.mark.xdist_group("top_default")
@pytest.mark.parametrize("test", TESTS)
def test_default(test):
    run("default", test)


@pytest.mark.xdist_group("top_reduced")
@pytest.mark.parametrize("test", REDUCED_TESTS)
def test_reduced(test):
    run("reduced", test)


@pytest.mark.xdist_group("top_default")
@pytest.mark.parametrize("test", CHECK_TESTS)
def test_default_checks(test):
    run("default", test, "tb_top_errors")


@pytest.mark.xdist_group("top_reduced")
@pytest.mark.parametrize("test", REDUCED_CHECK_TESTS)
def test_reduced_checks(test):
    run("reduced", test, "tb_top_errors")


@pytest.mark.xdist_group("top_default")
@pytest.mark.parametrize("test", ORDER_TESTS)
def test_default_orders(test):
    run("default", test, "tb_top_orders")


@pytest.mark.xdist_group("top_default")
@pytest.mark.parametrize("test", AUCTION_TESTS)
def test_default_auction(test):
    run("default", test, "tb_top_auction")


@pytest.mark.xdist_group("top_default")
@pytest.mark.parametrize("test", STREAM_TESTS)
def test_default_streams(test):
    run("default", test, "tb_top_streams")


@pytest.mark.xdist_group("top_reduced")
@pytest.mark.parametrize("test", REDUCED_STREAM_TESTS)
def test_reduced_streams(test):
    run("reduced", test, "tb_top_streams")

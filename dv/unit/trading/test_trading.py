"""Unit tests of ame_trading_ctrl, with and without the auction and iceberg options."""

import pytest

import ame_sim

TESTS = 8


@pytest.mark.parametrize("auction,iceberg", [(1, 1), (0, 1), (1, 0)])
def test_trading(auction, iceberg):
    ame_sim.run(
        "trading_tb",
        "ame_trading_ctrl",
        ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_init_counter", "ame_trading_ctrl"),
        parameters={"FeatAuction": auction, "FeatIceberg": iceberg},
        extra_env={"AME_FEAT_AUCTION": str(auction), "AME_FEAT_ICEBERG": str(iceberg)},
        expect_tests=TESTS,
    )

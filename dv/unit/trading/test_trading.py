"""Unit tests of ame_trading_ctrl, with and without the auction option."""

import pytest

import ame_sim

TESTS = 5


@pytest.mark.parametrize("auction", [1, 0])
def test_trading(auction):
    ame_sim.run(
        "trading_tb",
        "ame_trading_ctrl",
        ame_sim.rtl("ame_pkg", "ame_trading_ctrl"),
        parameters={"FeatAuction": auction},
        extra_env={"AME_FEAT_AUCTION": str(auction)},
        expect_tests=TESTS,
    )

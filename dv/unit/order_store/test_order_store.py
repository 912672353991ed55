"""Order store unit tests at full size and at the small size used for the formal proof."""

import pytest

import ame_sim


@pytest.mark.parametrize("handles", [16384, 16])
def test_order_store(handles):
    ame_sim.run(
        "store_tb",
        "ame_order_store",
        ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_init_counter", "ame_fifo", "ame_order_store"),
        parameters={"NumHandles": handles},
        max_cycles=600_000,
        expect_tests=4,
    )

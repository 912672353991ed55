"""Order-ID map unit tests."""

import ame_sim


def test_order_map():
    ame_sim.run(
        "map_tb",
        "ame_order_map",
        ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_init_counter", "ame_map_hash", "ame_map_stash",
                    "ame_map_decide", "ame_order_map"),
        max_cycles=600_000,
        expect_tests=4,
    )

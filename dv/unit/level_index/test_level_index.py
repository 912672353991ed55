"""Unit tests of ame_level_index at full size, with the auction's worst-first walks built."""

import ame_sim

TESTS = ["random_mix", "wrap_around", "recenter_cases", "pool_fill", "same_bucket_and_word",
         "walk_order_cases", "walk_coherence",
         "directory_stress", "back_to_back_removes", "record_behind_remove", "forwarding_paths",
         "places_after_kicks", "best_removes_overlap", "removes_beside_walks"]


def test_level_index():
    ame_sim.run(
        "lx_tb",
        "ame_level_index",
        ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_init_counter", "ame_level_pool",
                    "ame_level_dir_table", "ame_level_dir",
                    "ame_level_stream", "ame_level_best", "ame_level_remove_queue",
                    "ame_level_summary", "ame_level_leaf", "ame_level_entry", "ame_level_pipeline",
                    "ame_level_index"),
        parameters={"FeatAuction": 1},
        max_cycles=400_000,
        expect_tests=len(TESTS),
    )

"""Level-list checks bound to the order store in the list harness, at two sizes."""

import pytest

import ame_sim

FORMAL = ame_sim.ROOT / "formal"


@pytest.mark.parametrize("handles,lists", [(8, 2), (16, 3)])
def test_level_lists(handles, lists):
    ame_sim.run(
        "list_tb",
        "ame_level_list_formal",
        ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_init_counter", "ame_fifo", "ame_order_store",
                    "ame_level_pool")
        + [FORMAL / "ame_level_list_formal.sv", FORMAL / "ame_level_list_props.sv",
           FORMAL / "ame_level_list_bind.sv"],
        parameters={"NumHandles": handles, "NumLists": lists, "ResetCycles": 4},
        max_cycles=100_000,
        expect_tests=1,
    )

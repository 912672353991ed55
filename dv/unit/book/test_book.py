"""Book engine tests, on behavioural stand-ins with small capacities or a slow level index and on
the real units."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
import ame_sim  # noqa: E402

HERE = Path(__file__).resolve().parent
ENGINE = ["ame_pkg", "ame_match_chan", "ame_match_free", "ame_match_entry", "ame_match_front", "ame_match_fok", "ame_match_lookahead", "ame_match_sweep_fill", "ame_match_sweep",
          "ame_match_track", "ame_match_bulk_source", "ame_match_bulk_log", "ame_match_bulk_cancel", "ame_match_bulk", "ame_match_unlink_single", "ame_match_unlink",
          "ame_match_rest", "ame_match_cmd", "ame_match_replace", "ame_match_order", "ame_match_ctrl",
          "ame_match_orders", "ame_match_command", "ame_match_share",
          "ame_match", "ame_ram_sp", "ame_init_counter", "ame_trading_ctrl", "ame_book"]
STANDINS = [HERE / "standins" / f"{name}.sv"
            for name in ("ame_order_map", "ame_order_store", "ame_level_index")]
TESTS = 24

# Client order IDs from here up find no room in the stand-in map
REFUSED = 0x7FFF0000

# Stand-in builds: map entries short of handles, handles short, and full size
STANDIN_CONFIGS = {
    "map_short": {"BOOK_MAP_CAP": 40, "BOOK_STORE_CAP": 48, "BOOK_LEVEL_CAP": 12,
                  "BOOK_STALL_MASK": 3, "BOOK_MAP_REFUSED": REFUSED},
    "store_short": {"BOOK_STORE_CAP": 40, "BOOK_LEVEL_CAP": 16, "BOOK_STALL_MASK": 0,
                    "BOOK_MAP_REFUSED": REFUSED},
    "full_size": {"BOOK_STALL_MASK": 1, "BOOK_MAP_REFUSED": REFUSED},
    # A level index that takes nothing for 12 cycles in 32, so level writes wait in the engines
    "slow_levels": {"BOOK_STALL_MASK": 0, "BOOK_LEVEL_BUSY": 12, "BOOK_MAP_REFUSED": REFUSED},
}


def real_units():
    """Sources of the structure units, with the helpers they instantiate."""
    names = sorted(path.stem for path in ame_sim.RTL.glob("*.sv"))
    others = ("ame_top", "ame_ingress", "ame_seq", "ame_session", "ame_report", "ame_egress",
              "ame_journal", "ame_regs", "ame_reset_sync")
    units = [n for n in names if not n.startswith(others) and n not in ENGINE]
    return ame_sim.rtl(*units) + ame_sim.rtl(*ENGINE[1:])


@pytest.mark.parametrize("config", sorted(STANDIN_CONFIGS))
def test_book_standins(config):
    defines = STANDIN_CONFIGS[config]
    env = {key: str(value) for key, value in defines.items()}
    ame_sim.run("book_tb", "ame_book", ame_sim.rtl(*ENGINE) + STANDINS, defines=defines,
                extra_env=env, name=f"book_{config}", max_cycles=400_000, expect_tests=TESTS)


def test_book_units():
    ame_sim.run("book_tb", "ame_book", ame_sim.rtl("ame_pkg") + real_units(),
                name="book_units", max_cycles=3_000_000, expect_tests=TESTS)

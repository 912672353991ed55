"""Bulk cancel pace on the book engine with the real structure units."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
import ame_sim  # noqa: E402
from test_book import real_units  # noqa: E402


def test_bulk_units():
    ame_sim.run("bulk_tb", "ame_book", ame_sim.rtl("ame_pkg") + real_units(),
                name="bulk_units", max_cycles=1_000_000, expect_tests=2)

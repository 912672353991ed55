"""Storage of the state that sizes a partition, from the elaborated design, against the 3 Mbit target."""

import re
import subprocess
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from common import ame_sim  # noqa: E402

REPORT = ame_sim.ROOT / "syn" / "storage_report.py"
TARGET_BITS = 3 * (1 << 20)
GROUPS = ("partition state", "message buffers")
TOTAL = re.compile(r"^  total\s+(\d+) bits\s+[\d.]+ Mbit$")
SECTION = re.compile(r"^  (\S.*?)\s+(\d+) bits\s+\d+ arrays(, \d+ in flip-flops)?$")
ALL = re.compile(r"^all memories (\d+) bits, [\d.]+ Mbit$")
FLOPS = re.compile(r"^flip-flops outside memories (\d+) bits$")


def parse(text):
    """Group totals, the total of all memories and the sections of each group. Every line must be understood."""
    totals, sections, everything = {}, {}, None
    group = None
    for line in text.splitlines():
        if line in GROUPS or line == "other memories":
            group = line
        elif TOTAL.match(line) and group:
            totals[group] = int(TOTAL.match(line).group(1))
        elif SECTION.match(line) and group in GROUPS:
            sections.setdefault(group, []).append(int(SECTION.match(line).group(2)))
        elif group == "other memories" and re.match(r"^  (\S+ \d+x\d+|total\s+\d+ bits)$", line):
            pass
        elif ALL.match(line):
            everything = int(ALL.match(line).group(1))
        elif not FLOPS.match(line):
            raise AssertionError(f"storage report line not understood: {line!r}")
    return totals, sections, everything


@pytest.mark.parametrize("build", ["ame_default", "ame_reduced"])
def test_partition_storage(build):
    json_path = ame_sim.BUILD / "storage" / f"test_{build}.json"
    result = subprocess.run([sys.executable, str(REPORT), "--file-list", f"rtl/{build}.f", "--json", str(json_path)],
                            cwd=ame_sim.ROOT, capture_output=True, text=True, timeout=1800)
    assert result.returncode == 0, f"storage report failed:\n{result.stdout}{result.stderr}"
    totals, sections, everything = parse(result.stdout)

    # Buffers and the grand total are reported beside the partition state, and each group adds up
    for group in GROUPS:
        assert group in totals, f"no total for {group} in the storage report"
        assert sum(sections.get(group, [])) == totals[group], f"{group}: sections do not add up to the total"
    assert everything is not None, "no total of all memories in the storage report"
    assert totals["partition state"] <= TARGET_BITS, (
        f"partition state {totals['partition state']} bits, target {TARGET_BITS}")

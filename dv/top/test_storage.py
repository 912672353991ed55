"""Total storage of the block at full size, from the elaborated design, against the 3 Mbit target."""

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


# The total is above the target today, a known issue of the README. Only
# the missed figure is expected, after every line of the report is understood
# and its groups add up.
TOTAL_MISS = pytest.mark.xfail(reason="the message buffers alone take 0.547 Mbit beside 2.933 Mbit of partition state",
                               raises=ame_sim.FigureMiss, strict=False)


@pytest.mark.parametrize("build", [pytest.param("ame_default", marks=TOTAL_MISS),
                                   pytest.param("ame_reduced", marks=TOTAL_MISS)])
def test_total_storage(build):
    json_path = ame_sim.BUILD / "storage" / f"test_{build}.json"
    result = subprocess.run([sys.executable, str(REPORT), "--file-list", f"rtl/{build}.f", "--json", str(json_path)],
                            cwd=ame_sim.ROOT, capture_output=True, text=True, timeout=1800)
    assert result.returncode == 0, f"storage report failed:\n{result.stdout}{result.stderr}"
    totals, sections, everything = parse(result.stdout)

    # Each group adds up, and the total of all memories covers the groups
    for group in GROUPS:
        assert group in totals, f"no total for {group} in the storage report"
        assert sum(sections.get(group, [])) == totals[group], f"{group}: sections do not add up to the total"
    assert everything is not None, "no total of all memories in the storage report"
    assert everything >= sum(totals[group] for group in GROUPS), "the total of all memories is below its groups"
    if everything > TARGET_BITS:
        raise ame_sim.FigureMiss(f"total storage {everything} bits, target {TARGET_BITS}")

#!/usr/bin/env bash
# Draw mutants from the RTL units and append them to dv/mutants/mutants.tsv
#
# Usage: dv/mutants/draw.sh COUNT [SEED [FILE...]]
# Half of the lines come from control logic (if, case and assign lines on
# valid, ready and state signals), the rest from any other code line. Named
# files limit the draw to units that joined after the first draw.
set -euo pipefail

cd "$(dirname "$0")/../.."
count=${1:?usage: draw.sh COUNT [SEED [FILE...]]}
seed=${2:-1}
shift $(( $# < 2 ? $# : 2 ))
table=dv/mutants/mutants.tsv

[ -f "$table" ] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"

# Units only: the package, the macro models and the assertion macros are skipped
if [ "$#" -gt 0 ]; then
  units=("$@")
else
  mapfile -t units < <(ls rtl/ame_*.sv | grep -v -e '_pkg\.sv$')
fi
[ "${#units[@]}" -gt 0 ] || { echo "draw: no RTL units" >&2; exit 1; }

candidates() {
  grep -n -H -E '(==|!=| < | > |&&|\|\||[^&]&[^&]|[^|]\|[^|]|!|~|1'"'"'b[01]|'"'"'\(1\)|'"'"'d1)' "${units[@]}" |
    grep -v -E ':[0-9]+:\s*(//|`AME_|`include|localparam|parameter|import|for \()' |
    grep -v -E '\bassert\b|\bassume\b|\bcover\b|\$' |
    grep -v -P '\t' || true
}

control=$(candidates | grep -E ':[0-9]+:\s*(if|end else if|case|assign)\b.*(_valid|_ready|state)' || true)
other=$(candidates | grep -v -F -x -f <(printf '%s\n' "$control") || true)

random_source() { yes "arberth-me-mutants-$seed"; }
half=$(( (count + 1) / 2 ))
picks=$( { printf '%s\n' "$control" | grep . | shuf -n "$half" --random-source=<(random_source) || true;
           printf '%s\n' "$other" | grep . | shuf -n "$((count - half))" --random-source=<(random_source) || true; } )
[ -n "$picks" ] || { echo "draw: no candidate lines" >&2; exit 1; }

next_id=$(awk -F'\t' 'NR > 1 && $1 + 0 > max { max = $1 + 0 } END { print max + 1 }' "$table")

printf '%s\n' "$picks" | python3 -c '
import re, sys
from pathlib import Path

# Fixed operator list, tried in order; the first that applies is used
OPERATORS = [
    (r" == ", " != "), (r" != ", " == "), (r" < ", " <= "), (r" > ", " >= "),
    (r" && ", " || "), (r" \|\| ", " && "), (r" & ", " | "), (r" \| ", " & "),
    (r"\x27\(1\)", "\x27(0)"), (r"\x27d1\b", "\x27d0"),
    (r"1\x27b1", "1\x27b0"), (r"1\x27b0", "1\x27b1"),
    (r"!(?!=)", ""), (r"~", ""),
]

# Units whose tests live under another name
TEST_FOLDER = {
    "match": "book", "match_chan": "book", "match_entry": "book", "match_sweep": "book",
    "match_unlink": "book", "trading_ctrl": "trading", "level_dir": "level_index",
    "match_snapshot": "snapshot", "level_stream": "level_index",
    "level_pool": "level_index", "level_entry": "level_index", "level_pipeline": "level_index",
    "seq_event_queue": "sequencer",
    "seq_tick": "sequencer",
    "ram_sp": "ram", "reset_sync": "top",
}

def unit_test(path):
    # The unit folder of the same name, or the longest one that prefixes it
    unit = Path(path).stem.removeprefix("ame_")
    unit = TEST_FOLDER.get(unit, "book" if unit.startswith("match") else unit)
    if unit == "top":
        return "dv/top"
    folders = [f for f in Path("dv/unit").glob("*") if f.is_dir() and unit.startswith(f.name)]
    if not folders:
        return "dv/top"
    return str(max(folders, key=lambda f: (f.name == unit, len(f.name))))

next_id = int(sys.argv[1])
table = open(sys.argv[2], "a")
for pick in sys.stdin.read().splitlines():
    path, line, text = pick.split(":", 2)
    for pattern, replacement in OPERATORS:
        new, hits = re.subn(pattern, replacement, text, count=1)
        if hits and new != text:
            table.write(f"{next_id}\t{path}\t{line}\t{text}\t{new}\t{unit_test(path)}\n")
            print(f"{next_id} {path}:{line}: {text.strip()}  ->  {new.strip()}")
            next_id += 1
            break
' "$next_id" "$table"

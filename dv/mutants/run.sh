#!/usr/bin/env bash
# Run the mutants of dv/mutants/mutants.tsv against copies of rtl/
#
# Usage: dv/mutants/run.sh [ID...]
# Each mutant is applied to build/mutants/ID/rtl and its test runs against
# that copy, never against rtl/ itself.
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
pytest=${PYTEST:-$root/.venv/bin/pytest}
wall_limit=${MUTANT_WALL_LIMIT:-1800}
max_cycles=${MUTANT_MAX_CYCLES:-200000}

[ -f "$table" ] || { echo "mutants: $table is missing" >&2; exit 1; }
rows=$(awk -F'\t' 'NR > 1' "$table")
[ -n "$rows" ] || { echo "mutants: no mutant drawn" >&2; exit 1; }
[ -x "$pytest" ] || { echo "mutants: no pytest at $pytest" >&2; exit 1; }

mkdir -p build/mutants
summary=build/mutants/results.tsv
printf 'id\tresult\n' > "$summary"
killed=0 survived=0 waived=0 errors=0

while IFS=$'\t' read -r id file line old new test waiver; do
  if [ "$#" -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  work=build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  target=$work/$file

  # Apply the row, refusing a line that no longer matches
  if ! OLD=$old NEW=$new LINE=$line python3 - "$target" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
if index >= len(lines) or lines[index] != os.environ["OLD"]:
    sys.exit(1)
lines[index] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  then
    result="stale row"
  else
    set +e
    AME_RTL=$root/$work/rtl AME_BUILD=$root/$work/build AME_MAX_CYCLES=$max_cycles \
      timeout "$wall_limit" "$pytest" -x -q -p no:cacheprovider "$test" > "$work/pytest.log" 2>&1
    status=$?
    set -e
    if [ "$status" -eq 0 ]; then
      result=survived
    elif grep -q -E "^E +AssertionError: (build of .* failed|missing source)" "$work/pytest.log"; then
      result="build error"
    elif [ "$status" -eq 124 ]; then
      result="wall-clock time-out"
    else
      result=killed
    fi
  fi

  # A survivor counts as waived only with a written reason in the table
  if [ "$result" = survived ] && [ -n "${waiver:-}" ]; then
    result="survived, waived: $waiver"
  fi
  case $result in
    killed) killed=$((killed + 1)) ;;
    "survived, waived"*) waived=$((waived + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
  printf '%s\t%s\n' "$id" "$result" >> "$summary"
  printf '%-6s %-20s %s:%s\n' "$id" "$result" "$file" "$line"
done <<< "$rows"

echo "mutants: $killed killed, $survived survived, $waived waived, $errors not run to a verdict"
[ "$killed" -gt 0 ] || [ "$survived" -gt 0 ] || { echo "mutants: none ran" >&2; exit 1; }
[ "$waived" -le 2 ] || { echo "mutants: more than two waivers" >&2; exit 1; }
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]

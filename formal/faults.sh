#!/usr/bin/env bash
# Apply the planted faults of formal/faults.tsv to copies of rtl/ and run the check each names
#
# Usage: formal/faults.sh [ID...]
# A formal check runs one task of a .sby file against build/faults/ID/rtl, a top check runs one
# case of dv/top/test_top.py against it. A fault counts as caught only when the proof fails or
# the test fails on an assertion of the list checks. Every other outcome is reported as such.
set -euo pipefail

cd "$(dirname "$0")/.."
root=$PWD
table=formal/faults.tsv
out=build/faults
pytest=${PYTEST:-$root/.venv/bin/pytest}

[ -f "$table" ] || { echo "faults: $table is missing" >&2; exit 1; }
mkdir -p "$out"

wanted=" $* "
status=0
while IFS=$'\t' read -r id file old new check; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && [[ $wanted != *" $id "* ]]; then
    continue
  fi
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  cp -r formal "$work/formal"

  # The old text must be exactly one line of the file
  if ! python3 - "$work/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:]
lines = open(path).read().split("\n")
hits = [i for i, line in enumerate(lines) if line == old]
if len(hits) != 1:
    sys.exit(f"{len(hits)} lines match")
lines[hits[0]] = new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id: not applied"
    status=1
    continue
  fi

  verdict="no verdict"
  case $check in
    formal:*)
      IFS=: read -r _ sby task <<< "$check"
      (cd "$work/formal" && timeout 900 sby -f --prefix "$root/$work/run" "$sby.sby" "$task") \
        > "$work/check.log" 2>&1 || true
      if grep -q "DONE (FAIL" "$work/check.log"; then
        verdict="caught ($(grep -o 'Assert failed in [^ ]*: [^ ]*' "$work/check.log" | head -1))"
      elif grep -q "DONE (PASS" "$work/check.log"; then
        verdict="missed"
      fi
      ;;
    top:*)
      case_id=${check#top:}
      env AME_RTL="$root/$work/rtl" AME_BUILD="$root/$work/build" timeout 2400 "$pytest" -q \
        -p no:cacheprovider dv/top/test_top.py -k "$case_id" > "$work/check.log" 2>&1 || true
      log=$(find "$work/build" -name sim.log | head -1)
      if [ -n "$log" ] && grep -q -E "Level[A-Za-z]+_A" "$log"; then
        verdict="caught ($(grep -o -E 'Level[A-Za-z]+_A' "$log" | sort -u | tr '\n' ' '))"
      elif grep -q -E "^[0-9]+ passed" "$work/check.log" || grep -q " passed" "$work/check.log"; then
        verdict="missed"
      fi
      ;;
  esac
  echo "$id: $verdict"
  case $verdict in caught*) ;; *) status=1 ;; esac
done < "$table"
exit $status

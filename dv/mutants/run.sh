#!/usr/bin/env bash
# Run the mutants of dv/mutants/mutants.tsv against copies of rtl/
#
# Usage: dv/mutants/run.sh [ID...]
# Each mutant is applied to a copy of rtl/ in MUTANT_OUT/ID (build/mutants if
# not given) and its test runs against that copy, never against rtl/ itself.
# MUTANT_JOBS rows run at once, one per core if not given.
set -euo pipefail

cd "$(dirname "$0")/../.."
export root=$PWD
export table=dv/mutants/mutants.tsv
export out
out=$(realpath -m "${MUTANT_OUT:-$root/build/mutants}")
export pytest=${PYTEST:-$root/.venv/bin/pytest}
export wall_limit=${MUTANT_WALL_LIMIT:-3600}
export max_cycles=${MUTANT_MAX_CYCLES:-}
jobs=${MUTANT_JOBS:-$(nproc)}

[ -f "$table" ] || { echo "mutants: $table is missing" >&2; exit 1; }
[ -x "$pytest" ] || { echo "mutants: no pytest at $pytest" >&2; exit 1; }
[[ $jobs =~ ^[1-9][0-9]*$ ]] || { echo "mutants: MUTANT_JOBS must be a positive count" >&2; exit 1; }

# Compiler cache
# Every copy generates the same C++ for the modules that its mutant leaves
# alone, so one cache serves the baselines and all rows. The folder a copy
# builds in is kept out of the hash.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_BASEDIR=$out CCACHE_NOHASHDIR=1
else
  echo "mutants: no ccache, so every copy compiles in full" >&2
fi

# Run one test folder against a copy of the RTL and name the outcome. Only a
# failing test is a failure; a build error, a time-out or a pytest that could
# not collect or run its tests gives no verdict.
run_test() {
  local work=$1 test=$2 mutated=${3:-} status=0 pid

  # timeout runs in a process group of its own, which an interrupt of the
  # whole run must stop through the recorded id
  env AME_RTL=$work/rtl AME_BUILD=$work/build ${max_cycles:+AME_MAX_CYCLES=$max_cycles} \
    ${mutated:+AME_MUTANT_FILE=$work/$mutated} \
    timeout -k 60 "$wall_limit" "$pytest" -x -q -p no:cacheprovider "$test" > "$work/pytest.log" 2>&1 &
  pid=$!
  echo "$pid" > "$work/timeout.pid"
  wait "$pid" || status=$?
  rm -f "$work/timeout.pid"

  if grep -q -E "^E +AssertionError: (build of .* failed|missing source|missing verilator)" "$work/pytest.log"; then
    echo "build error"
  elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "wall-clock time-out"
  elif [ "$status" -eq 0 ]; then
    echo passed
  elif [ "$status" -eq 1 ]; then
    echo failed
  else
    echo "pytest error $status"
  fi
}

# Everything of a finished run's builds but its logs and results
prune_build() {
  [ -d "$1" ] && find "$1" -type f ! -name '*.log' ! -name '*.xml' -delete
  return 0
}

# Folder name of a test path or pytest node ID, with every character but
# letters, digits, dots, dashes and underscores made an underscore, because a
# colon or a bracket in the build path breaks the model build
folder_of() {
  echo "${1//[^A-Za-z0-9._-]/_}"
}

# Folder of the baseline that covers a test: the test itself, or a folder
# above it that is also a row's test, because a folder's baseline runs every
# file in it
baseline_of() {
  local test=$1 other best=$1
  for other in $baseline_paths; do
    case $test/ in "$other"/*) [ "${#other}" -lt "${#best}" ] && best=$other ;; esac
  done
  echo "$out/baseline/$(folder_of "$best")"
}

# The unmutated copy must pass under the same limits, or a failure of the
# mutant says nothing about the mutant
run_baseline() {
  local test=$1 work result start
  work=$(baseline_of "$test")
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  start=$SECONDS
  result=$(run_test "$work" "$test")
  printf '%s\t%s\n' "$result" "$((SECONDS - start))" > "$work/result"
  printf '%-6s %-20s %s (%ss)\n' base "$result" "$test" "$((SECONDS - start))"
  prune_build "$work/build"
}

export apply_script='
import sys
path, line, old, new = sys.argv[1:]
lines = open(path).read().split("\n")
index = int(line) - 1
if index >= len(lines) or lines[index] != old:
    sys.exit(1)
lines[index] = new
open(path, "w").write("\n".join(lines))
'

run_row() {
  local id=$1 file line old new test work result start
  IFS=$'\t' read -r _ file line old new test _ < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  start=$SECONDS

  # Apply the row, refusing a line that no longer matches
  if ! python3 -c "$apply_script" "$work/$file" "$line" "$old" "$new"; then
    result="stale row"
  else
    result=$(run_test "$work" "$test" "$file")
    case $result in
      failed) result=killed ;;
      passed) result=survived ;;
    esac
  fi
  printf '%s\t%s\n' "$result" "$((SECONDS - start))" > "$work/result"
  printf '%-6s %-20s %s:%s (%ss)\n' "$id" "$result" "$file" "$line" "$((SECONDS - start))"

  # The verdict and the logs stay; the model builds of a row are over a
  # gigabyte and are never used again
  prune_build "$work/build"
}
export -f run_test prune_build folder_of baseline_of run_baseline run_row

# Rows asked for, or every row
mapfile -t ids < <(awk -F'\t' 'NR > 1 { print $1 }' "$table")
if [ "$#" -gt 0 ]; then
  for id in "$@"; do
    printf '%s\n' "${ids[@]}" | grep -qx -- "$id" || { echo "mutants: no row $id" >&2; exit 1; }
  done
  ids=("$@")
fi
[ "${#ids[@]}" -gt 0 ] || { echo "mutants: no mutant drawn" >&2; exit 1; }

# A row whose line no longer holds its text gets no verdict, so the run stops
# before its first build rather than after an hour of the others
stale=$(for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ file line old _ < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  [ "$(sed -n "${line}p" "$file" 2> /dev/null)" = "$old" ] || echo "$id ($file:$line)"
done)
[ -z "$stale" ] || { sed 's/^/mutants: stale row /' <<< "$stale" >&2; exit 1; }
mapfile -t tests < <(for id in "${ids[@]}"; do
  awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $6 }' "$table"
done | sort -u)

export baseline_paths="${tests[*]}"
mapfile -t baselines < <(for test in "${tests[@]}"; do
  [ "$(baseline_of "$test")" = "$out/baseline/$(folder_of "$test")" ] && echo "$test"
done)

mkdir -p "$out"
for id in "${ids[@]}"; do rm -f "$out/$id/result"; done
for test in "${baselines[@]}"; do rm -f "$(baseline_of "$test")/result"; done

stop_rows() {
  trap - INT TERM
  [ -n "${launcher:-}" ] && kill "$launcher" 2> /dev/null
  for file in "$out"/*/timeout.pid "$out"/baseline/*/timeout.pid; do
    [ -f "$file" ] && kill -- "-$(cat "$file")" 2> /dev/null
  done
  echo "mutants: stopped" >&2
  exit 1
}
trap stop_rows INT TERM

# Baselines go first because every verdict of their rows waits on them
{
  for test in "${baselines[@]}"; do echo "run_baseline $test"; done
  for id in "${ids[@]}"; do echo "run_row $id"; done
} | xargs -P "$jobs" -L 1 bash -c '"$@"' _ &
launcher=$!
wait "$launcher" || true

# Verdicts in table order
summary=$out/results.tsv
printf 'id\tfile\tline\ttest\tresult\tseconds\n' > "$summary"
killed=0 survived=0 waived=0 errors=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ file line _ _ test waiver < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  result="no result" seconds=""
  [ -f "$out/$id/result" ] && IFS=$'\t' read -r result seconds < "$out/$id/result"
  baseline="no result"
  [ -f "$(baseline_of "$test")/result" ] && IFS=$'\t' read -r baseline _ < "$(baseline_of "$test")/result"
  if [ "$baseline" != passed ] && { [ "$result" = killed ] || [ "$result" = survived ]; }; then
    result="baseline $baseline"
  fi

  # A survivor counts as waived only with a written reason in the table
  if [ "$result" = survived ] && [ -n "${waiver:-}" ]; then
    result="survived, waived"
  fi
  case $result in
    killed) killed=$((killed + 1)) ;;
    "survived, waived") waived=$((waived + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    *) errors=$((errors + 1)) ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$result" "$seconds" >> "$summary"
done

for test in "${baselines[@]}"; do
  baseline="no result"
  [ -f "$(baseline_of "$test")/result" ] && IFS=$'\t' read -r baseline _ < "$(baseline_of "$test")/result"
  [ "$baseline" = passed ] || echo "mutants: $test fails on the shipped RTL ($baseline), so its rows have no verdict"
done

waivers=$(awk -F'\t' 'NR > 1 && $7 != ""' "$table" | wc -l)
echo "mutants: $killed killed, $survived survived, $waived waived, $errors not run to a verdict (see $summary)"
[ $((killed + survived + waived)) -gt 0 ] || { echo "mutants: none ran" >&2; exit 1; }
[ "$waivers" -le 2 ] || { echo "mutants: $waivers rows carry a waiver, at most two may" >&2; exit 1; }
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]

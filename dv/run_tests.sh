#!/usr/bin/env bash
# Runs simulation test lists and prints one result line per test.
#
# Usage: dv/run_tests.sh LIST...   (run from the repository root)
# Each list line: <name> <file-list.f> <top> <seed> [+plusarg ...]
# A test passes when the simulator exits 0 and its log ends with
# "TEST PASSED checks=N", N > 0. Tests named in dv/known_issues.list still run;
# their failure is reported as KNOWN and does not count as failed.
set -u
: "${SIM:?SIM must name the simulator command}"
jobs=${JOBS:-$(nproc)}
out=${TEST_OUT:-build/test}
timeout_s=${TEST_TIMEOUT:-1200}
mkdir -p "$out"

known=""
[ -f dv/known_issues.list ] && known=$(grep -v '^#' dv/known_issues.list | awk 'NF {print $1}')

run_one() {
  local name=$1 flist=$2 top=$3 seed=$4
  shift 4
  local log="$out/$name.log"
  local dir="$out/$name.dir"
  rm -rf "$dir"
  mkdir -p "$dir"
  ( timeout "$timeout_s" $SIM -f "$flist" --top "$top" --seed "$seed" "$@" ) > "$log" 2>&1
  local rc=$?
  local checks
  checks=$(grep -Eo 'TEST PASSED checks=[0-9]+' "$log" | tail -1 | sed 's/.*=//')
  if [ $rc -eq 0 ] && [ -n "$checks" ] && [ "$checks" -gt 0 ] && ! grep -q 'TEST FAILED' "$log"; then
    echo "PASS $name checks=$checks"
  else
    echo "FAIL $name rc=$rc log=$log"
  fi
}
export -f run_one
export out timeout_s

passed=0
failed=0
knownfail=0

# Every list must be readable, and a test name may appear once in all of them
if [ $# -eq 0 ]; then
  echo "FAIL  no test list given"
  exit 1
fi
for list in "$@"; do
  if [ ! -f "$list" ] || [ ! -r "$list" ]; then
    echo "FAIL  $list (test list missing or unreadable)"
    failed=$((failed + 1))
  fi
done
grep -hv '^\s*#' "$@" 2> /dev/null | awk 'NF' > "$out/listed.txt"
for name in $(awk '{print $1}' "$out/listed.txt" | sort | uniq -d); do
  echo "FAIL  $name (listed more than once, runs once)"
  failed=$((failed + 1))
done
awk '!seen[$1]++' "$out/listed.txt" > "$out/all.list"

# One line a test. xargs -L would parse quotes and join a line ending in a blank to the
# next, so each line goes whole and is split into its fields here (globbing off).
xargs -d '\n' -n 1 -P "$jobs" bash -c 'set -f; run_one $1' _ < "$out/all.list" > "$out/results.txt"

while read -r verdict name rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  elif echo "$known" | grep -qx "$name"; then
    knownfail=$((knownfail + 1))
    echo "KNOWN $name (listed known issue) $rest"
  else
    failed=$((failed + 1))
    echo "FAIL  $name $rest"
  fi
done < <(sort -k2 "$out/results.txt")
for name in $(awk 'NR == FNR {done[$2] = 1; next} !($1 in done) {print $1}' \
  "$out/results.txt" "$out/all.list"); do
  echo "FAIL  $name no result"
  failed=$((failed + 1))
done
echo "tests: $passed passed, $failed failed, $knownfail known issues"
if [ $((passed + failed + knownfail)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
[ "$failed" -eq 0 ]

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

grep -hv '^\s*#' "$@" | awk 'NF' > "$out/all.list"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/all.list" > "$out/results.txt"

passed=0
failed=0
knownfail=0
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
echo "tests: $passed passed, $failed failed, $knownfail known issues"
if [ $((passed + failed + knownfail)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
[ "$failed" -eq 0 ]

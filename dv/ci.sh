#!/usr/bin/env bash
# The CI sequence: lint, elaboration, register header check, ECC vector check,
# every simulation test, the formal proofs, the coverage run under Verilator and
# the mutants. Ends with "N passed, N failed".
set -u
cd "$(dirname "$0")/.."
mkdir -p build/ci
passed=0
failed=0

step() {
  local name=$1
  shift
  if "$@" > "build/ci/$name.log" 2>&1; then
    echo "PASS  $name"
    passed=$((passed + 1))
  else
    echo "FAIL  $name (build/ci/$name.log)"
    tail -n 30 "build/ci/$name.log" | sed 's/^/      /'
    failed=$((failed + 1))
  fi
}

count_results() {
  local log=$1
  local p f
  p=$(grep -c -E '^(PASS|PROVED)' "$log")
  f=$(grep -c '^FAIL' "$log")
  grep -E '^(FAIL|KNOWN|PROVED|BOUNDED)' "$log" | sed 's/^/      /'
  passed=$((passed + p))
  failed=$((failed + f))
  echo "$2: $p passed, $f failed, $(grep -c '^KNOWN' "$log") known issues"
}

step lint-verilator make -s lint-verilator
step lint-slang make -s lint-slang
step lint-format make -s lint-format
step elab make -s elab
step header-check make -s test-regs
step ecc-vectors make -s test-ecc-vectors

# The proofs run beside the simulations, three at a time, with a budget that
# allows for the load of the simulations. The bounded scheduler checks took up
# to 1,367 s and ecc_pipeline passed 1,500 s on a machine loaded by other runs.
FORMAL_JOBS=3 FORMAL_BUDGET=2400 make -s formal > build/ci/formal.raw 2>&1 &
formal_pid=$!

make -s test-sim > build/ci/tests.log 2>&1
if ! grep -qE '^(PASS|FAIL)' build/ci/tests.log; then
  echo "FAIL  tests (no test ran, build/ci/tests.log)"
  failed=$((failed + 1))
fi
count_results build/ci/tests.log tests

# The part of make coverage that CI runs, defined in dv/coverage/ci_part.txt: its tests and unit
# benches on the coverage builds, judged on the line, branch and bin targets of the units and bins
# it names. A figure below target fails the step.
step coverage-part make -s coverage COVERAGE_PART=dv/coverage/ci_part.txt VERILATOR_JOBS="$(nproc)" \
  JOBS="$(nproc)"
sed -n '/^Line and branch/,/^coverage:/p' build/ci/coverage-part.log | grep -v '^ *[0-9]*  ' | sed 's/^/      /'
grep '^coverage wall time' build/ci/coverage-part.log | sed 's/^/      /'

# A proof listed as a known issue (formal:UNIT/NAME) is reported as KNOWN
wait "$formal_pid"
known_proofs=$(grep -v '^#' dv/known_issues.list | awk '$1 ~ /^formal:/ {print substr($1, 8)}')
awk -v known="$known_proofs" '
  BEGIN { n = split(known, names, "\n"); for (i = 1; i <= n; i++) listed[names[i]] = 1 }
  $1 == "FAIL" && ($2 in listed) { sub(/^FAIL/, "KNOWN"); print; next }
  { print }' build/ci/formal.raw > build/ci/formal.log
if ! grep -qE '^(PASS|FAIL|KNOWN)' build/ci/formal.log; then
  echo "FAIL  formal (no proof ran, build/ci/formal.log)"
  tail -n 20 build/ci/formal.log | sed 's/^/      /'
  failed=$((failed + 1))
fi
count_results build/ci/formal.log formal

make -s mutants > build/ci/mutants.log 2>&1
mut_rc=$?
if ! grep -qE '^(PASS|FAIL|PROVED)' build/ci/mutants.log; then
  echo "FAIL  mutants (none ran, build/ci/mutants.log)"
  tail -n 20 build/ci/mutants.log | sed 's/^/      /'
  failed=$((failed + 1))
elif [ $mut_rc -ne 0 ] && ! grep -q '^FAIL' build/ci/mutants.log; then
  echo "FAIL  mutants (runner error, build/ci/mutants.log)"
  failed=$((failed + 1))
fi
count_results build/ci/mutants.log mutants

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

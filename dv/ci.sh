#!/usr/bin/env bash
# The CI sequence: lint, elaboration, register header check, ECC vector check,
# every simulation test, the formal proofs, the coverage part under Verilator and
# the mutants. Ends with "N passed, N failed".
set -u
cd "$(dirname "$0")/.."
mkdir -p build/ci
passed=0
failed=0
start=$(date +%s)
check_budget=1800

# An interrupted run fails and still ends with the count
interrupted() {
  trap - INT TERM
  kill $(jobs -p) 2> /dev/null
  echo "FAIL  ci interrupted"
  failed=$((failed + 1))
  echo "$passed passed, $failed failed"
  exit 1
}
trap interrupted INT TERM

report() {
  local name=$1 status=$2
  if [ "$status" -eq 0 ]; then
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
  local p f w e aside=""
  p=$(grep -c -E '^(PASS|PROVED)' "$log")
  f=$(grep -c '^FAIL' "$log")
  w=$(grep -c '^WAIVED' "$log")
  e=$(grep -c '^EQUIV' "$log")
  grep -E '^(FAIL|KNOWN|PROVED|BOUNDED|WAIVED|EQUIV)' "$log" | sed 's/^/      /'
  passed=$((passed + p))
  failed=$((failed + f))
  # Waived and listed equivalent mutants are shown, never counted as passed
  [ $((w + e)) -eq 0 ] || aside=", $w waived and $e listed equivalent, not counted"
  echo "$2: $p passed, $f failed, $(grep -c '^KNOWN' "$log") known issues$aside"
}

elapsed() {
  echo "$(($(date +%s) - start))"
}

# The longest chains start first. The coverage part (dv/coverage/ci_part.txt) builds its
# Verilator models at full priority, because the top-level translation runs on one thread for
# about nine minutes and is the longest chain, then runs its tests beside the simulations, four
# at a time. The proofs run three at a time with a budget that allows for the load beside them
# (the bounded scheduler checks took up to 1,367 s and ecc_pipeline passed 1,500 s on a loaded
# machine).
(
  COVERAGE_BUILD_ONLY=1 make -s coverage COVERAGE_PART=dv/coverage/ci_part.txt \
    VERILATOR_JOBS=4 > build/ci/coverage-build.log 2>&1 || {
    cp build/ci/coverage-build.log build/ci/coverage-part.log
    exit 1
  }
  COVERAGE_SKIP_BUILD=1 nice -n 5 make -s coverage COVERAGE_PART=dv/coverage/ci_part.txt \
    JOBS=4 > build/ci/coverage-part.log 2>&1
) &
coverage_pid=$!
FORMAL_JOBS=3 FORMAL_BUDGET=2400 make -s formal > build/ci/formal.raw 2>&1 &
formal_pid=$!

# Lint, elaboration and the two checks at once, reported in order
checks=(lint-verilator:lint-verilator lint-slang:lint-slang lint-format:lint-format elab:elab
  header-check:test-regs ecc-vectors:test-ecc-vectors)
check_pids=()
for check in "${checks[@]}"; do
  timeout "$check_budget" make -s "${check#*:}" > "build/ci/${check%%:*}.log" 2>&1 &
  check_pids+=($!)
done

# Every simulation test, the top-level list first because its tests are the longest. The
# simulations, the coverage part's tests and the mutants run below the priority of the proofs
# and of the coverage build, so that the proofs keep within their budget.
nice -n 5 bash dv/run_tests.sh dv/tests/top.list dv/unit/*/tests.list > build/ci/tests.log 2>&1 &
tests_pid=$!

for index in "${!checks[@]}"; do
  wait "${check_pids[$index]}"
  status=$?
  if [ $status -eq 124 ]; then
    echo "FAIL  ${checks[$index]%%:*} time-out after $check_budget s (build/ci/${checks[$index]%%:*}.log)"
    failed=$((failed + 1))
  else
    report "${checks[$index]%%:*}" $status
  fi
done

wait "$tests_pid"
if ! grep -qE '^(PASS|FAIL)' build/ci/tests.log; then
  echo "FAIL  tests (no test ran, build/ci/tests.log)"
  failed=$((failed + 1))
fi
count_results build/ci/tests.log tests
tests_done=$(elapsed)

# The mutants take the cores that the simulations leave
nice -n 5 make -s mutants > build/ci/mutants.log 2>&1 &
mutants_pid=$!

wait "$coverage_pid"
report coverage-part $?
sed -n '/^Line and branch/,/^coverage:/p' build/ci/coverage-part.log | grep -v '^ *[0-9]*  ' | sed 's/^/      /'
grep -E '^(coverage build|covergroup check)' build/ci/coverage-build.log | sed 's/^/      /'
grep '^coverage wall time' build/ci/coverage-part.log | sed 's/^/      /'
coverage_done=$(elapsed)

# A failed proof listed as a known issue is reported as KNOWN: formal:UNIT/NAME for any
# failure, formal:UNIT/NAME:REASON only for a FAIL line that gives that reason (time-out).
# A BOUNDED result needs its formal:UNIT/NAME:induction entry, else it fails, because a
# proof switched to a bounded check is no proof.
wait "$formal_pid"
known_proofs=$(grep -v '^#' dv/known_issues.list | awk '$1 ~ /^formal:/ {print substr($1, 8)}')
awk -v known="$known_proofs" '
  BEGIN {
    n = split(known, names, "\n")
    for (i = 1; i <= n; i++) {
      split(names[i], entry, ":")
      if (entry[2] == "") listed[entry[1]] = 1
      else if (entry[2] == "induction") bounded[entry[1]] = 1
      else accepted[entry[1], entry[2]] = 1
    }
  }
  $1 == "FAIL" && (($2 in listed) || (($2, $3) in accepted)) { sub(/^FAIL/, "KNOWN"); print; next }
  $1 == "BOUNDED" && !($2 in bounded) {
    print "FAIL " $2 " unlisted bounded check, " substr($0, index($0, " depth ") + 1)
    next
  }
  { print }' build/ci/formal.raw > build/ci/formal.log
if ! grep -qE '^(PASS|FAIL|KNOWN)' build/ci/formal.log; then
  echo "FAIL  formal (no proof ran, build/ci/formal.log)"
  tail -n 20 build/ci/formal.log | sed 's/^/      /'
  failed=$((failed + 1))
fi
count_results build/ci/formal.log formal
formal_done=$(elapsed)

wait "$mutants_pid"
mut_rc=$?
if ! grep -qE '^(PASS|FAIL|PROVED|WAIVED|EQUIV)' build/ci/mutants.log; then
  echo "FAIL  mutants (none ran, build/ci/mutants.log)"
  tail -n 20 build/ci/mutants.log | sed 's/^/      /'
  failed=$((failed + 1))
elif [ $mut_rc -ne 0 ] && ! grep -q '^FAIL' build/ci/mutants.log; then
  echo "FAIL  mutants (runner error, build/ci/mutants.log)"
  failed=$((failed + 1))
fi
count_results build/ci/mutants.log mutants

echo "wall time: simulations done at $tests_done s, coverage part at $coverage_done s," \
  "proofs at $formal_done s, all at $(elapsed) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

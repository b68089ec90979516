#!/usr/bin/env bash
# Line, branch and functional coverage of the RTL over the top-level tests and unit benches.
#
# Usage: dv/coverage/run.sh [LIST...]   (from the repository root; default dv/tests/top.list)
# COVERAGE_OUT names the build folder (default build/coverage), JOBS the parallel tests,
# VERILATOR_JOBS the C++ compile jobs, VERILATOR_OPT the top level's C++ optimization (-O1
# for the whole list, -O0 for a part, and the unit benches always -O0). COVERAGE_BUILD_ONLY=1
# stops after the builds, and COVERAGE_SKIP_BUILD=1 reuses the last build.
# COVERAGE_UNITS names the unit benches (dv/unit/NAME) that are built and run as well, for
# the lines that the top level cannot reach. COVERAGE_PART=FILE runs a part of the whole:
# the file names its lists, its benches, and the units and bins that the part judges.
set -u
out=${COVERAGE_OUT:-build/coverage}
# The coverage build runs several times slower than the normal one
export TEST_TIMEOUT=${TEST_TIMEOUT:-3600}
lists=("$@")
[ ${#lists[@]} -eq 0 ] && lists=(dv/tests/top.list)
units=${COVERAGE_UNITS-}
part=()
if [ -n "${COVERAGE_PART:-}" ]; then
  [ -f "$COVERAGE_PART" ] || { echo "no part file $COVERAGE_PART"; exit 1; }
  read -r -a lists <<< "$(awk '$1 == "lists" {$1 = ""; print}' "$COVERAGE_PART")"
  units=$(awk '$1 == "benches" {$1 = ""; print}' "$COVERAGE_PART")
  part=(--part "$COVERAGE_PART")
  [ ${#lists[@]} -gt 0 ] || { echo "no test list in $COVERAGE_PART"; exit 1; }
fi
start=$(date +%s)

# Every test list and bench list must be there
for list in "${lists[@]}"; do
  [ -f "$list" ] && [ -r "$list" ] || { echo "test list $list missing or unreadable"; exit 1; }
done
for unit in $units; do
  list=dv/unit/$unit/tests.list
  [ -f "$list" ] && [ -r "$list" ] || { echo "bench list $list missing or unreadable"; exit 1; }
done

# The covergroup handles are kept members by coverage.vlt, not by -fno-localize, which also
# shares the automatic variables of a fork among all its processes.
options="--coverage-line --coverage-user dv/coverage/coverage.vlt"

# Counts start at the last clock of the first reset (sl_cov_reset_start). The C++ file is
# named by its full path because the model is compiled from its own folder.
options="$options dv/coverage/sl_cov_reset_start.sv dv/coverage/sl_cov_reset_start_bind.sv"
options="$options $(pwd)/dv/coverage/sl_cov_reset_start.cpp"

# The unit benches build beside the top level, whose translation runs on one thread. They
# count user coverage too, for the covergroups that a bench binds to its unit.
if [ "${COVERAGE_SKIP_BUILD:-0}" != 1 ]; then
  mkdir -p "$out"
  rm -f "$out/build_info.txt"

  # What the build is made from, for the report of every run on it
  commit=$(git rev-parse --short=12 HEAD 2> /dev/null || echo unknown)
  changes=$(git status --porcelain -- rtl dv 2> /dev/null | wc -l)
  [ "$changes" -eq 0 ] || commit="$commit with $changes uncommitted files in rtl/ and dv/"
  (
    for unit in $units; do
      # A bench may name more than one top in its list. Each other top builds in a folder of
      # its own, and its binary is linked beside the bench's own, where the tests look for it.
      for bench in $(awk '!/^[[:space:]]*#/ && NF {print $2 ":" $3}' "dv/unit/$unit/tests.list" | sort -u); do
        top=${bench#*:}
        dir="$out/unit_$unit"
        [ "$top" = "tb_sl_$unit" ] || dir="$out/unit_${unit}_$top"
        # At -O1 a single function of the RAS bench compiled for over ten minutes. One compile
        # job each, beside the top level's VERILATOR_JOBS.
        VERILATOR_OUT="$dir" VERILATOR_FILES="${bench%%:*}" VERILATOR_OPT=-O0 VERILATOR_JOBS=1 \
          VERILATOR_TOP="$top" VERILATOR_EXTRA="$options" \
          bash dv/verilator/build.sh || exit 1
        if [ "$dir" != "$out/unit_$unit" ]; then
          mkdir -p "$out/unit_$unit/obj"
          ln -sf "$(cd "$dir/obj" && pwd)/V$top" "$out/unit_$unit/obj/V$top"
        fi
      done
    done
  ) > "$out/unit_build.log" 2>&1 &
  unit_build=$!
  # The whole list compiles the top level at -O1. Its compile takes about an hour on a loaded
  # machine, several times the -O0 one, but the long top-level list then runs far faster. A
  # part, whose few top-level tests are short, stays at -O0.
  top_opt=-O1
  [ ${#part[@]} -eq 0 ] || top_opt=-O0
  VERILATOR_OUT="$out" VERILATOR_EXTRA="$options" VERILATOR_OPT="${VERILATOR_OPT:-$top_opt}" \
    bash dv/verilator/build.sh | tee "$out/top_build.log"
  [ "${PIPESTATUS[0]}" -eq 0 ] || { wait "$unit_build"; exit 1; }
  wait "$unit_build" || { cat "$out/unit_build.log"; exit 1; }
  grep -h "build done" "$out/unit_build.log"

  {
    echo "built from      $commit"
    echo "built at        $(date -u '+%Y-%m-%d %H:%M UTC')"
    echo "top level       ${VERILATOR_OPT:-$top_opt}, ${VERILATOR_JOBS:-2} compile jobs," \
      "$(sed -n 's/^Verilator build done: //p' "$out/top_build.log")"
    echo "unit benches    -O0, $(echo $units | wc -w) benches, built beside the top level"
    echo "build wall time $(($(date +%s) - start)) s"
  } > "$out/build_info.txt"
fi
[ -f "$out/build_info.txt" ] || { echo "no $out/build_info.txt, rebuild without COVERAGE_SKIP_BUILD"; exit 1; }
for dir in "$out"/obj "$out"/unit_*/obj; do
  [ -L "$dir" ] || [ ! -d "$dir" ] || python3 dv/coverage/check_groups.py "$dir" || exit 1
done
built=$(date +%s)
if [ "${COVERAGE_BUILD_ONLY:-0}" = 1 ]; then
  echo "coverage build: $((built - start)) s"
  exit 0
fi

# One coverage file per test, and the wall time of each. Every test runs in one pool, the
# top-level lists first because their tests are the longest. The simulator wrapper takes each
# test's build from its file list.
rm -rf "$out/dat"
mkdir -p "$out/dat"
export COVERAGE_OUT="$out" COVERAGE_DAT="$out/dat" COVERAGE_TIMES="$out/times.txt"
rm -f "$COVERAGE_TIMES"
tests_status=0
for unit in $units; do
  lists+=("dv/unit/$unit/tests.list")
done
SIM="bash dv/coverage/sim.sh" TEST_OUT="$out/test" bash dv/run_tests.sh "${lists[@]}" | tee "$out/tests.log"
[ "${PIPESTATUS[0]}" -eq 0 ] || tests_status=1
ran=$(date +%s)

dat_count=$(find "$out/dat" -name '*.dat' | wc -l)
test_count=$(grep -hv '^\s*#' "${lists[@]}" | awk 'NF' | wc -l)
if [ "$dat_count" -ne "$test_count" ]; then
  echo "coverage files: $dat_count for $test_count tests"
  tests_status=1
fi

verilator_coverage --write "$out/merged.dat" "$out"/dat/*.dat > "$out/merge.log" 2>&1 || {
  cat "$out/merge.log"
  echo "merge failed"
  exit 1
}
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > /dev/null 2>&1

# The run's own record heads the report, so that a figure can name the run it came from
{
  echo "Coverage run"
  cat "$out/build_info.txt"
  echo "tests run from  $(git rev-parse --short=12 HEAD 2> /dev/null || echo unknown)," \
    "$(date -u '+%Y-%m-%d %H:%M UTC') at the end"
  echo "part            ${COVERAGE_PART:-none, the whole run}"
  for list in "${lists[@]}"; do
    printf '%-15s %s (%d tests)\n' "test list" "$list" "$(grep -v '^\s*#' "$list" | awk 'NF' | wc -l)"
  done
  echo "tests           $test_count listed, ${JOBS:-$(nproc)} at a time," \
    "$(sed -n 's/^tests: //p' "$out/tests.log")"
  echo "test wall time  $((ran - built)) s"
  echo
} > "$out/report.txt"
python3 dv/coverage/report.py "$out/merged.dat" --waivers dv/coverage/waivers.txt --rtl rtl/sl_ddrc.f \
  --detail "${part[@]}" >> "$out/report.txt"
report_status=$?
{
  echo
  echo "slowest tests (s)"
  sort -k2 -n -r "$COVERAGE_TIMES" | head -n 10 | awk '{printf "%8d  %s\n", $2, $1}'
  awk '{sum += $2} END {printf "%8d  sum over %d tests\n", sum, NR}' "$COVERAGE_TIMES"
  echo "coverage wall time: $((built - start)) s build, $((ran - built)) s tests, $(($(date +%s) - ran)) s merge and report"
} >> "$out/report.txt"
cat "$out/report.txt"
[ $tests_status -eq 0 ] && [ $report_status -eq 0 ]

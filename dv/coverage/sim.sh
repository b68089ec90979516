#!/usr/bin/env bash
# Runs one test on the coverage build under COVERAGE_OUT and keeps its coverage file, named
# after the test's plusargs and seed, in COVERAGE_DAT. With COVERAGE_TIMES set, the test's
# wall time in seconds is added to that file.
set -u
name=""
seed=1
top=""
files=""
previous=""
for arg in "$@"; do
  case "$arg" in
    +*) name="${name}_${arg#+}" ;;
  esac
  [ "$previous" = --seed ] && seed=$arg
  [ "$previous" = --top ] && top=$arg
  [ "$previous" = -f ] && files=$arg
  previous=$arg
done

# A unit bench runs on the build of its folder, the rest on the top-level build
build=${COVERAGE_OUT:?}
case "$files" in
  dv/unit/*/*)
    unit=${files#dv/unit/}
    build="$build/unit_${unit%%/*}"
    ;;
esac
name=$(echo "${top}_s${seed}${name}" | tr -c 'A-Za-z0-9_=\n' '_' | tr '=' '_')
start=$(date +%s)
VERILATOR_OUT="$build" bash dv/verilator/run.sh "$@" +verilator+coverage+file+"${COVERAGE_DAT:?}/${name}.dat"
status=$?
[ -n "${COVERAGE_TIMES:-}" ] && echo "$name $(($(date +%s) - start))" >> "$COVERAGE_TIMES"
exit $status

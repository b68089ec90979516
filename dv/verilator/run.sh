#!/usr/bin/env bash
# Runs one test on the Verilator build, with the simulator's command line that
# dv/run_tests.sh gives: -f FILES --top TOP --seed N [+plusarg ...]
set -u
out=${VERILATOR_OUT:-build/verilator}
top=tb_top
seed=1
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    -f) shift 2 ;;
    --top) top=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    *) args+=("$1"); shift ;;
  esac
done
binary="$out/obj/V$top"
if [ ! -x "$binary" ]; then
  echo "no Verilator build at $binary (run dv/verilator/build.sh)"
  exit 1
fi

# Registers start random from the seed (VERILATOR_RESET 0 starts them at zero). A $error no
# longer stops the run, so the testbench counts its own errors, and a failed bound assertion
# is found in the log.
log=$(mktemp) || exit 1
"$binary" +verilator+seed+"$seed" +verilator+rand+reset+"${VERILATOR_RESET:-2}" \
  +verilator+error+limit+100000 \
  "${args[@]}" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
if grep -q "%Error" "$log"; then
  echo "errors reported during the run"
  status=1
fi
rm -f "$log"
exit "$status"

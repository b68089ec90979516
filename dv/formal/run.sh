#!/usr/bin/env bash
# Runs every proof (dv/formal/UNIT/NAME.sby) and prints one PASS or FAIL line each,
# then "N passed, N failed". FORMAL_JOBS proofs run at once, each within
# FORMAL_BUDGET seconds; FORMAL_ONLY takes a pattern of UNIT/NAME to run a subset.
#
# A proof passes only when sby ends in PASS in prove mode, that is by k-induction
# or PDR. A time-out, an error or a missing tool is a failure. A .sby in bmc mode is
# a bounded check, never a proof: without a counterexample it prints BOUNDED with
# its depth, which counts neither as passed nor as failed.
set -u
cd "$(dirname "$0")/../.."
root=$PWD
out=${FORMAL_OUT:-build/formal}
jobs=${FORMAL_JOBS:-2}
budget=${FORMAL_BUDGET:-600}
only=${FORMAL_ONLY:-.}
mkdir -p "$out"

for tool in sby yosys yosys-smtbmc; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL formal: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

run_proof() {
  local sby_file=$1
  local rel=${sby_file#dv/formal/}
  local name=${rel%.sby}
  local dir="$root/$out/$name"
  local log="$root/$out/$name.log"
  mkdir -p "$(dirname "$dir")"
  rm -rf "$dir"

  # Prove mode gives a proof and bmc mode a bounded check; cover and tasks are refused
  local mode engine depth
  mode=$(awk '/^\[options\]/ {s = 1; next} /^\[/ {s = 0} s && $1 == "mode" {print $2}' "$sby_file")
  engine=$(awk '/^\[engines\]/ {s = 1; next} /^\[/ {s = 0} s && NF {print $1, $2; exit}' "$sby_file")
  depth=$(awk '/^\[options\]/ {s = 1; next} /^\[/ {s = 0} s && $1 == "depth" {print $2}' "$sby_file")
  if grep -q '^\[tasks\]' "$sby_file" || { [ "$mode" != "prove" ] && [ "$mode" != "bmc" ]; }; then
    echo "FAIL $name not a proof (mode ${mode:-none})"
    return
  fi
  if [ "$mode" = "bmc" ] && [ -z "$depth" ]; then
    echo "FAIL $name bounded check without a depth"
    return
  fi

  local start end rc
  start=$(date +%s)
  (cd "$(dirname "$sby_file")" && timeout "$budget" sby -f -d "$dir" "$(basename "$sby_file")") > "$log" 2>&1
  rc=$?
  end=$(date +%s)
  local took=$((end - start))
  local how="$engine"
  case "$engine" in
    smtbmc*) [ "$mode" = "prove" ] && how="$engine, k=${depth:-20}" ;;
  esac

  local passed_run=0
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$log" && [ "$(cut -d' ' -f1 "$dir/status" 2> /dev/null)" = "PASS" ]; then
    passed_run=1
  fi
  if [ $rc -eq 124 ]; then
    echo "FAIL $name time-out after ${budget}s ($how)"
  elif [ $passed_run -eq 1 ] && [ "$mode" = "bmc" ]; then
    echo "BOUNDED $name depth $depth, no counterexample, not a proof ($how, ${took}s)"
  elif [ $passed_run -eq 1 ]; then
    echo "PASS $name proved ($how, ${took}s)"
  else
    local state
    state=$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | sed 's/DONE (//')
    echo "FAIL $name ${state:-ERROR} ($how, ${took}s, $out/$name.log)"
  fi
}
export -f run_proof
export root out budget

proofs=$(find dv/formal -mindepth 2 -name '*.sby' | sort | grep -E "$only")
if [ -z "$proofs" ]; then
  echo "FAIL formal: no proof found"
  echo "0 passed, 1 failed"
  exit 1
fi

echo "$proofs" | xargs -r -n 1 -P "$jobs" bash -c 'run_proof "$@"' _ | sort -k2 > "$out/results.txt"
cat "$out/results.txt"
passed=$(grep -c '^PASS' "$out/results.txt")
bounded=$(grep -c '^BOUNDED' "$out/results.txt")
failed=$(grep -c '^FAIL' "$out/results.txt")
for name in $(echo "$proofs" | sed 's#^dv/formal/##; s#\.sby$##' |
  awk 'NR == FNR {done[$2] = 1; next} !($1 in done)' "$out/results.txt" -); do
  echo "FAIL $name no result"
  failed=$((failed + 1))
done
echo "$passed passed, $bounded bounded, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]

#!/usr/bin/env bash
# Runs synthesis (tools/syn.tcl) into the given folder and prints the summary.
# Usage: tools/syn.sh [OUT_DIR] [TOP]; SYN_THREADS sets the thread count (4).
# For the whole block a second, grouped pass in OUT_DIR/grouped counts the
# cells, registers and area by unit. The summary is also kept in OUT_DIR/report.txt.
set -euo pipefail
out=${1:-build/syn}
top=${2:-sl_ddrc}
mkdir -p "$out"
export TMPDIR=/tmp

run_pass() {
  local dir=$1 mode=$2 status=0
  mkdir -p "$dir"
  gatesyn tools/syn.tcl "$dir" "$top" "$mode" > "$dir/syn.log" 2>&1 || status=$?
  # The grouped pass's slacks are not valid, so only the flat summary is shown
  if [ "$mode" = flat ]; then
    grep -v '^Note' "$dir/syn.log" | tail -n 20
  fi
  if [ "$status" -ne 0 ]; then
    echo "synthesis ($mode) failed with exit code $status"
    exit "$status"
  fi
  # A constraint that the tool could not run leaves paths untimed
  if grep -q 'SDC-002' "$dir/syn.log"; then
    echo "constraints not applied:"
    grep 'SDC-002' "$dir/syn.log"
    exit 1
  fi
}

run_pass "$out" flat | tee "$out/report.txt"
{
  echo "worst endpoints:"
  head -n 30 "$out/endpoints.rpt"
  if [ "$top" = sl_ddrc ]; then
    echo "ten worst endpoints by unit:"
    cat "$out/worst.rpt"
    echo "worst endpoint per unit:"
    grep -E "^(UNIT|Endpoint)" "$out/units.rpt"
    echo "endpoints under +150 ps per unit (flat pass):"
    cat "$out/margin.rpt"
    echo "register bits per unit (flat pass):"
    cat "$out/registers.rpt"
    cat "$out/storage.rpt"
  fi
} | tee -a "$out/report.txt"
if [ "$top" = sl_ddrc ]; then
  run_pass "$out/grouped" grouped
  cp "$out/grouped/units_area.rpt" "$out/units_area.rpt"
  {
    echo "cells, registers and area per unit (grouped pass):"
    cat "$out/units_area.rpt"
  } | tee -a "$out/report.txt"
fi

#!/usr/bin/env bash
# Runs synthesis (tools/syn.tcl) into the given folder and prints the summary.
# Usage: tools/syn.sh [OUT_DIR] [TOP]; SYN_THREADS sets the thread count (4).
set -eu
out=${1:-build/syn}
top=${2:-sl_ddrc}
mkdir -p "$out"
export TMPDIR=/tmp
status=0
gatesyn tools/syn.tcl "$out" "$top" > "$out/syn.log" 2>&1 || status=$?
grep -v '^Note' "$out/syn.log" | tail -n 20
if [ "$status" -ne 0 ]; then
  echo "synthesis failed with exit code $status"
  exit "$status"
fi
# A constraint that the tool could not run leaves paths untimed
if grep -q 'SDC-002' "$out/syn.log"; then
  echo "constraints not applied:"
  grep 'SDC-002' "$out/syn.log"
  exit 1
fi
echo "worst endpoints:"
head -n 30 "$out/endpoints.rpt"
if [ "$top" = sl_ddrc ]; then
  echo "worst endpoint per unit:"
  grep -E "^(UNIT|Endpoint)" "$out/units.rpt"
  echo "cells, registers and area per unit:"
  cat "$out/units_area.rpt"
  cat "$out/storage.rpt"
fi

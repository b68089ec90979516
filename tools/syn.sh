#!/usr/bin/env bash
# Runs synthesis (tools/syn.tcl) into the given folder and prints the summary.
set -eu
out=${1:-build/syn}
mkdir -p "$out"
export TMPDIR=/tmp
gatesyn tools/syn.tcl "$out" 2>&1 | tee "$out/syn.log"
echo "worst endpoints:"
head -n 30 "$out/endpoints.rpt"
echo "worst endpoint per unit:"
grep -E "^(UNIT|Endpoint)" "$out/units.rpt"

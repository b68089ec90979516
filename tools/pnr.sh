#!/usr/bin/env bash
# Synthesis and layout of one unit: gatesyn's netlist through the stock
# OpenROAD flow on laypnr, with syn/config.mk and syn/sl_ddrc.sdc.
# Usage: tools/pnr.sh UNIT [OUT_DIR]; PNR_CORES sets the router's threads (4).
set -eu
unit=$1
out=${2:-build/pnr/$unit}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"
repo=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
results=$out/results/asap7/$unit/base
rm -rf "$out/syn" "$out/results" "$out/logs" "$out/reports" "$out/objects"

start=$(date +%s)
if ! SYN_THREADS=${SYN_THREADS:-2} bash tools/syn.sh "$out/syn" "$unit" > "$out/syn.log" 2>&1; then
  tail -n 20 "$out/syn.log"
  echo "synthesis of $unit failed ($out/syn.log)"
  exit 1
fi
synthesized=$(date +%s)

# The flow takes the netlist and constraints as its own synthesis results.
# pnr_align.tcl has the port clock clk_io follow the tree's latency.
mkdir -p "$results"
cp "$out/syn/$unit.syn.v" "$results/1_2_yosys.v"
cp syn/sl_ddrc.sdc "$results/1_2_yosys.sdc"
status=0
make -C "$out" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$repo/syn/config.mk" \
  UNIT="$unit" \
  PNR_NETLIST="$results/1_2_yosys.v" \
  WORK_HOME="$out" \
  OPENROAD_EXE="$(command -v "${PNR:-laypnr}")" \
  NUM_CORES="${PNR_CORES:-4}" \
  POST_SYNTH_TCL="$repo/tools/pnr_align.tcl" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  > "$out/flow.log" 2>&1 || status=$?
finished=$(date +%s)

{
  echo "synthesis_s $((synthesized - start))"
  echo "layout_s $((finished - synthesized))"
  echo "flow_exit $status"
} > "$out/run_time.rpt"
if [ "$status" -ne 0 ]; then
  tail -n 30 "$out/flow.log"
  echo "layout of $unit failed with exit code $status ($out/flow.log)"
  exit "$status"
fi
echo "layout of $unit done in $((finished - start)) s"

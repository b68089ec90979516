#!/usr/bin/env bash
# Synthesis and layout of one unit: gatesyn's netlist through the stock
# OpenROAD flow on laypnr, with syn/config.mk and syn/sl_ddrc.sdc, then the
# unit's abstract (UNIT.lef) and timing models (UNIT_WC.lib, UNIT_BC.lib).
# Usage: tools/pnr.sh UNIT [OUT_DIR [abstract]]; PNR_CORES sets the router's
# threads (4). With "abstract" only the views are written again, from the
# layout already in OUT_DIR.
set -eu
unit=$1
out=${2:-build/pnr/$unit}
only_abstract=${3:-}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"
repo=$(pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
results=$out/results/asap7/$unit/base

flow() {
  make -C "$out" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$repo/syn/config.mk" \
    UNIT="$unit" \
    PNR_NETLIST="$results/1_2_yosys.v" \
    WORK_HOME="$out" \
    OPENROAD_EXE="$(command -v "${PNR:-laypnr}")" \
    NUM_CORES="${PNR_CORES:-4}" \
    POST_SYNTH_TCL="$repo/tools/pnr_align.tcl" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$@"
}

# The flow's generate_abstract target writes the LEF abstract and one
# Liberty model per corner from the final, extracted layout.
abstract() {
  local status=0 view
  rm -f "$results/$unit.lef" "$results/${unit}_WC.lib" "$results/${unit}_BC.lib"
  flow generate_abstract > "$out/abstract.log" 2>&1 || status=$?
  for view in "$unit.lef" "${unit}_WC.lib" "${unit}_BC.lib"; do
    if [ "$status" -eq 0 ] && [ ! -s "$results/$view" ]; then
      echo "abstract step left no $view" >> "$out/abstract.log"
      status=1
    fi
  done
  return "$status"
}

if [ "$only_abstract" = abstract ]; then
  [ -s "$results/6_final.odb" ] || { echo "no layout of $unit in $out"; exit 1; }
  start=$(date +%s)
  status=0
  abstract || status=$?
  grep -v '^abstract_' "$out/run_time.rpt" > "$out/run_time.rpt.new" || true
  {
    echo "abstract_s $(($(date +%s) - start))"
    echo "abstract_exit $status"
  } >> "$out/run_time.rpt.new"
  mv "$out/run_time.rpt.new" "$out/run_time.rpt"
  if [ "$status" -ne 0 ]; then
    tail -n 30 "$out/abstract.log"
    echo "abstract of $unit failed ($out/abstract.log)"
    exit 1
  fi
  echo "abstract of $unit done"
  exit 0
fi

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
flow > "$out/flow.log" 2>&1 || status=$?
finished=$(date +%s)

abstract_status=0
if [ "$status" -eq 0 ]; then
  abstract || abstract_status=$?
fi
abstracted=$(date +%s)

{
  echo "synthesis_s $((synthesized - start))"
  echo "layout_s $((finished - synthesized))"
  echo "flow_exit $status"
  echo "abstract_s $((abstracted - finished))"
  echo "abstract_exit $abstract_status"
} > "$out/run_time.rpt"
if [ "$status" -ne 0 ]; then
  tail -n 30 "$out/flow.log"
  echo "layout of $unit failed with exit code $status ($out/flow.log)"
  exit "$status"
fi
if [ "$abstract_status" -ne 0 ]; then
  tail -n 30 "$out/abstract.log"
  echo "abstract of $unit failed ($out/abstract.log)"
  exit 1
fi
echo "layout of $unit done in $((abstracted - start)) s"

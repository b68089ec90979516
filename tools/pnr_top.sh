#!/usr/bin/env bash
# Layout of the top with the units as blocks: gatesyn's wiring pass (every
# unit a black box) through the stock OpenROAD flow on laypnr, with
# syn/top/config.mk and syn/sl_ddrc.sdc.
# Usage: tools/pnr_top.sh [OUT_DIR]; PNR_CORES sets the router's threads (4).
# Each unit's abstract, timing models and layout are read from the layout of
# make pnr in UNIT_ABSTRACTS (build/pnr), or UNIT_ABSTRACTS_<module> for one.
set -eu
out=${1:-build/pnr_top}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"
repo=$(pwd)
abstracts=${UNIT_ABSTRACTS:-build/pnr}
mkdir -p "$out"
out=$(cd "$out" && pwd)
results=$out/results/asap7/sl_ddrc/base
rm -rf "$out/syn" "$out/plan" "$out/views" "$out/results" "$out/logs" "$out/reports" "$out/objects"
export TMPDIR=/tmp

start=$(date +%s)
mkdir -p "$out/syn"
if ! SYN_THREADS=${SYN_THREADS:-2} gatesyn tools/syn.tcl "$out/syn" sl_ddrc wiring > "$out/syn/syn.log" 2>&1; then
  tail -n 20 "$out/syn/syn.log"
  echo "synthesis of the top failed ($out/syn/syn.log)"
  exit 1
fi
if grep -q 'SDC-002' "$out/syn/syn.log"; then
  echo "constraints not applied:"
  grep 'SDC-002' "$out/syn/syn.log"
  exit 1
fi

# A black box with parameters set at its instance is named after them; the
# abstract carries the module's own name.
sed -E 's/^(\s*)(sl_[a-z_]+)__[0-9a-f]+ /\1\2 /' "$out/syn/sl_ddrc.syn.v" > "$out/syn/sl_ddrc.top.v"
units=$(grep -oE '^\s*sl_[a-z_]+ ' "$out/syn/sl_ddrc.top.v" | tr -d ' ' | sort -u)

lefs="" wc_libs="" bc_libs="" gds="" missing=0
for unit in $units; do
  override=UNIT_ABSTRACTS_$unit
  dir=${!override:-$abstracts}
  base=$(cd "$dir" 2>/dev/null && pwd)/$unit/results/asap7/$unit/base
  for file in "$unit.lef" "${unit}_WC.lib" "${unit}_BC.lib" 6_final.gds; do
    if [ ! -s "$base/$file" ]; then
      echo "no $file for $unit in $base"
      missing=1
    fi
  done
  # Views count only from a layout and abstract step that both exited 0
  times=$dir/$unit/run_time.rpt
  if ! grep -qx 'flow_exit 0' "$times" 2>/dev/null || ! grep -qx 'abstract_exit 0' "$times" 2>/dev/null; then
    echo "no finished layout and abstract of $unit ($times)"
    missing=1
  fi
done
[ "$missing" -eq 0 ] || exit 1

# The views are copied, so that a unit laid out again meanwhile cannot change
# them under the run
for unit in $units; do
  override=UNIT_ABSTRACTS_$unit
  base=$(cd "${!override:-$abstracts}" && pwd)/$unit/results/asap7/$unit/base
  copy=$out/views/$unit
  mkdir -p "$copy"
  cp "$base/$unit.lef" "$base/${unit}_WC.lib" "$base/${unit}_BC.lib" "$copy/"
  cp "$base/6_final.gds" "$copy/$unit.gds"
  echo "$unit $copy $(cat "$copy/$unit.lef" "$copy/${unit}_WC.lib" "$copy/${unit}_BC.lib" | sha1sum | cut -c1-12) $base"
  lefs="$lefs $copy/$unit.lef"
  wc_libs="$wc_libs $copy/${unit}_WC.lib"
  bc_libs="$bc_libs $copy/${unit}_BC.lib"
  gds="$gds $copy/$unit.gds"
done > "$out/views.txt"

if ! python3 syn/top/floorplan.py "$out/plan" $lefs; then
  echo "floorplan of the top failed"
  exit 1
fi
synthesized=$(date +%s)

# The flow takes the netlist and constraints as its own synthesis results.
# pnr_align.tcl has the port clock clk_io follow the tree's latency. Global
# placement skips its congestion check: laypnr routes the whole top for it once
# the long nets between the blocks look overfull, which stalled placement for
# over ten minutes, and the top's few cells need no room made for wires. The
# tree is held to 40 ps of skew: laypnr's default of a tenth of the period
# left 240 ps between the blocks' clock pins, and every port input then missed
# hold by about that much, because the port clock takes the soonest arrival.
mkdir -p "$results"
cp "$out/syn/sl_ddrc.top.v" "$results/1_2_yosys.v"
cp syn/sl_ddrc.sdc "$results/1_2_yosys.sdc"
status=0
make -C "$out" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$repo/syn/top/config.mk" \
  TOP_NETLIST="$results/1_2_yosys.v" \
  TOP_PLAN="$out/plan" \
  UNIT_LEFS="$lefs" \
  UNIT_WC_LIBS="$wc_libs" \
  UNIT_BC_LIBS="$bc_libs" \
  UNIT_GDS="$gds" \
  WORK_HOME="$out" \
  OPENROAD_EXE="$(command -v "${PNR:-laypnr}")" \
  NUM_CORES="${PNR_CORES:-4}" \
  POST_SYNTH_TCL="$repo/tools/pnr_align.tcl" \
  GLOBAL_PLACEMENT_ARGS="-skip_routability" \
  CTS_ARGS="-sink_clustering_enable -repair_clock_nets -max_skew ${PNR_TOP_SKEW:-40}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  ${PNR_TOP_TARGET:-} \
  > "$out/flow.log" 2>&1 || status=$?
finished=$(date +%s)

{
  echo "synthesis_s $((synthesized - start))"
  echo "layout_s $((finished - synthesized))"
  echo "flow_exit $status"
} > "$out/run_time.rpt"
if [ "$status" -ne 0 ]; then
  tail -n 30 "$out/flow.log"
  echo "layout of the top failed with exit code $status ($out/flow.log)"
  exit "$status"
fi
echo "layout of the top done in $((finished - start)) s"

#!/usr/bin/env bash
# Proves the synthesized netlist equal to the RTL, one unit at a time.
# Usage: tools/eqcheck.sh OUT_DIR [UNIT ...]
# Each unit is synthesized alone by tools/syn.tcl, which also writes the
# reference and the inner stages that guide eqcheck. The unit "wiring" is the
# top with every unit left as a black box. The RAM macros are compared at their
# pins. EQ_THREADS (4 at most) and EQ_BUDGET_S apply to every unit;
# EQ_BUDGET_S_<module> raises one unit's budget. With EQ_ROUTED naming the
# folder of the layouts (build/pnr), the routed netlist of each unit's layout
# is proved instead of the synthesized one, and a missing layout fails; the
# top has no layout, so "wiring" stays its synthesized netlist. Exit 0 only if
# every unit is proved equivalent.
set -u
out=${1:-build/eq}
shift || true
units=${*:-sl_port sl_amap sl_qos sl_sched sl_bank sl_ecc sl_phy sl_init sl_csr sl_rtn_xbar sl_ref sl_rh sl_ras sl_repair wiring}
threads=${EQ_THREADS:-4}
[ "$threads" -gt 4 ] && threads=4
budget=${EQ_BUDGET_S:-1800}
routed=${EQ_ROUTED:-}
[ -n "$routed" ] && routed=$(cd "$routed" && pwd -P)
root=$(pwd -P)
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
lib_dir=$(readlink -f "$FLOW_HOME/platforms/asap7/lib/NLDM")
libs=""
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeregfile_64x64.lib; do
  libs="$libs${libs:+, }'$lib_dir/$lib'"
done
export TMPDIR=/tmp

failed=0
summary=$out/summary.txt
: > "$summary"
for unit in $units; do
  top=$unit
  mode=flat
  if [ "$unit" = wiring ]; then
    top=sl_ddrc
    mode=wiring
  fi
  # eqcheck refuses inputs in its working folder, so they go one folder below
  dir=$out/$unit
  rm -rf "$dir"
  mkdir -p "$dir/in"
  start=$(date +%s)
  (cd "$root" && SYN_THREADS=$threads SYN_STAGES=$dir/in/stages SYN_REFERENCE=$dir/in/ref.v \
    gatesyn tools/syn.tcl "$dir/in" "$top" "$mode") > "$dir/syn.log" 2>&1
  syn_status=$?
  syn_s=$(($(date +%s) - start))
  if [ "$syn_status" -ne 0 ] || [ ! -s "$dir/in/$top.syn.v" ] || [ ! -s "$dir/in/ref.v" ]; then
    line=$(printf '%-12s FAIL  synthesis exit %d (%s)' "$unit" "$syn_status" "$dir/syn.log")
    echo "$line" | tee -a "$summary"
    failed=1
    continue
  fi

  design=in/$top.syn.v
  netlist=synthesized
  if [ -n "$routed" ] && [ "$unit" != wiring ]; then
    final=$routed/$unit/results/asap7/$unit/base/6_final.v
    if [ ! -s "$final" ]; then
      line=$(printf '%-12s FAIL  no routed netlist (%s)' "$unit" "$final")
      echo "$line" | tee -a "$summary"
      failed=1
      continue
    fi
    design=in/$top.routed.v
    netlist=routed
    cp "$final" "$dir/$design"
  fi

  unit_budget=$budget
  override=EQ_BUDGET_S_$top
  [ -n "${!override:-}" ] && unit_budget=${!override}
  cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['$design', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $unit_budget
report_json: 'report.json'
JOB
  start=$(date +%s)
  (cd "$dir" && eqcheck --config job.yaml) > "$dir/eq.log" 2>&1
  status=$?
  eq_s=$(($(date +%s) - start))
  cells=$(grep -c '^ *[A-Za-z0-9_]*_ASAP7_75t_R ' "$dir/$design")
  case $status in
    0) verdict="PASS  equivalent" ;;
    1) verdict="FAIL  not equivalent" ;;
    2) verdict="FAIL  no answer" ;;
    *) verdict="FAIL  eqcheck exit $status" ;;
  esac
  [ "$status" -eq 0 ] || failed=1
  line=$(printf '%-12s %s  %s netlist, cells %d  synthesis %d s  eqcheck %d s (budget %d s)' \
    "$unit" "$verdict" "$netlist" "$cells" "$syn_s" "$eq_s" "$unit_budget")
  echo "$line" | tee -a "$summary"
done

if [ "$failed" -ne 0 ]; then
  echo "equivalence: not every unit proved"
  exit 1
fi
echo "equivalence: every unit proved"

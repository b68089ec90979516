#!/usr/bin/env bash
# Runs the tests of dv/tests/netlist.list on the synthesized netlist of the block,
# from unknown state, with the kit's cell models and the RAM macros' models.
# Usage: tools/netlist_sim.sh [NETLIST]   (default build/syn/sl_ddrc.syn.v)
set -eu
netlist=${1:-build/syn/sl_ddrc.syn.v}
out=build/netlist
if [ ! -s "$netlist" ]; then
  echo "netlist missing: $netlist (make syn writes it)"
  exit 1
fi
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=$(ls "$cells"/*RVT*.v 2> /dev/null || true)
if [ -z "$models" ] || [ ! -f "$cells/empty.v" ]; then
  echo "cell models missing in $cells"
  exit 1
fi

# The cell models are read in place, as library files; the testbench comes without
# the checker binds, which name RTL internals that the netlist does not have
mkdir -p "$out"
{
  echo "-nospecify"
  echo "+incdir+rtl"
  echo "$netlist"
  echo "-f dv/macros/macros.f"
  for model in $models "$cells/empty.v"; do
    echo "-v $model"
  done
  echo "-f dv/netlist/tb.f"
} > "$out/files.f"

SIM=${SIM:-poppy sim} TEST_OUT=$out/test bash dv/run_tests.sh dv/tests/netlist.list

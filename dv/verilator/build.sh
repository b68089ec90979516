#!/usr/bin/env bash
# Builds the top-level testbench, or a unit bench, under Verilator (timing mode, assertions on).
#
# Usage: dv/verilator/build.sh   (from the repository root)
# VERILATOR_FILES and VERILATOR_TOP name the bench (default dv/tb/files.f and tb_top),
# VERILATOR_OUT the build folder (default build/verilator), VERILATOR_JOBS the C++
# compile jobs (default 2), VERILATOR_OPT the C++ optimization (default -O0) and
# VERILATOR_EXTRA adds options, for example the coverage ones.
set -eu
out=${VERILATOR_OUT:-build/verilator}
jobs=${VERILATOR_JOBS:-2}
files=${VERILATOR_FILES:-dv/tb/files.f}
top=${VERILATOR_TOP:-tb_top}
mkdir -p "$out"
start=$(date +%s)

# Loops of more than four passes stay loops. Unrolled, the models' and the testbench's loops
# more than double the generated C++, which is what the compile time follows.
verilator --main --exe --timing --assert \
  -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  --unroll-count 4 --unroll-stmts 200 \
  -f "$files" --top-module "$top" -Mdir "$out/obj" -o "V$top" \
  ${VERILATOR_EXTRA:-} > "$out/build.log" 2>&1 || {
  tail -n 40 "$out/build.log"
  echo "Verilator failed ($out/build.log)"
  exit 1
}
grep -h "^- Verilator:" "$out/build.log" || true
verilated=$(date +%s)

# The C++ is compiled by our own make call rather than --build, which would merge every file
# into one translation unit per job and needs gigabytes per compiler. The model is over 100 MB
# of C++, so it is compiled without optimization by default (VERILATOR_OPT): the compile time
# dominates for the few tests that run on this build.
opt=${VERILATOR_OPT:--O0}
make -C "$out/obj" -f "V$top.mk" -j "$jobs" OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL="$opt" \
  >> "$out/build.log" 2>&1 || {
  tail -n 40 "$out/build.log"
  echo "C++ compile failed ($out/build.log)"
  exit 1
}
echo "Verilator build done: $((verilated - start)) s to C++, $(($(date +%s) - verilated)) s to compile"

#!/usr/bin/env bash
# Proves one mutant of dv/mutants/miter.list unobservable: its miter (miter/ID.sv
# and miter/ID.sby) compares the unit with a copy that has the mutant applied.
# The copy is made in build/, the product files are never changed.
# Prints one line, PROVED or FAIL, and exits 0 only on a full proof.
set -u
cd "$(dirname "$0")/../.."
id=$1
table=dv/mutants/mutants.tsv
out=${MITER_OUT:-build/mutants/miter}
budget=${MITER_BUDGET:-600}
row=$(awk -F'\t' -v i="$id" '$1 == i' "$table")
path=$(echo "$row" | cut -f3)
old=$(echo "$row" | cut -f7)
new=$(echo "$row" | cut -f8)
unit=$(basename "$path" .v)
dir="$PWD/$out/$id"

if [ -z "$row" ] || [ ! -f "dv/mutants/miter/$id.sby" ] || [ ! -f "dv/mutants/miter/$id.sv" ]; then
  echo "FAIL $id no miter"
  exit 1
fi
# Only prove mode gives a proof: a bounded check or a task list is refused
mode=$(awk '/^\[options\]/ {s = 1; next} /^\[/ {s = 0} s && $1 == "mode" {print $2}' "dv/mutants/miter/$id.sby")
if grep -q '^\[tasks\]' "dv/mutants/miter/$id.sby" || [ "$mode" != "prove" ]; then
  echo "FAIL $id miter not in prove mode (mode ${mode:-none})"
  exit 1
fi
if ! command -v sby > /dev/null; then
  echo "FAIL $id sby not found"
  exit 1
fi

rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/mutant"
cp rtl/*.v rtl/sl_defs.vh "$dir/gold/"
cp "dv/mutants/miter/$id.sv" "dv/mutants/miter/$id.sby" "$dir/"

# Mutant applied to a copy whose module is renamed <unit>_mutant
if ! OLD="$old" NEW="$new" UNIT="$unit" python3 - "$path" "$dir/mutant/${unit}_mutant.v" <<'PY'; then
import os, sys
lines = open(sys.argv[1]).read().split("\n")
hits = [i for i, l in enumerate(lines) if l.strip() == os.environ["OLD"]]
heads = [i for i, l in enumerate(lines) if l.strip() == "module %s (" % os.environ["UNIT"]]
if len(hits) != 1 or len(heads) != 1:
    sys.exit("mutant line or module header not found exactly once")
line = lines[hits[0]]
lines[hits[0]] = line[:len(line) - len(line.lstrip())] + os.environ["NEW"]
lines[heads[0]] = "module %s_mutant (" % os.environ["UNIT"]
open(sys.argv[2], "w").write("\n".join(lines))
PY
  echo "FAIL $id mutant not applied"
  exit 1
fi

start=$(date +%s)
(cd "$dir" && timeout "$budget" sby -f -d work "$id.sby") > "$dir/sby.log" 2>&1
rc=$?
took=$(($(date +%s) - start))
if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$dir/sby.log" && [ "$(cut -d' ' -f1 "$dir/work/status" 2> /dev/null)" = "PASS" ]; then
  echo "PROVED $id unobservable at the outputs of $unit, miter by induction (${took}s)"
  exit 0
fi
state=$(grep -o 'DONE ([A-Z]*' "$dir/sby.log" | tail -1 | sed 's/DONE (//')
[ $rc -eq 124 ] && state="time-out after ${budget}s"
echo "FAIL $id miter ${state:-ERROR} ($out/$id/sby.log)"
exit 1

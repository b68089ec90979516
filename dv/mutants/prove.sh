#!/usr/bin/env bash
# Proves the mutants of dv/mutants/equivalent.list equal to the product with eqy,
# and those of dv/mutants/miter.list unobservable with their miters (miter.sh).
# Each is applied to a copy of its unit's files, never to the product files.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
status=0
for id in $(grep -v '^#' dv/mutants/equivalent.list | awk 'NF {print $1}'); do
  row=$(awk -F'\t' -v i="$id" '$1 == i' "$table")
  path=$(echo "$row" | cut -f3)
  old=$(echo "$row" | cut -f7)
  new=$(echo "$row" | cut -f8)
  unit_file=$(basename "$path")
  config=""
  [ -n "$unit_file" ] && config=$(grep -l "gold/$unit_file" dv/mutants/eqy/*.eqy | head -1)
  if [ -z "$row" ] || [ -z "$config" ]; then
    echo "FAIL $id no table row or no eqy configuration"
    status=1
    continue
  fi
  dir=build/mutants/prove/$id
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp rtl/*.v rtl/sl_defs.vh "$dir/gold/"
  cp rtl/*.v rtl/sl_defs.vh "$dir/gate/"
  if ! OLD="$old" NEW="$new" python3 - "$dir/gate/$unit_file" <<'PY'; then
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
hits = [i for i, l in enumerate(lines) if l.strip() == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit("mutant line not found exactly once")
indent = lines[hits[0]][:len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
lines[hits[0]] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
    echo "FAIL $id mutant not applied"
    status=1
    continue
  fi
  if cmp -s "$dir/gold/$unit_file" "$dir/gate/$unit_file"; then
    echo "FAIL $id mutant left $unit_file unchanged"
    status=1
    continue
  fi
  cp "$config" "$dir/proof.eqy"
  if (cd "$dir" && eqy -f proof.eqy > eqy.log 2>&1) && grep -q "DONE (PASS" "$dir/eqy.log"; then
    echo "PASS $id proved equivalent"
  else
    echo "FAIL $id not proved ($dir/eqy.log)"
    status=1
  fi
done
for id in $(grep -v '^#' dv/mutants/miter.list | awk 'NF {print $1}'); do
  bash dv/mutants/miter.sh "$id" || status=1
done
exit $status

#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the tree and runs its test.
# These are deliberate test bugs: the product files are never changed.
# A mutant is killed when its test fails (assertion, mismatch or the
# testbench's cycle watchdog). A build error or a wall-clock time-out is not a kill.
set -u
set -o pipefail
: "${SIM:?SIM must name the simulator command}"
cd "$(dirname "$0")/../.."
sim_error=${SIM_ERROR_REPORT:?SIM_ERROR_REPORT must give the failure report of the simulator}
table=dv/mutants/mutants.tsv
units=dv/mutants/units.list
waived=dv/mutants/waived.list
known=dv/known_issues.list
equivalent=dv/mutants/equivalent.list
miters=dv/mutants/miter.list
out=${MUTANT_OUT:-build/mutants}
mkdir -p "$out"
jobs=${JOBS:-$(nproc)}

enabled=$(echo ${MUTANT_UNITS:-$(grep -v '^#' "$units" | awk 'NF {print $1}')} | tr ' ' '\n')

run_mutant() {
  local id=$1 unit=$2 path=$3 line=$4 old=$5 new=$6 test=$7
  local dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir/"
  local current
  current=$(sed -n "${line}p" "$dir/$path" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    # The line may have moved: take the one line that still holds the old text
    local matches
    matches=$(awk -v t="$old" '{s=$0; sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); if (s == t) print NR}' "$dir/$path")
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "FAIL $id line-gone $path:$line"
      return
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$dir/$path" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  # Tested on its own line: export -f garbles a here-document inside an if
  if [ $? -ne 0 ]; then
    echo "FAIL $id not-run the edit of $path:$line failed"
    return
  fi
  if cmp -s "$path" "$dir/$path"; then
    echo "FAIL $id not-run the edit left $path unchanged"
    return
  fi
  local spec
  spec=$(grep -hv '^\s*#' dv/unit/*/tests.list dv/tests/top.list 2>/dev/null | awk -v t="$test" '$1 == t' | head -1)
  if [ -z "$spec" ]; then
    echo "FAIL $id no-test $test"
    return
  fi
  set -- $spec
  local flist=$2 top=$3 seed=$4
  shift 4
  ( cd "$dir" && timeout 1200 $SIM -f "$flist" --top "$top" --seed "$seed" "$@" ) > "$dir/sim.log" 2>&1
  local rc=$?

  # A kill needs the test's own failure report, never a bare exit code
  if [ $rc -eq 124 ]; then
    echo "FAIL $id timeout (not a kill) $unit $path:$line"
  elif [ $rc -eq 126 ] || [ $rc -eq 127 ] || [ $rc -ge 128 ]; then
    echo "FAIL $id not-run simulator exit $rc, not started or crashed ($unit $path:$line)"
  elif grep -qiE 'syntax error|compile error|elaboration error|error: .*(undeclared|unknown)' "$dir/sim.log" && ! grep -q 'TEST' "$dir/sim.log"; then
    echo "FAIL $id build-error (not a kill) $unit $path:$line"
  elif grep -q 'TEST FAILED' "$dir/sim.log" || grep -qE "$sim_error" "$dir/sim.log"; then
    echo "PASS $id killed by $test ($unit $path:$line)"
  elif [ $rc -ne 0 ]; then
    echo "FAIL $id not-run simulator exit $rc without a failure report ($unit $path:$line)"
  elif ! grep -qE 'TEST PASSED checks=[1-9]' "$dir/sim.log"; then
    echo "FAIL $id not-run no TEST PASSED or TEST FAILED line ($unit $path:$line)"
  elif grep -qx "$id" <(grep -v '^#' "$miters" 2>/dev/null | awk '{print $1}'); then
    local proof
    proof=$(MITER_OUT="$out/miter" bash dv/mutants/miter.sh "$id")
    case "$proof" in
      PROVED*) echo "PROVED $id survived $test, proved unobservable by its miter ($unit $path:$line)" ;;
      *) echo "FAIL $id survived $test, $proof" ;;
    esac
  elif grep -qx "$id" <(grep -v '^#' "$equivalent" 2>/dev/null | awk '{print $1}'); then
    echo "EQUIV $id (proof outside CI, make mutants-prove)"
  elif grep -qx "$id" <(grep -v '^#' "$waived" 2>/dev/null | awk '{print $1}'); then
    local reason
    reason=$(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$waived")
    if [ -n "$reason" ]; then
      echo "WAIVED $id $reason"
    else
      echo "FAIL $id survived $test, waived without a reason ($unit $path:$line)"
    fi
  elif grep -qx "$id" <(grep -v '^#' "$known" 2>/dev/null | awk '{print $1}'); then
    echo "KNOWN $id survived $test, a listed known issue ($unit $path:$line)"
  else
    echo "FAIL $id survived $test ($unit $path:$line)"
  fi
}
export -f run_mutant
export out waived equivalent known miters sim_error

tail -n +2 "$table" | while IFS=$'\t' read -r id unit path line kind op old new test; do
  if echo "$enabled" | grep -qx "$unit"; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$path" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -r -n 7 -P "$jobs" bash -c 'run_mutant "$@"' _ > "$out/results.txt"
status=$?
sort "$out/results.txt"

# Every enabled mutant must have a result line
missing=0
for id in $(tail -n +2 "$table" | awk -F'\t' 'NR == FNR {on[$1] = 1; next} $2 in on {print $1}' \
  <(echo "$enabled") - | awk 'NR == FNR {done[$2] = 1; next} !($1 in done)' "$out/results.txt" -); do
  echo "FAIL $id no result"
  missing=$((missing + 1))
done
if [ $status -ne 0 ]; then
  echo "FAIL mutants: runner exit $status"
fi
[ $status -eq 0 ] && [ $missing -eq 0 ]

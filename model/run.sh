#!/bin/bash
# Model-check the same-line protocol, the pick pipeline and the copy window (make model)

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/model
limit=300
threads=${MODEL_THREADS:-$(nproc)}
# MODELS limits the run to the models named, for example MODELS=copy_window
models=${MODELS:-}
status=0

for tool in rumur cc timeout nproc; do
  if ! command -v "$tool" >/dev/null; then
    echo "model: $tool not found"
    exit 1
  fi
done
mkdir -p "$out"

# Each rule switch, cleared alone, must give this failure. Switch runs take one
# thread, so the search stays breadth-first and finds the shortest
# counterexample, because with more threads another failure can come first.
# A switch whose counterexample lies deep takes every thread (all) instead.
counterexamples="
same_line COALESCE_GUARD 1 read returned data other than the last write admitted before it
same_line RMW_AFTER_OLDER_WR 1 read returned data other than the last write admitted before it
same_line FREE_READ_AT_DECODE 1 scrub write-back carries stale data
same_line SCRUB_DROP_ON_HOST_WRITE 1 scrub write-back carries stale data
same_line POISON_CLEAR_BY_UNION 1 a write-buffer entry is poisoned exactly when it holds unknown data
same_line POISON_ON_FORWARD 1 read returned data other than the last write admitted before it
same_line POISON_ONLY_IF_TAKEN 1 a write-buffer entry is poisoned exactly when it holds unknown data
pick DROP_PREVIOUS_HIT 1 command in the cycle after REF
pick DROP_SAME_CYCLE 1 row and column command to one bank in one cycle
pick DROP_BUS_REPEAT 1 ACTs in consecutive cycles (tRRD_S)
pick DRAIN_ISSUABLE_ONLY all no RD for too long while an aged read waits
pick REFRESH_HOLDS_COLUMNS 1 no REF for too long while a refresh is forced
copy_window LOCK 1 read returned data other than the last write granted before it
copy_window COPY_WRITE_AT_DECODE 1 read returned data other than the last write granted before it
copy_window COPY_WRITE_AT_FORWARD 1 deadlock
copy_window REDIRECT_AT_INSERT 1 read returned data other than the last write granted before it
copy_window RESERVE 1 no lost write
copy_window SCRUB_DROP_ON_COPY 1 scrub write-back carries stale data
copy_window RETRY_THEN_POISON 1 a write-buffer entry is poisoned exactly when it holds unknown data
copy_window PPR_AFTER_ROW_DRAIN 1 read returned data other than the last write granted before it"

fail() {
  echo "$1: FAILED, $2"
  status=1
}

# check NAME MODEL THREADS EXPECTED-FAILURE [CONSTANT=VALUE ...]
# An empty EXPECTED-FAILURE means that the run must find no error.
check() {
  local name=$1 model=$2 count=$3 expect=$4
  shift 4
  local source=$root/model/$model.m setting constant value
  if [ -n "$models" ] && [[ " $models " != *" $model "* ]]; then
    return
  fi
  if [ $# -gt 0 ]; then
    cp "$source" "$out/$name.m"
    for setting in "$@"; do
      constant=${setting%%=*}
      value=${setting#*=}
      sed -i "s/^  $constant: .*;/  $constant: $value;/" "$out/$name.m"
      if ! grep -q "^  $constant: $value;" "$out/$name.m"; then
        fail "$name" "no constant $constant in the model"
        return
      fi
    done
    source=$out/$name.m
  fi

  if ! rumur --quiet --threads "$count" --deadlock-detection stuck \
       --output "$out/$name.c" "$source" > "$out/$name.rumur.log" 2>&1; then
    fail "$name" "rumur could not translate it (see $out/$name.rumur.log)"
    return
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread \
       > "$out/$name.cc.log" 2>&1; then
    fail "$name" "the verifier did not compile (see $out/$name.cc.log)"
    return
  fi

  local start=$SECONDS rc
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  local seconds=$((SECONDS - start))
  local states
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .* rules fired.*/\1/p' \
           "$out/$name.log" | tail -n 1)
  local found
  found=$(grep -A 2 "error trace for the error" "$out/$name.log" \
          | sed -n '3s/^[[:space:]]*//p')
  [ -z "$found" ] && found=$(grep -m 1 "not hit" "$out/$name.log")

  if [ "$rc" -eq 124 ]; then
    fail "$name" "ran past $limit s"
  elif [ -z "$expect" ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
      echo "$name: no error found, $states states, $seconds s"
    else
      fail "$name" "${found:-exit code $rc}"
    fi
  elif [ "$rc" -ne 0 ] && [[ "$found" == *"$expect"* ]]; then
    echo "$name: counterexample as expected ($expect), $states states, $seconds s"
  else
    fail "$name" "expected \"$expect\", got \"${found:-exit code $rc}\""
  fi
}

check same_line same_line "$threads" ""
check pick pick "$threads" ""
check pick_write_wait pick "$threads" "" CHECK_READ_WAIT=false CHECK_WRITE_WAIT=true
check copy_window copy_window "$threads" ""
check copy_window_two_reads copy_window "$threads" "" HOST_READS=2 HOST_WRITES=1
while read -r model switch count expect; do
  [ "$count" = all ] && count=$threads
  [ -n "$model" ] && check "${model}_without_$switch" "$model" "$count" "$expect" "$switch=false"
done <<< "$counterexamples"

exit $status

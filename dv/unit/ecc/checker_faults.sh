#!/usr/bin/env bash
# Plants one fault per ECC checker assertion in a copy of the tree and looks for its message.
# These are deliberate test bugs: the product files are never changed. A fault counts as
# caught only when its own assertion fires, whatever else fails.
# Usage: dv/unit/ecc/checker_faults.sh   (from the repository root; SIM names the simulator)
set -u
: "${SIM:?SIM must name the simulator command}"
out=${FAULT_OUT:-build/ecc_faults}
mkdir -p "$out"

# id|file|old text|new text|test|message of the assertion that must fire
faults=$(
  cat <<'EOF'
value|rtl/sl_ecc_dec.v|gf_pow(255 - FIRST_DATA - dev)|gf_pow(254 - FIRST_DATA - dev)|ecc_vectors_s1|against the code's
misaddr|rtl/sl_ecc_dec.v|if (common_pos >= FIRST_VIRT)|if (common_pos > FIRST_VIRT)|ecc_vectors_s1|against the code's
dec_valid|rtl/sl_ecc_dec.v|else line_valid_reg <= syn_valid_reg & syn_half_reg;|else line_valid_reg <= syn_valid_reg;|ecc_vectors_s1|is not the second half delayed
position|rtl/sl_ecc_dec.v|report_pos = POS_NONE;|report_pos = {POS_W{1'b0}};|ecc_vectors_s1|position field disagrees
poison|rtl/sl_ecc_dec.v|slot_nonzero_reg, first_s2, first_s1};|slot_nonzero_reg, first_s2, first_s1 ^ 8'h01};|ecc_vectors_s1|without the poison syndromes
result|rtl/sl_ecc_dec.v|if (common_pos >= FIRST_VIRT) result = `SL_ECC_MISADDR;|if (common_pos >= FIRST_VIRT) result = 3'd5;|ecc_vectors_s1|outside the defined set
mask|rtl/sl_ecc_dec.v|report_pos, slot_nonzero_reg, first_s2|report_pos, (result == `SL_ECC_UE) ? 8'd0 : slot_nonzero_reg, first_s2|ecc_vectors_s1|codeword mask disagrees
unchanged|rtl/sl_ecc_dec.v|(result == `SL_ECC_CE) ? corrected : slot_data_reg;|(result != `SL_ECC_OK) ? corrected : slot_data_reg;|ecc_vectors_s1|not corrected comes back changed
one_device|rtl/sl_ecc_dec.v|wire hit = slot_found_reg[cw] && (at == FIRST_DATA + dev);|wire hit = slot_found_reg[cw] && (at >= FIRST_DATA + dev);|ecc_vectors_s1|outside its located device
known|rtl/sl_ecc_dec.v|out_result_reg <= result;|out_result_reg <= (result == `SL_ECC_UE) ? 3'bxxx : result;|ecc_vectors_s1|unknown result or syndrome
enc_valid|rtl/sl_ecc_enc.v|else valid_reg <= s_wdata_valid;|else valid_reg <= s_wdata_valid & s_wdata_half;|ecc_vectors_s1|does not follow s_wdata_valid
half_order|rtl/sl_phy.v|rd_half_reg <= half_reg;|rd_half_reg <= 1'b1;|top_ecc_double|out of order
EOF
)

caught=0
missed=0
while IFS='|' read -r id file old new test message; do
  [ -n "$id" ] || continue
  dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir/"

  # Exactly one place must hold the old text
  if ! OLD="$old" NEW="$new" python3 - "$dir/$file" <<'PY'; then
import os, sys
path = sys.argv[1]
text = open(path).read()
if text.count(os.environ["OLD"]) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"]))
PY
    echo "MISSED $id: the text to change is not in $file exactly once"
    missed=$((missed + 1))
    continue
  fi

  spec=$(grep -hv '^\s*#' dv/unit/ecc/tests.list dv/tests/top.list | awk -v t="$test" '$1 == t' | head -1)
  if [ -z "$spec" ]; then
    echo "MISSED $id: no test $test"
    missed=$((missed + 1))
    continue
  fi
  set -- $spec
  flist=$2
  top=$3
  seed=$4
  shift 4
  (cd "$dir" && timeout "${TEST_TIMEOUT:-1200}" $SIM -f "$flist" --top "$top" --seed "$seed" "$@") \
    < /dev/null > "$dir/sim.log" 2>&1
  if grep -qF "$message" "$dir/sim.log"; then
    echo "CAUGHT $id ($test): $(grep -F -m 1 "$message" "$dir/sim.log")"
    caught=$((caught + 1))
  else
    echo "MISSED $id ($test): no \"$message\" in $dir/sim.log"
    missed=$((missed + 1))
  fi
done <<< "$faults"

echo "checker faults: $caught passed, $missed failed"
[ "$missed" -eq 0 ] && [ "$caught" -gt 0 ]

#!/usr/bin/env bash
# Usage: run.sh [SEED]
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
seed=${1:-${SEED:-1}}
build=${BUILD_DIR:-$root/build/pol_dec}
mkdir -p "$build"
# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

need_tools verilator slang python3

sources=(rtl/common/wz_pkg.sv rtl/common/wz_ram_1r1w.sv rtl/common/wz_fifo.sv rtl/uci/wz_uci_pkg.sv
  rtl/uci/wz_pol_dec_pkg.sv rtl/uci/wz_pol_fg.sv rtl/uci/wz_pol_sel.sv rtl/uci/wz_pol_ptr.sv
  rtl/uci/wz_pol_ctl.sv rtl/uci/wz_pol_mask.sv rtl/uci/wz_pol_llr.sv rtl/uci/wz_pol_psum.sv
  rtl/uci/wz_pol_path.sv rtl/uci/wz_pol_trace.sv rtl/uci/wz_pol_dec.sv)

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/pol_dec/lint.vlt "${sources[@]}" \
  --top-module wz_pol_dec >"$build/lint.log" 2>&1
count $? "verilator lint (see $build/lint.log)"
slang -q -Werror "${sources[@]}" --top wz_pol_dec >"$build/slang.log" 2>&1
count $? "slang (see $build/slang.log)"

# BUILDS AND VECTORS
# The list size comes from wz_cfg_t through the bench parameter POL_LIST. List
# size 8 is the design's; sizes 4 and 2 decode fewer cases against the model's
# decoding at the same list size. The three builds and their vector sets are
# made side by side, each in its own folder (obj_listL, vectors_listL_sS).
declare -A cases=([8]=${CASES:-40} [4]=10 [2]=10)

prepare() {
  local list=$1 vectors=$build/vectors_list$1_s$seed
  rm -rf "$vectors"
  verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
    ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_pol_dec -GPOL_LIST="$list" \
    -Mdir "$build/obj_list$list" -o tb_pol_dec "${sources[@]}" dv/unit/pol_dec/tb_pol_dec.sv \
    >"$build/build_list$list.log" 2>&1 || return 1
  cached_vectors "$vectors" "pol_dec --seed $seed --cases ${cases[$list]} --list-size $list" \
    generate "$vectors" "${cases[$list]}" "$list" >"$build/gen_list$list.log" 2>&1 || return 2
}

generate() {
  (cd dv/model && python3 -m wz_model.uci_vectors --out "$1" --seed "$seed" --units dec --cases "$2" \
    --list-size "$3")
}

declare -A prep_pid
start() {
  prepare "$1" &
  prep_pid[$1]=$!
}

# Returns 0 when the build and vectors of list size $1 are ready.
finish() {
  wait "${prep_pid[$1]}"
  case $? in
    0)
      cat "$build/gen_list$1.log"
      return 0
      ;;
    1) count 1 "list-$1 bench build (see $build/build_list$1.log)" ;;
    *) count 1 "list-$1 vector generation (see $build/gen_list$1.log)" ;;
  esac
  return 1
}

# A run that stops at its first failure prepares list sizes 4 and 2 only
# after the list-8 runs have passed.
start 8
if [[ -z ${WZ_FIRST_FAILURE:-} ]]; then
  start 4
  start 2
fi

# RUN
# The default run stalls the block hand-over and the output at random and
# puts a marker block after every seventh block. The heavy run stalls harder,
# puts a marker after every third block.
# The measure run has no stalls and no markers, and prints the cycles from
# each block's hand-over to its last output word.
simulate() {
  local list=$1 name=$2
  shift 2
  local log=$build/$name.log
  timeout 1800 "$build/obj_list$list/tb_pol_dec" +dir="$build/vectors_list${list}_s$seed" \
    "$random_start" +verilator+seed+"$seed" ${WZ_COVERAGE:+"+verilator+coverage+file+$build/$name.dat"} "$@" >"$log" 2>&1
  local rc=$?
  grep "^FAIL\|%Error\|Assert" "$log" | head -30
  tally_log "$log" "$name" "$rc"
}

if finish 8; then
  simulate 8 sim
  simulate 8 heavy +gap_pct=60 +ready_pct=30 +marker_every=3
  simulate 8 measure +gap_pct=0 +ready_pct=100 +marker_every=0
  python3 dv/unit/pol_dec/cycles.py "$build/vectors_list8_s$seed/dec_cases.txt" "$build/measure.log"
  count $? "cycle summary (see $build/measure.log)"
fi
for list in 4 2; do
  [[ -z ${prep_pid[$list]:-} ]] && start "$list"
  finish "$list" && simulate "$list" "list$list"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

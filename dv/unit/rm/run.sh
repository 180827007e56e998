#!/usr/bin/env bash
# Usage: run.sh [SEED]
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
seed=${1:-${SEED:-1}}
build=${BUILD_DIR:-$root/build/rm}
vectors=$build/vectors_s$seed
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh
need_tools verilator slang python3

sources=(rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv rtl/common/wz_w_issue.sv rtl/seg/wz_seg_div.sv
  rtl/dl/wz_rm_pkg.sv rtl/dl/wz_rm_row.sv rtl/dl/wz_rm_wr.sv rtl/dl/wz_rm.sv)

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/rm/unit.vlt "${sources[@]}" --top-module wz_rm >"$build/lint.log" 2>&1
count $? "verilator lint (see $build/lint.log)"
slang -q "${sources[@]}" --top wz_rm -Werror >"$build/slang.log" 2>&1
count $? "slang (see $build/slang.log)"

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_rm -Mdir "$build/obj" -o tb_rm "${sources[@]}" dv/unit/rm/tb_rm.sv \
  >"$build/build.log" 2>&1; then
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# VECTORS
if ! cached_vectors "$vectors" "rm --seed $seed" python3 dv/unit/rm/gen_cases.py --seed "$seed" --out "$vectors" \
  >"$build/gen.log" 2>&1; then
  count 1 "vector generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi
cat "$build/gen.log"

# RUN
# The stall run holds back hand-overs, AW, W, B and done at random. The
# measure run has no stalls and prints the merge rate of every job.
simulate() {
  local name=$1
  local log=$build/$1.log
  local data=$build/$1.dat
  shift
  timeout 1800 "$build/obj/tb_rm" +dir="$vectors" "$random_start" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$data"} "$@" >"$log" 2>&1
  local rc=$?
  grep "^FAIL\|^ERROR\|^case" "$log"
  tally_log "$log" "$name" "$rc"
}

simulate stall
simulate heavy_stall +cw_gap=70 +aw_ready=25 +w_ready=30 +b_delay=200 +done_ready=10
simulate measure +measure

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

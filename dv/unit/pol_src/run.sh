#!/usr/bin/env bash
# Usage: run.sh [SEED]
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
seed=${1:-${SEED:-1}}
build=${BUILD_DIR:-$root/build/pol_src}
vectors=$build/vectors_s$seed
mkdir -p "$build"

source dv/unit/bench_lib.sh
need_tools verilator slang python3

common=(rtl/common/wz_pkg.sv rtl/uci/wz_uci_pkg.sv rtl/uci/wz_pol_seq_pkg.sv rtl/uci/wz_pol_src_pkg.sv
  rtl/common/wz_ram_1r1w.sv rtl/common/wz_fifo.sv rtl/common/wz_fifo_ram.sv)
src=(rtl/uci/wz_pol_src_rd.sv rtl/uci/wz_pol_src_walk.sv rtl/uci/wz_pol_src.sv)
chbuf=(rtl/uci/wz_pol_chbuf_bank.sv rtl/uci/wz_pol_chbuf.sv)
cons=(rtl/uci/wz_pol_cons.sv)

# LINT
for top in wz_pol_src wz_pol_chbuf; do
  if [ "$top" = wz_pol_src ]; then files=("${common[@]}" "${src[@]}"); else files=("${common[@]}" "${chbuf[@]}"); fi
  verilator --lint-only -Wall lint/waivers.vlt dv/unit/pol_src/unit.vlt "${files[@]}" --top-module "$top" \
    >"$build/lint_$top.log" 2>&1
  count $? "verilator lint of $top (see $build/lint_$top.log)"
  slang -q "${files[@]}" --top "$top" -Werror >"$build/slang_$top.log" 2>&1
  count $? "slang of $top (see $build/slang_$top.log)"
done

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_pol_src -Mdir "$build/obj" -o tb_pol_src \
  "${common[@]}" "${src[@]}" "${chbuf[@]}" "${cons[@]}" dv/unit/pol_src/tb_pol_src.sv >"$build/build.log" 2>&1; then
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# VECTORS
if ! cached_vectors "$vectors" "pol_src --seed $seed --cases 30" \
  python3 dv/unit/pol_src/gen_cases.py --out "$vectors" --seed "$seed" --cases 30 >"$build/gen.log" 2>&1; then
  count 1 "vector generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi
cat "$build/gen.log"

# RUN
# The default run stalls AR, R, the block hand-over and the decoder's reads
# at random. The heavy run stalls harder. The measure run has a fixed
# 100-cycle read latency, no stalls and a decoder that holds each buffer for
# the 5,600 cycles of an N = 1,024 decode, and prints the rate of every block.
simulate() {
  local name=$1
  local log=$build/$1.log
  local data=$build/$1.dat
  shift
  timeout 1800 "$build/obj/tb_pol_src" +dir="$vectors" "$random_start" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$data"} "$@" >"$log" 2>&1
  local rc=$?
  grep "^FAIL\|^ERROR\|^measure: [0-9.]* LLRs\|^measure: at most\|^checked\|^abort:" "$log" | head -30
  tally_log "$log" "$name" "$rc"
}

simulate stall
simulate heavy_stall +ar_ready=20 +r_gap=60 +lat_max=400 +blk_ready=10 +rd_gap=60 +hold_max=2000 +job_gap=20
simulate measure +measure +ar_ready=100 +r_gap=0 +lat_min=100 +lat_max=100 +blk_ready=100 +rd_gap=0 \
  +hold_min=5600 +hold_max=5600 +job_gap=0
simulate serial +measure +serial +ar_ready=100 +r_gap=0 +lat_min=100 +lat_max=100 +blk_ready=100 +rd_gap=0 \
  +hold_min=5600 +hold_max=5600 +job_gap=0
grep "^measure: job.*segments" "$build/serial.log"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

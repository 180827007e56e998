#!/usr/bin/env bash
# Lints and runs the wz_enc_src / wz_enc bench, prints "N passed, M failed".
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
build=${BUILD_DIR:-$root/build/enc}
seed=${SEED:-1}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh
need_tools verilator slang python3

# The encoder's own files, not the whole downlink list, so lint sees no unused unit.
sources=(-f rtl/common/common.f rtl/crc/wz_crc.sv rtl/engine/wz_ldpc_rom_pkg.sv
  rtl/engine/wz_ldpc_shift.sv rtl/dl/wz_enc_pkg.sv rtl/dl/wz_enc_src_rd.sv
  rtl/dl/wz_enc_src_col.sv rtl/dl/wz_enc_src.sv rtl/dl/wz_enc_rot.sv rtl/dl/wz_enc_par.sv
  rtl/dl/wz_enc.sv)

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/enc/lint.vlt "${sources[@]}" \
  dv/unit/enc/wz_enc_lint_top.sv --top-module wz_enc_lint_top >"$build/lint.log" 2>&1
count $? "verilator lint (see $build/lint.log)"
slang -q -Werror "${sources[@]}" dv/unit/enc/wz_enc_lint_top.sv --top wz_enc_lint_top \
  >"$build/slang.log" 2>&1
count $? "slang (see $build/slang.log)"

# VECTORS
if ! python3 dv/unit/enc/gen_cases.py --seed "$seed" --out "$build/cases.txt" >"$build/gen.log" 2>&1; then
  count 1 "case generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# BUILD AND RUN
if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_enc -Mdir "$build/obj" -o tb_enc \
  "${sources[@]}" dv/unit/enc/tb_enc.sv >"$build/build.log" 2>&1; then
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi
timeout 600 "$build/obj/tb_enc" +cases="$build/cases.txt" "$random_start" +verilator+seed+"$seed" \
  ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage.dat"} >"$build/sim.log" 2>&1
rc=$?
grep "^FAIL\|^measure\|%Error\|Assert" "$build/sim.log" | head -40
tally_log "$build/sim.log" "simulation" "$rc"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

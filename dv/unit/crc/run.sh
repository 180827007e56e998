#!/usr/bin/env bash
# Builds and runs the wz_crc / wz_bitpack bench, prints "N passed, N failed".
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
build=${BUILD_DIR:-$root/build/crc}
seed=${SEED:-1}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

# LINT
verilator --lint-only -Wall lint/waivers.vlt rtl/common/wz_pkg.sv rtl/crc/wz_crc.sv \
  --top-module wz_crc >"$build/lint_crc.log" 2>&1
count $? "verilator lint of wz_crc"
verilator --lint-only -Wall rtl/crc/wz_bitpack.sv >"$build/lint_bitpack.log" 2>&1
count $? "verilator lint of wz_bitpack"
slang -q rtl/common/wz_pkg.sv rtl/crc/wz_crc.sv rtl/crc/wz_bitpack.sv >"$build/slang.log" 2>&1
count $? "slang"

# SIMULATION, two packer widths
for in_w in 384 48; do
  dir=$build/in$in_w
  mkdir -p "$dir"
  if ! python3 dv/unit/crc/gen_cases.py --seed "$seed" --in-w "$in_w" --out "$dir/cases.txt" \
    >"$dir/gen.log" 2>&1; then
    count 1 "case generation for IN_W=$in_w"
    cat "$dir/gen.log"
    continue
  fi
  if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 ${WZ_COVERAGE:+--coverage-line --coverage-user} \
    -GIN_W="$in_w" --top-module tb_crc -Mdir "$dir/obj" -o tb_crc \
    rtl/common/wz_pkg.sv rtl/crc/wz_crc.sv rtl/crc/wz_bitpack.sv dv/unit/crc/tb_crc.sv \
    >"$dir/build.log" 2>&1; then
    count 1 "bench build for IN_W=$in_w"
    tail -20 "$dir/build.log"
    continue
  fi
  timeout 600 "$dir/obj/tb_crc" +cases="$dir/cases.txt" "$random_start" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$dir/coverage.dat"} >"$dir/sim.log" 2>&1
  rc=$?
  grep "FAIL\|Error\|Assert" "$dir/sim.log" | head -20
  tally_log "$dir/sim.log" "IN_W=$in_w" "$rc"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

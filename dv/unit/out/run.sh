#!/usr/bin/env bash
# Builds and runs the wz_out bench with random stalls and at full speed, in
# in-order mode and with four cells in deadline mode.
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
build=${BUILD_DIR:-$root/build/out}
seed=${SEED:-1}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

sources=(rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv rtl/common/wz_w_issue.sv rtl/common/wz_ram_1r1w.sv
  $(cat rtl/crc/crc.f rtl/out/out.f))

# LINT
verilator --lint-only -Wall lint/waivers.vlt "${sources[@]}" --top-module wz_out \
  >"$build/lint.log" 2>&1
count $? "verilator lint of wz_out"
slang -q "${sources[@]}" --top wz_out >"$build/slang.log" 2>&1
count $? "slang"

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 ${WZ_COVERAGE:+--coverage-line --coverage-user} \
  --top-module tb_out -Mdir "$build/obj" -o tb_out "${sources[@]}" \
  dv/unit/out/tb_out_mem.sv dv/unit/out/tb_out.sv >"$build/build.log" 2>&1; then
  count 1 "bench build"
  tail -20 "$build/build.log"
  echo "$passed passed, $failed failed"
  exit 1
fi

# SIMULATION
for run in random:0 random:1 random:2 fast:0 deadline:0 deadline:1 deadline_fast:0; do
  mode=${run%:*}
  run_seed=$((seed + ${run#*:}))
  dir=$build/$mode$run_seed
  mkdir -p "$dir"
  extra=()
  gen=()
  case $mode in
    fast) extra=(+fast) gen=(--big) ;;
    deadline) gen=(--deadline) ;;
    deadline_fast) extra=(+fast) gen=(--deadline) ;;
  esac
  if ! python3 dv/unit/out/gen_cases.py --seed "$run_seed" "${gen[@]}" --out "$dir/cases.txt" \
    >"$dir/gen.log" 2>&1; then
    count 1 "case generation ($mode, seed $run_seed)"
    cat "$dir/gen.log"
    continue
  fi
  timeout 600 "$build/obj/tb_out" +cases="$dir/cases.txt" "$random_start" +verilator+seed+"$run_seed" "${extra[@]}" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$dir/coverage.dat"} \
    >"$dir/sim.log" 2>&1
  rc=$?
  grep "FAIL\|Error\|ERROR" "$dir/sim.log" | head -20
  tally_log "$dir/sim.log" "$mode, seed $run_seed" "$rc"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Lints wz_ucq, sweeps its code parameters and runs the queue bench at two seeds.
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/ucq}
mkdir -p "$build"

source dv/unit/bench_lib.sh
need_tools verilator slang python3

sources=(-f rtl/common/common.f rtl/uci/wz_uci_pkg.sv rtl/uci/wz_ucq_code.sv rtl/uci/wz_ucq_regs.sv
  rtl/uci/wz_ucq.sv)

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/pol_out/lint.vlt "${sources[@]}" \
  --top-module wz_ucq > "$build/lint.log" 2>&1
count $? "verilator lint of wz_ucq (see $build/lint.log)"
slang -Werror "${sources[@]}" --top wz_ucq > "$build/slang.log" 2>&1
count $? "slang of wz_ucq (see $build/slang.log)"

# CODE PARAMETER SWEEP
if ! python3 dv/unit/ucq/gen_code_cases.py --out "$build/code_cases.txt" > "$build/gen_code.log" 2>&1; then
  count 1 "code case generation (see $build/gen_code.log)"
elif ! verilator --binary --assert --timing -j 2 -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} -Mdir "$build/obj_code" --top-module tb_ucq_code \
  "${sources[@]}" dv/tb/wz_tb_pkg.sv dv/unit/ucq/tb_ucq_code.sv > "$build/build_code.log" 2>&1; then
  count 1 "code bench build (see $build/build_code.log)"
else
  cat "$build/gen_code.log"
  timeout 600 "$build/obj_code/Vtb_ucq_code" "$random_start" +verilator+seed+1 +cases="$build/code_cases.txt" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_code.dat"} > "$build/sim_code.log" 2>&1
  timeout_check $? "code sweep"
  grep -E '^[0-9]+ cases' "$build/sim_code.log"
  grep -E '^(FAIL|ERROR|%Error|watchdog)' "$build/sim_code.log" | head -40
  tally_log "$build/sim_code.log" "code sweep"
fi

# QUEUE BENCH
if ! verilator --binary --assert --timing -j 2 -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} -Mdir "$build/obj" --top-module tb_ucq \
  "${sources[@]}" dv/tb/wz_tb_pkg.sv dv/bfm/wz_apb_master.sv dv/bfm/wz_axi_mem.sv \
  dv/unit/ucq/tb_ucq.sv > "$build/build.log" 2>&1; then
  count 1 "queue bench build (see $build/build.log)"
else
  for seed in 1 2; do
    cases="$build/cases_$seed.txt"
    if ! python3 dv/unit/ucq/gen_cases.py --seed "$seed" --out "$cases" > "$build/gen_$seed.log" 2>&1; then
      count 1 "seed $seed: case generation (see $build/gen_$seed.log)"
      continue
    fi
    cat "$build/gen_$seed.log"
    timeout 600 "$build/obj/Vtb_ucq" +cases="$cases" "$random_start" +verilator+seed+"$seed" \
      ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_$seed.dat"} > "$build/sim_$seed.log" 2>&1
    timeout_check $? "queue seed $seed"
    grep -E '^(FAIL|ERROR|%Error|watchdog)' "$build/sim_$seed.log" | head -40
    tally_log "$build/sim_$seed.log" "queue seed $seed"
  done
fi

echo "$passed passed, $failed failed"
[[ "$failed" == 0 ]]

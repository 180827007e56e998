#!/usr/bin/env bash
# Lints wz_uci and runs the subsystem bench on the model's jobs.
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/uci}
mkdir -p "$build"

source dv/unit/bench_lib.sh
need_tools verilator slang python3

sources=(-f rtl/common/common.f -f rtl/uci/uci.f)

# LINT
verilator --lint-only -Wall lint/waivers.vlt "${sources[@]}" --top-module wz_uci > "$build/lint.log" 2>&1
count $? "verilator lint of wz_uci (see $build/lint.log)"
slang -q -Werror "${sources[@]}" --top wz_uci > "$build/slang.log" 2>&1
count $? "slang of wz_uci (see $build/slang.log)"

# BENCH
if ! verilator --binary --assert --timing -j 2 --build-jobs 2 -O2 -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} -Mdir "$build/obj" --top-module tb_uci \
  "${sources[@]}" rtl/dl/wz_sys_arb.sv dv/tb/wz_tb_pkg.sv dv/bfm/wz_apb_master.sv dv/bfm/wz_axi_mem.sv \
  dv/unit/uci/tb_uci.sv > "$build/build.log" 2>&1; then
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# The plain set runs at two seeds and the error set (read error, abort, write
# error, all-zero DTX) at one.
for run in ${RUNS:-plain:1 plain:2 errors:1}; do
  set_name=${run%:*}
  seed=${run#*:}
  flag=()
  [[ "$set_name" == errors ]] && flag=(--errors)
  cases="$build/cases_${set_name}_$seed"
  if ! python3 dv/unit/uci/gen_cases.py --seed "$seed" "${flag[@]}" --out "$cases" \
    > "$build/gen_${set_name}_$seed.log" 2>&1; then
    count 1 "$set_name seed $seed: case generation (see $build/gen_${set_name}_$seed.log)"
    continue
  fi
  cat "$build/gen_${set_name}_$seed.log"
  log="$build/sim_${set_name}_$seed.log"
  timeout 900 "$build/obj/Vtb_uci" +dir="$cases" "$random_start" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_${set_name}_$seed.dat"} > "$log" 2>&1
  timeout_check $? "$set_name seed $seed"
  grep -E '^(batch|jobs|bursts|cover|finished)' "$log"
  grep -E '^(FAIL|ERROR|%Error|watchdog)' "$log" | head -40
  tally_log "$log" "$set_name seed $seed"
done

echo "$passed passed, $failed failed"
[[ "$failed" == 0 ]]

#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/dlq}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

for lanes in 384 256; do
  obj="$build/obj_$lanes"
  log="$build/sim_$lanes.log"
  cases="$build/cases_$lanes.txt"
  if ! python3 dv/unit/dlq/gen_cases.py --lanes "$lanes" --out "$cases" > "$build/gen_$lanes.log" 2>&1; then
    count 1 "lanes $lanes: case generation (see $build/gen_$lanes.log)"
    continue
  fi
  if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
      -DLANES="$lanes" -Mdir "$obj" --top-module tb_dlq --build-jobs 2 \
      -f rtl/common/common.f -f rtl/seg/seg.f rtl/jobq/wz_jobq_regs.sv \
      rtl/dl/wz_dlq_regs.sv rtl/dl/wz_dlq.sv rtl/dl/wz_apb_page.sv \
      dv/tb/wz_tb_pkg.sv dv/bfm/wz_apb_master.sv dv/bfm/wz_axi_mem.sv dv/unit/dlq/tb_dlq.sv \
      > "$build/build_$lanes.log" 2>&1; then
    count 1 "lanes $lanes: build (see $build/build_$lanes.log)"
    continue
  fi
  timeout 600 "$obj/Vtb_dlq" "$random_start" +verilator+seed+1 +cases="$cases" ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_$lanes.dat"} > "$log" 2>&1
  timeout_check $? "lanes $lanes"
  grep -E '^(FAIL|ERROR|%Error|watchdog)' "$log" | head -40
  tally_log "$log" "lanes $lanes"
done
echo "$passed passed, $failed failed"
[[ "$failed" == 0 ]]

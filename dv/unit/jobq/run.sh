#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/jobq}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

for lanes in 384 256; do
  obj="$build/obj_$lanes"
  log="$build/sim_$lanes.log"
  if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
      -DLANES="$lanes" -Mdir "$obj" --top-module tb_wz_jobq \
      -f rtl/common/common.f -f rtl/seg/seg.f -f rtl/jobq/jobq.f dv/unit/jobq/tb_wz_jobq.sv \
      > "$build/build_$lanes.log" 2>&1; then
    count 1 "lanes $lanes: build (see $build/build_$lanes.log)"
    continue
  fi
  timeout 120 "$obj/Vtb_wz_jobq" ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_$lanes.dat"} > "$log" 2>&1
  timeout_check $? "lanes $lanes"
  grep -E '^(FAIL|%Error|watchdog)' "$log"
  tally_log "$log" "lanes $lanes"
done
echo "$passed passed, $failed failed"
[[ "$failed" == 0 ]]

#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/jobq}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

# lanes and job slots of each run
for run in 384:8 256:8 384:4; do
  lanes=${run%:*}
  slots=${run#*:}
  name=$lanes
  what="lanes $lanes"
  if [[ "$slots" != 8 ]]; then
    name=${lanes}_slots$slots
    what="lanes $lanes, $slots slots"
  fi
  obj="$build/obj_$name"
  log="$build/sim_$name.log"
  if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
      -DLANES="$lanes" -DJOB_SLOTS="$slots" -Mdir "$obj" --top-module tb_wz_jobq \
      -f rtl/common/common.f -f rtl/seg/seg.f -f rtl/jobq/jobq.f dv/unit/jobq/tb_wz_jobq.sv \
      > "$build/build_$name.log" 2>&1; then
    count 1 "$what: build (see $build/build_$name.log)"
    continue
  fi
  timeout 120 "$obj/Vtb_wz_jobq" "$random_start" +verilator+seed+1 ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_$name.dat"} > "$log" 2>&1
  timeout_check $? "$what"
  grep -E '^(FAIL|%Error|watchdog)' "$log"
  tally_log "$log" "$what"
done
echo "$passed passed, $failed failed"
[[ "$failed" == 0 ]]

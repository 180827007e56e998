#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/jobq}
mkdir -p "$build"

passed=0
failed=0
for lanes in 384 256; do
  obj="$build/obj_$lanes"
  log="$build/sim_$lanes.log"
  if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
      -DLANES="$lanes" -Mdir "$obj" --top-module tb_wz_jobq \
      -f rtl/common/common.f -f rtl/seg/seg.f -f rtl/jobq/jobq.f dv/unit/jobq/tb_wz_jobq.sv \
      > "$build/build_$lanes.log" 2>&1; then
    echo "lanes $lanes: build failed (see $build/build_$lanes.log)"
    failed=$((failed + 1))
    continue
  fi
  timeout 120 "$obj/Vtb_wz_jobq" ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_$lanes.dat"} > "$log" 2>&1
  grep -E '^(FAIL|%Error|watchdog)' "$log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "lanes $lanes: no result (see $log)"
    failed=$((failed + 1))
    continue
  fi
  echo "lanes $lanes: $line"
  p=$(echo "$line" | awk '{print $1}')
  f=$(echo "$line" | awk '{print $3}')
  if grep -q '^%Error' "$log" && [[ "$f" == 0 ]]; then
    f=1
  fi
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
[[ "$failed" == 0 ]]

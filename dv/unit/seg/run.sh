#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/seg}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

if ! python3 dv/unit/seg/gen_cases.py --seed "${SEED:-1}" --out "$build/cases.txt"; then
  count 1 "case generation"
  echo "$passed passed, $failed failed"
  exit 1
fi

if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
  -Mdir "$build/obj" --top-module tb_wz_seg \
  -f rtl/common/common.f -f rtl/seg/seg.f dv/unit/seg/tb_wz_seg.sv \
  > "$build/build.log" 2>&1; then
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

timeout 300 "$build/obj/Vtb_wz_seg" "$random_start" +verilator+seed+1 +cases="$build/cases.txt" ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage.dat"} > "$build/sim.log" 2>&1
timeout_check $? "simulation"
grep -vE '^(- |[0-9]+ passed, [0-9]+ failed$)' "$build/sim.log"
tally_log "$build/sim.log" "simulation"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

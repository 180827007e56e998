#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/seg}
mkdir -p "$build"

fail() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

python3 dv/unit/seg/gen_cases.py --seed "${SEED:-1}" --out "$build/cases.txt" ||
  fail "case generation failed"

verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
  -Mdir "$build/obj" --top-module tb_wz_seg \
  -f rtl/common/common.f -f rtl/seg/seg.f dv/unit/seg/tb_wz_seg.sv \
  > "$build/build.log" 2>&1 || fail "build failed (see $build/build.log)"

timeout 300 "$build/obj/Vtb_wz_seg" +cases="$build/cases.txt" ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage.dat"} > "$build/sim.log" 2>&1
grep -vE '^(- |[0-9]+ passed, [0-9]+ failed$)' "$build/sim.log"
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -n 1)
[[ -n "$line" ]] || fail "simulation gave no result"
if grep -q '^%Error' "$build/sim.log" && [[ "$line" == *" 0 failed" ]]; then
  line="${line%% *} passed, 1 failed"
fi
echo "$line"
[[ "$line" == *" 0 failed" ]]

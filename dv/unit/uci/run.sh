#!/usr/bin/env bash
# Lints wz_uci and runs the subsystem bench on the model's jobs.
set -u
cd "$(dirname "$0")/../../.."
build=${BUILD_DIR:-build/uci}
mkdir -p "$build"

passed=0
failed=0

count() {
  if [ "$1" -eq 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAIL: $2"
  fi
}

# Reads the closing "N passed, M failed" line of a log into the totals.
tally() {
  local log=$1 what=$2 line
  grep -E '^(FAIL|ERROR|%Error|watchdog)' "$log" | head -40
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [[ -z "$line" ]]; then
    count 1 "$what: no result (see $log)"
    return
  fi
  echo "$what: $line"
  local p f
  p=$(echo "$line" | awk '{print $1}')
  f=$(echo "$line" | awk '{print $3}')
  if grep -q '^%Error\|^ERROR' "$log" && [[ "$f" == 0 ]]; then
    f=1
  fi
  passed=$((passed + p))
  failed=$((failed + f))
}

for tool in verilator slang python3; do
  if ! command -v "$tool" >/dev/null; then
    count 1 "$tool not found"
    echo "$passed passed, $failed failed"
    exit 1
  fi
done

sources=(-f rtl/common/common.f -f rtl/uci/uci.f)

# LINT
verilator --lint-only -Wall lint/waivers.vlt "${sources[@]}" --top-module wz_uci > "$build/lint.log" 2>&1
count $? "verilator lint of wz_uci (see $build/lint.log)"
slang -q -Werror "${sources[@]}" --top wz_uci > "$build/slang.log" 2>&1
count $? "slang of wz_uci (see $build/slang.log)"

# BENCH
if ! verilator --binary --assert --timing -j 2 --build-jobs 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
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
  timeout 900 "$build/obj/Vtb_uci" +dir="$cases" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_${set_name}_$seed.dat"} > "$log" 2>&1
  grep -E '^(batch|jobs|bursts|cover|finished)' "$log"
  tally "$log" "$set_name seed $seed"
done

echo "$passed passed, $failed failed"
[[ "$failed" == 0 ]]

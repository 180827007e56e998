#!/usr/bin/env bash
# Builds and runs the wz_pol_out bench at full speed, with random stalls and with slow memory.
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
build=${BUILD_DIR:-$root/build/pol_out}
seed=${SEED:-1}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

sources=(rtl/common/wz_pkg.sv rtl/common/wz_ring_pkg.sv rtl/common/wz_fifo.sv rtl/common/wz_w_issue.sv $(cat rtl/uci/uci.f))

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/pol_out/lint.vlt "${sources[@]}" \
  --top-module wz_pol_out >"$build/lint.log" 2>&1
count $? "verilator lint of wz_pol_out"
slang -Werror "${sources[@]}" --top wz_pol_out >"$build/slang.log" 2>&1
count $? "slang"

# BUILD
if ! verilator --binary --assert --timing -j 2 -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} \
  --top-module tb_pol_out -Mdir "$build/obj" -o tb_pol_out "${sources[@]}" \
  dv/unit/pol_out/tb_pol_out_mem.sv dv/unit/pol_out/tb_pol_out.sv >"$build/build.log" 2>&1; then
  count 1 "bench build"
  tail -20 "$build/build.log"
  echo "$passed passed, $failed failed"
  exit 1
fi

# SIMULATION
# mode: input gap %, done ready %, memory ready %, largest B latency
declare -A modes=(
  [fast]="0 100 100 1"
  [random]="30 70 70 20"
  [slow]="60 40 30 120"
)
for run in fast:0 random:1 random:2 slow:3; do
  mode=${run%:*}
  run_seed=$((seed + ${run#*:}))
  read -r gap done_ready mem_ready lat_max <<<"${modes[$mode]}"
  dir=$build/$mode$run_seed
  mkdir -p "$dir"
  if ! python3 dv/unit/pol_out/gen_cases.py --seed "$run_seed" --out "$dir/cases.txt" \
    >"$dir/gen.log" 2>&1; then
    count 1 "case generation ($mode, seed $run_seed)"
    cat "$dir/gen.log"
    continue
  fi
  cat "$dir/gen.log"
  timeout 600 "$build/obj/tb_pol_out" +cases="$dir/cases.txt" "$random_start" +verilator+seed+"$run_seed" \
    +gap="$gap" +done_ready="$done_ready" +mem_ready="$mem_ready" +lat_max="$lat_max" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$dir/coverage.dat"} \
    >"$dir/sim.log" 2>&1
  rc=$?
  grep "FAIL\|Error\|ERROR" "$dir/sim.log" | head -20
  grep -E "jobs, .* cycles$" "$dir/sim.log"
  tally_log "$dir/sim.log" "$mode, seed $run_seed" "$rc"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

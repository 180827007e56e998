#!/usr/bin/env bash
# Usage: run.sh [SEED]
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
seed=${1:-${SEED:-1}}
build=${BUILD_DIR:-$root/build/rm}
vectors=$build/vectors_s$seed
mkdir -p "$build"

passed=0
failed=0

tally() {
  if [ "$1" -eq 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAIL: $2"
  fi
}

for tool in verilator slang python3; do
  if ! command -v "$tool" >/dev/null; then
    tally 1 "$tool not found"
    echo "$passed passed, $failed failed"
    exit 1
  fi
done

sources=(rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv rtl/seg/wz_seg_div.sv rtl/dl/wz_rm_pkg.sv rtl/dl/wz_rm_row.sv
  rtl/dl/wz_rm_wr.sv rtl/dl/wz_rm.sv)

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/rm/unit.vlt "${sources[@]}" --top-module wz_rm >"$build/lint.log" 2>&1
tally $? "verilator lint (see $build/lint.log)"
slang -q "${sources[@]}" --top wz_rm -Werror >"$build/slang.log" 2>&1
tally $? "slang (see $build/slang.log)"

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_rm -Mdir "$build/obj" -o tb_rm "${sources[@]}" dv/unit/rm/tb_rm.sv \
  >"$build/build.log" 2>&1; then
  tally 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# VECTORS
rm -rf "$vectors"
if ! python3 dv/unit/rm/gen_cases.py --seed "$seed" --out "$vectors" >"$build/gen.log" 2>&1; then
  tally 1 "vector generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi
cat "$build/gen.log"

# RUN
# The stall run holds back hand-overs, AW, W, B and done at random. The
# measure run has no stalls and prints the merge rate of every job.
simulate() {
  local log=$build/$1.log
  local data=$build/$1.dat
  shift
  timeout 1800 "$build/obj/tb_rm" +dir="$vectors" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$data"} "$@" >"$log" 2>&1
  local rc=$?
  grep "^FAIL\|^ERROR\|^case" "$log"
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ] || [ $rc -ne 0 ]; then
    tally 1 "simulation ended without a result (rc $rc, see $log)"
  else
    passed=$((passed + $(echo "$line" | awk '{print $1}')))
    failed=$((failed + $(echo "$line" | awk '{print $3}')))
  fi
  if grep -q "%Error\|Assertion failed" "$log"; then
    tally 1 "assertion or runtime error in simulation (see $log)"
  fi
}

simulate stall
simulate heavy_stall +cw_gap=70 +aw_ready=25 +w_ready=30 +b_delay=200 +done_ready=10
simulate measure +measure

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

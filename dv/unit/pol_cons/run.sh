#!/usr/bin/env bash
# Usage: run.sh [SEED]
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
seed=${1:-${SEED:-1}}
build=${BUILD_DIR:-$root/build/pol_cons}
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

sources=(rtl/common/wz_pkg.sv rtl/uci/wz_uci_pkg.sv rtl/uci/wz_pol_seq_pkg.sv rtl/common/wz_ram_1r1w.sv
  rtl/uci/wz_pol_cons.sv)

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/pol_cons/unit.vlt "${sources[@]}" --top-module wz_pol_cons \
  >"$build/lint.log" 2>&1
tally $? "verilator lint (see $build/lint.log)"
slang -q "${sources[@]}" --top wz_pol_cons -Werror >"$build/slang.log" 2>&1
tally $? "slang (see $build/slang.log)"

# The committed sequence package must be what its generator writes.
if python3 scripts/gen_pol_seq.py --out "$build/wz_pol_seq_pkg.sv" >"$build/gen_seq.log" 2>&1; then
  cmp -s "$build/wz_pol_seq_pkg.sv" rtl/uci/wz_pol_seq_pkg.sv
  tally $? "rtl/uci/wz_pol_seq_pkg.sv differs from scripts/gen_pol_seq.py output"
else
  tally 1 "sequence generator (see $build/gen_seq.log)"
fi

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_pol_cons -Mdir "$build/obj" -o tb_pol_cons \
  "${sources[@]}" dv/unit/pol_cons/tb_pol_cons.sv >"$build/build.log" 2>&1; then
  tally 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# VECTORS
rm -rf "$vectors"
if ! (cd dv/model && python3 -m wz_model.uci_vectors --out "$vectors" --seed "$seed" --cases 120 --units cons) \
  >"$build/gen.log" 2>&1 || ! python3 dv/unit/pol_cons/gen_cases.py --out "$vectors" --seed "$seed" \
  >>"$build/gen.log" 2>&1; then
  tally 1 "vector generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi
cat "$build/gen.log"

# RUN
simulate() {
  local log=$build/$1.log
  local data=$build/$1.dat
  shift
  timeout 1200 "$build/obj/tb_pol_cons" +dir="$vectors" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$data"} "$@" >"$log" 2>&1
  local rc=$?
  grep "^FAIL\|^ERROR\|^measure" "$log" | head -20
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

simulate gaps
simulate back_to_back +req_gap=0 +rd_gap=0

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

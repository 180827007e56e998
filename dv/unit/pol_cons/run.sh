#!/usr/bin/env bash
# Usage: run.sh [SEED]
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
seed=${1:-${SEED:-1}}
build=${BUILD_DIR:-$root/build/pol_cons}
vectors=$build/vectors_s$seed
mkdir -p "$build"

source dv/unit/bench_lib.sh
need_tools verilator slang python3

sources=(rtl/common/wz_pkg.sv rtl/uci/wz_uci_pkg.sv rtl/uci/wz_pol_seq_pkg.sv rtl/common/wz_ram_1r1w.sv
  rtl/uci/wz_pol_cons.sv)

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/pol_cons/unit.vlt "${sources[@]}" --top-module wz_pol_cons \
  >"$build/lint.log" 2>&1
count $? "verilator lint (see $build/lint.log)"
slang -q "${sources[@]}" --top wz_pol_cons -Werror >"$build/slang.log" 2>&1
count $? "slang (see $build/slang.log)"

# The committed sequence package must be what its generator writes.
if python3 scripts/gen_pol_seq.py --out "$build/wz_pol_seq_pkg.sv" >"$build/gen_seq.log" 2>&1; then
  cmp -s "$build/wz_pol_seq_pkg.sv" rtl/uci/wz_pol_seq_pkg.sv
  count $? "rtl/uci/wz_pol_seq_pkg.sv differs from scripts/gen_pol_seq.py output"
else
  count 1 "sequence generator (see $build/gen_seq.log)"
fi

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_pol_cons -Mdir "$build/obj" -o tb_pol_cons \
  "${sources[@]}" dv/unit/pol_cons/tb_pol_cons.sv >"$build/build.log" 2>&1; then
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# VECTORS
generate() {
  (cd dv/model && python3 -m wz_model.uci_vectors --out "$vectors" --seed "$seed" --cases 120 --units cons) &&
    python3 dv/unit/pol_cons/gen_cases.py --out "$vectors" --seed "$seed"
}
if ! cached_vectors "$vectors" "pol_cons --seed $seed --cases 120" generate >"$build/gen.log" 2>&1; then
  count 1 "vector generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi
cat "$build/gen.log"

# RUN
simulate() {
  local name=$1
  local log=$build/$1.log
  local data=$build/$1.dat
  shift
  timeout 1200 "$build/obj/tb_pol_cons" +dir="$vectors" "$random_start" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$data"} "$@" >"$log" 2>&1
  local rc=$?
  grep "^FAIL\|^ERROR\|^measure" "$log" | head -20
  tally_log "$log" "$name" "$rc"
}

simulate gaps
simulate back_to_back +req_gap=0 +rd_gap=0

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

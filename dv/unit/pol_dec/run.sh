#!/usr/bin/env bash
# Usage: run.sh [SEED]
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
seed=${1:-${SEED:-1}}
build=${BUILD_DIR:-$root/build/pol_dec}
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

sources=(rtl/common/wz_pkg.sv rtl/common/wz_ram_1r1w.sv rtl/common/wz_fifo.sv rtl/uci/wz_uci_pkg.sv
  rtl/uci/wz_pol_dec_pkg.sv rtl/uci/wz_pol_fg.sv rtl/uci/wz_pol_sel.sv rtl/uci/wz_pol_ptr.sv
  rtl/uci/wz_pol_ctl.sv rtl/uci/wz_pol_mask.sv rtl/uci/wz_pol_llr.sv rtl/uci/wz_pol_psum.sv
  rtl/uci/wz_pol_path.sv rtl/uci/wz_pol_trace.sv rtl/uci/wz_pol_dec.sv)

# LINT
verilator --lint-only -Wall lint/waivers.vlt dv/unit/pol_dec/lint.vlt "${sources[@]}" \
  --top-module wz_pol_dec >"$build/lint.log" 2>&1
tally $? "verilator lint (see $build/lint.log)"
slang -q -Werror "${sources[@]}" --top wz_pol_dec >"$build/slang.log" 2>&1
tally $? "slang (see $build/slang.log)"

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_pol_dec -Mdir "$build/obj" -o tb_pol_dec \
  "${sources[@]}" dv/unit/pol_dec/tb_pol_dec.sv >"$build/build.log" 2>&1; then
  tally 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# VECTORS
rm -rf "$vectors"
if ! (cd dv/model && python3 -m wz_model.uci_vectors --out "$vectors" --seed "$seed" --units dec \
  --cases "${CASES:-40}") >"$build/gen.log" 2>&1; then
  tally 1 "vector generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi
cat "$build/gen.log"

# RUN
# The default run stalls the block hand-over and the output at random and
# puts a marker block after every seventh block. The heavy run stalls harder,
# puts a marker after every third block and starts from random flop values.
# The measure run has no stalls and no markers, and prints the cycles from
# each block's hand-over to its last output word. The bench and vector folder
# are those of list size 8 unless bench and dir are given.
simulate() {
  local log=$build/$1.log
  local data=$build/$1.dat
  shift
  timeout 1800 "${bench:-$build/obj/tb_pol_dec}" +dir="${dir:-$vectors}" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$data"} "$@" >"$log" 2>&1
  local rc=$?
  grep "^FAIL\|%Error\|Assert" "$log" | head -30
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [[ $rc -eq 0 && $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]] && ! grep -q "%Error" "$log"; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    tally 1 "simulation $log ended without a result (exit $rc)"
  fi
}

simulate sim
simulate heavy +gap_pct=60 +ready_pct=30 +marker_every=3 +verilator+rand+reset+2
simulate measure +gap_pct=0 +ready_pct=100 +marker_every=0
python3 dv/unit/pol_dec/cycles.py "$vectors/dec_cases.txt" "$build/measure.log"
tally $? "cycle summary (see $build/measure.log)"

# LIST SIZE 4
# The list size comes from wz_cfg_t. A second build decodes with four paths
# against the model's list-4 decoding of fewer cases, with the default stalls.
list4=$build/list4
rm -rf "$list4"
if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_pol_dec -GPOL_LIST=4 -Mdir "$build/obj_list4" \
  -o tb_pol_dec "${sources[@]}" dv/unit/pol_dec/tb_pol_dec.sv >"$build/build_list4.log" 2>&1; then
  tally 1 "list-4 bench build (see $build/build_list4.log)"
elif ! (cd dv/model && python3 -m wz_model.uci_vectors --out "$list4" --seed "$seed" --units dec --cases 10 \
  --list-size 4) >"$build/gen_list4.log" 2>&1; then
  tally 1 "list-4 vector generation (see $build/gen_list4.log)"
else
  cat "$build/gen_list4.log"
  bench=$build/obj_list4/tb_pol_dec dir=$list4 simulate list4
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Usage: dv/unit/dl_bfm/run.sh   (BUILD_DIR selects the build folder)
set -u
cd "$(dirname "$0")/../../.."
root=$PWD
build=${BUILD_DIR:-$root/build/dl_bfm}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

# VECTORS
rm -rf "$build/vec" "$build/loopback"
if ! (cd dv/model && python3 -m wz_model.gen_dl --test dl_abort --seed 1 --out "$build/vec" &&
  python3 -m wz_model.gen_dl --test dl_loopback --seed 1 --out "$build/loopback") > "$build/gen.log" 2>&1; then
  tail -5 "$build/gen.log"
  count 1 "vector generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# BUILD AND RUN
if ! verilator --binary --timing --assert -Wno-SYMRSVDWORD "${elaboration_errors[@]}" -j 2 -Mdir "$build/obj" -o Vtb_dl_bfm \
  rtl/common/wz_pkg.sv dv/tb/wz_tb_pkg.sv dv/bfm/wz_axi_mem.sv dv/bfm/wz_dl_checker.sv \
  dv/unit/dl_bfm/tb_dl_bfm.sv --top-module tb_dl_bfm > "$build/build.log" 2>&1; then
  grep -E '^%(Error|Warning)' "$build/build.log" | head -10
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi
"$build/obj/Vtb_dl_bfm" "$random_start" +verilator+seed+1 +dir="$build/vec" +loopback_dir="$build/loopback" > "$build/run.log" 2>&1
status=$?
grep -E '^FAIL' "$build/run.log" | head -10
# The self-test provokes the checkers' ERROR lines on purpose, so the error
# line check of tally_log does not apply: the bench's own line is the result.
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/run.log" | tail -n 1)
if [[ $status -ne 0 || -z "$line" ]]; then
  echo "${line:-0 passed, 1 failed}"
  exit 1
fi
echo "$line"
# A self-test that reports failures fails the bench too.
[[ $line =~ ^[0-9]+\ passed,\ 0\ failed ]]

#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
root=$PWD
build=${BUILD_DIR:-$root/build/rr}
seed=${SEED:-1}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

# VECTORS
mkdir -p "$build/vec"
if ! python3 dv/unit/rr/gen_rr_cases.py --seed "$seed" --out "$build/vec"; then
  count 1 "case generator"
fi

# BUILD
sed "s|^|$root/|" rtl/common/common.f rtl/rr/rr.f > "$build/files.f"
if ! verilator --binary --assert --timing -O2 -j 2 -Wno-fatal "${elaboration_errors[@]}" ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_rr \
    -Mdir "$build/obj" -f "$build/files.f" "$root/dv/unit/rr/tb_rr.sv" \
    -o tb_rr > "$build/build.log" 2>&1; then
  count 1 "testbench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

sed "s|^|$root/|" rtl/common/common.f rtl/dispatch/dispatch.f > "$build/dispatch_files.f"
if ! verilator --binary --assert --timing -O2 -j 2 -Wno-fatal "${elaboration_errors[@]}" ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_dispatch \
    -Mdir "$build/obj_dispatch" -f "$build/dispatch_files.f" "$root/dv/unit/rr/tb_dispatch.sv" \
    -o tb_dispatch > "$build/build_dispatch.log" 2>&1; then
  count 1 "dispatch testbench build (see $build/build_dispatch.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# RUNS
run() {
  local name=$1
  shift
  "$build/obj/tb_rr" "$random_start" +verilator+seed+1 "$@" ${WZ_COVERAGE:+"+verilator+coverage+file+$build/$name.dat"} > "$build/$name.log" 2>&1
  local status=$?
  grep -E '^FAIL' "$build/$name.log" | head -n 20
  tally_log "$build/$name.log" "$name" "$status"
}

"$build/obj_dispatch/tb_dispatch" "$random_start" +verilator+seed+1 ${WZ_COVERAGE:+"+verilator+coverage+file+$build/dispatch.dat"} > "$build/dispatch.log" 2>&1
status=$?
grep -E '^FAIL' "$build/dispatch.log" | head -n 20
tally_log "$build/dispatch.log" dispatch "$status"

run gaps +vec="$build/vec" +gap=30 +ready=70 +seed="$seed"
run full_rate +vec="$build/vec" +gap=0 +ready=100 +min_rate=15.5 +min_repeat_rate=15 \
  +seed="$((seed + 1))"

if [[ -f dv/model/wz_model/gen_rr.py ]]; then
  mkdir -p "$build/model"
  if (cd dv/model && python3 -m wz_model.gen_rr --seed "$seed" --count 40 --out "$build/model" &&
      python3 -m wz_model.gen_rr --seed "$((seed + 1))" --count 100 --out "$build/model_long"); then
    run model +vec="$build/model" +gap=20 +ready=80 +seed="$seed"
    run model_long +vec="$build/model_long" +gap=0 +ready=90 +seed="$((seed + 1))"
  else
    count 1 "model generator"
  fi
else
  echo "model vectors: dv/model/wz_model/gen_rr.py not present, not run"
fi

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

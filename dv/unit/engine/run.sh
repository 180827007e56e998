#!/usr/bin/env bash
# Usage: run.sh [SEED] [COUNT], or run.sh measure for the cycles per iteration.
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
mode=check
if [ "${1:-}" = measure ]; then
  mode=measure
  shift
fi
seed=${1:-${SEED:-1}}
count=${2:-${COUNT:-40}}
build=${BUILD_DIR:-$root/build/engine}
vectors=$build/vectors_s$seed
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh
need_tools verilator slang python3

sources=(-f rtl/common/common.f rtl/crc/wz_crc.sv rtl/crc/wz_bitpack.sv -f rtl/engine/engine.f)

# LINT
verilator --lint-only -Wall lint/waivers.vlt "${sources[@]}" --top-module wz_engine \
  >"$build/lint.log" 2>&1
count $? "verilator lint (see $build/lint.log)"
slang -q "${sources[@]}" --top wz_engine >"$build/slang.log" 2>&1
count $? "slang (see $build/slang.log)"

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_engine -Mdir "$build/obj" -o tb_engine \
  "${sources[@]}" dv/unit/engine/tb_engine.sv >"$build/build.log" 2>&1; then
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

if [ "$mode" = measure ]; then
  python3 dv/unit/engine/gen_measure.py --out "$build/measure" || exit 1
  timeout 600 "$build/obj/tb_engine" "$random_start" +verilator+seed+1 +dir="$build/measure" +measure \
    >"$build/measure.log" 2>&1
  rc=$?
  grep "^measure\|^case" "$build/measure.log"
  tally_log "$build/measure.log" "measurement run" "$rc"
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit $?
fi

# VECTORS
# The model's decoding of the blocks takes most of this bench's time. With
# WZ_VECTOR_CACHE set (the Makefile sets it for every target), the vectors are
# kept there under a hash of the model's sources, the filler block recipes
# and the generator's arguments, so a mutant of the RTL reuses the vectors of
# the unchanged model.
gen_args=(--seed "$seed" --count "$count" --et-cases --overlap-cases)
rm -rf "$vectors"
cache_dir=
if [[ -n "${WZ_VECTOR_CACHE:-}" ]]; then
  # The base-graph tables come from the installed py3gpp, so its version is in the key.
  key=$( (cat dv/model/wz_model/*.py dv/tests/cases/engine_filler_blocks.txt; echo "${gen_args[*]}"
    python3 -c 'import importlib.metadata as m; print(m.version("py3gpp"))') | sha256sum | cut -c1-16)
  cache_dir=$WZ_VECTOR_CACHE/engine_$key
fi
if [[ -n "$cache_dir" && -f "$cache_dir/complete" ]]; then
  cp -r "$cache_dir" "$vectors"
  echo "vectors from $cache_dir" >"$build/gen.log"
elif ! (cd dv/model && timeout 1800 python3 -m wz_model.gen_engine "${gen_args[@]}" --out "$vectors") \
  >"$build/gen.log" 2>&1; then
  count 1 "vector generation (see $build/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
elif [[ -n "$cache_dir" ]]; then
  # A whole copy is moved into place, so a reader never sees a partial one.
  mkdir -p "$WZ_VECTOR_CACHE"
  staging=$(mktemp -d "$WZ_VECTOR_CACHE/.engine_XXXXXX")
  cp -r "$vectors"/. "$staging"/ && touch "$staging/complete" && mv -T "$staging" "$cache_dir" 2>/dev/null ||
    rm -rf "$staging"
fi

# RUN
# The stall run holds hd_ready low for long stretches, on the last column of
# every block in particular.
simulate() {
  local name=$1 obj=$2 dir=$3
  local log=$build/$1.log
  shift 3
  timeout 3600 "$obj/tb_engine" +dir="$dir" "${flop_start:-$random_start}" +verilator+seed+"$seed" "$@" \
    >"$log" 2>&1
  local rc=$?
  grep -v "passed, .* failed" "$log" | grep -i "fail\|error\|case .*:" | grep -v PASS
  tally_log "$log" "$name" "$rc"
}

# The zero-start run decodes the first few blocks with every flop at 0. Flops
# without a reset, such as the row flags of the controller, then hold a value
# that the random start almost never gives them.
flop_start=+verilator+rand+reset+0 simulate sim_zero_start "$build/obj" "$vectors" +blocks=4
simulate sim "$build/obj" "$vectors" ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage.dat"}
simulate sim_stall "$build/obj" "$vectors" +long_stalls \
  ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_stall.dat"}

# SMALL ENGINES
# ENGINE_LANES lists lane counts below 32 to run beside the full-size engine,
# on three blocks of each base graph and lifting size up to the lane count
# (dv/unit/engine/gen_lanes.py). It is 16 by default, the lane count the
# decoder datapath is laid out at.
for lanes in ${ENGINE_LANES-16}; do
  lane_obj=$build/obj_lanes$lanes
  lane_vectors=$build/vectors_lanes${lanes}_s$seed
  if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 \
    --build-jobs 2 ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_engine -GLANES="$lanes" \
    -Mdir "$lane_obj" -o tb_engine "${sources[@]}" dv/unit/engine/tb_engine.sv \
    >"$build/build_lanes$lanes.log" 2>&1; then
    count 1 "$lanes-lane bench build (see $build/build_lanes$lanes.log)"
    continue
  fi
  if ! cached_vectors "$lane_vectors" "engine_lanes --seed $seed --lanes $lanes --repeat 3" \
    python3 dv/unit/engine/gen_lanes.py --seed "$seed" --lanes "$lanes" --repeat 3 --out "$lane_vectors" \
    >"$build/gen_lanes$lanes.log" 2>&1; then
    count 1 "$lanes-lane vector generation (see $build/gen_lanes$lanes.log)"
    continue
  fi
  cat "$build/gen_lanes$lanes.log"
  simulate "lanes$lanes" "$lane_obj" "$lane_vectors" +no_check_hold \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_lanes$lanes.dat"}
  simulate "lanes${lanes}_stall" "$lane_obj" "$lane_vectors" +no_check_hold +long_stalls \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_lanes${lanes}_stall.dat"}
done

# KNOWN FAILURES
# The 16-lane engine on seed 4 runs against the cases listed in
# known_failures.txt, without the abort cases, whose next blocks are drawn
# from the same vectors. Its checks count when the listed cases are its only
# failures, and a listed case that passes is reported so the list can shrink.
known=dv/unit/engine/known_failures.txt
if [[ " ${ENGINE_LANES-16} " == *" 16 "* && -x $build/obj_lanes16/tb_engine ]]; then
  known_vectors=$build/vectors_lanes16_s4
  known_log=$build/known_lanes16_s4.log
  if ! cached_vectors "$known_vectors" "engine_lanes --seed 4 --lanes 16 --repeat 3" \
    python3 dv/unit/engine/gen_lanes.py --seed 4 --lanes 16 --repeat 3 --out "$known_vectors" \
    >"$build/gen_known.log" 2>&1; then
    count 1 "known-failure vector generation (see $build/gen_known.log)"
  else
    timeout 600 "$build/obj_lanes16/tb_engine" +dir="$known_vectors" "$random_start" +verilator+seed+4 \
      +no_check_hold +no_aborts >"$known_log" 2>&1
    rc=$?
    line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$known_log" | tail -n 1)
    listed=$(grep -v '^#' "$known" | cut -d'|' -f1 | tr -d ' ' | sort -u)
    failing=$(grep -E '^case [0-9]+ .*: FAIL$' "$known_log" | awk '{print $2}' | sort -u)
    unlisted=$(comm -23 <(echo "$failing" | sed '/^$/d') <(echo "$listed"))
    fixed=$(comm -13 <(echo "$failing" | sed '/^$/d') <(echo "$listed"))
    if [[ $rc -ne 0 || -z $line ]]; then
      count 1 "known-failure run: no result or exit status $rc (see $known_log)"
    elif [[ -n $unlisted || $(echo "$line" | awk '{print $3}') -ne $(echo "$failing" | sed '/^$/d' | wc -l) ]]; then
      count 1 "known-failure run: failures outside $known (see $known_log)"
    else
      passed=$((passed + $(echo "$line" | awk '{print $1}')))
      for number in $failing; do
        echo "known failure: 16 lanes, seed 4, case $number"
      done
      for number in $fixed; do
        echo "known failure now passes: 16 lanes, seed 4, case $number"
      done
    fi
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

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

sources=(-f rtl/common/common.f rtl/crc/wz_crc.sv rtl/crc/wz_bitpack.sv -f rtl/engine/engine.f)

# LINT
verilator --lint-only -Wall lint/waivers.vlt "${sources[@]}" --top-module wz_engine \
  >"$build/lint.log" 2>&1
tally $? "verilator lint (see $build/lint.log)"
slang -q "${sources[@]}" --top wz_engine >"$build/slang.log" 2>&1
tally $? "slang (see $build/slang.log)"

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -O2 ${WZ_COVERAGE:+--coverage-line --coverage-user} \
  --top-module tb_engine -Mdir "$build/obj" -o tb_engine \
  "${sources[@]}" dv/unit/engine/tb_engine.sv >"$build/build.log" 2>&1; then
  tally 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

if [ "$mode" = measure ]; then
  python3 dv/unit/engine/gen_measure.py --out "$build/measure" || exit 1
  timeout 600 "$build/obj/tb_engine" +dir="$build/measure" +measure >"$build/measure.log" 2>&1
  rc=$?
  grep "^measure\|^case" "$build/measure.log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/measure.log" | tail -n 1)
  if [ -z "$line" ] || [ $rc -ne 0 ] || grep -q "%Error\|Assertion failed" "$build/measure.log"; then
    tally 1 "measurement run ended without a result (rc $rc, see $build/measure.log)"
  else
    passed=$((passed + $(echo "$line" | awk '{print $1}')))
    failed=$((failed + $(echo "$line" | awk '{print $3}')))
  fi
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit $?
fi

# VECTORS
# The model's decoding of the blocks takes most of this bench's time. With
# WZ_VECTOR_CACHE set (the Makefile sets it for every target), the vectors are
# kept there under a hash of the model's sources and the generator's
# arguments, so a mutant of the RTL reuses the vectors of the unchanged model.
gen_args=(--seed "$seed" --count "$count" --et-cases --overlap-cases)
rm -rf "$vectors"
cache_dir=
if [[ -n "${WZ_VECTOR_CACHE:-}" ]]; then
  # The base-graph tables come from the installed py3gpp, so its version is in the key.
  key=$( (cat dv/model/wz_model/*.py; echo "${gen_args[*]}"
    python3 -c 'import importlib.metadata as m; print(m.version("py3gpp"))') | sha256sum | cut -c1-16)
  cache_dir=$WZ_VECTOR_CACHE/engine_$key
fi
if [[ -n "$cache_dir" && -f "$cache_dir/complete" ]]; then
  cp -r "$cache_dir" "$vectors"
  echo "vectors from $cache_dir" >"$build/gen.log"
elif ! (cd dv/model && timeout 1800 python3 -m wz_model.gen_engine "${gen_args[@]}" --out "$vectors") \
  >"$build/gen.log" 2>&1; then
  tally 1 "vector generation (see $build/gen.log)"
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
# The second run holds hd_ready low for long stretches, on the last column of
# every block in particular.
simulate() {
  local log=$build/$1.log
  shift
  timeout 3600 "$build/obj/tb_engine" +dir="$vectors" +verilator+seed+"$seed" "$@" \
    >"$log" 2>&1
  local rc=$?
  grep -v "passed, .* failed" "$log" | grep -i "fail\|error\|case .*:" | grep -v PASS
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -z "$line" ] || [ $rc -ne 0 ]; then
    tally 1 "simulation ended without a result (rc $rc, see $log)"
  else
    passed=$((passed + $(echo "$line" | awk '{print $1}')))
    failed=$((failed + $(echo "$line" | awk '{print $3}')))
  fi
  if grep -q "%Error\|Assertion failed\|\[[0-9]*\] %Error" "$log"; then
    tally 1 "assertion or runtime error in simulation (see $log)"
  fi
}

simulate sim ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage.dat"}
simulate sim_stall +long_stalls ${WZ_COVERAGE:+"+verilator+coverage+file+$build/coverage_stall.dat"}

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

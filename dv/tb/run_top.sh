#!/usr/bin/env bash
# Usage: dv/tb/run_top.sh TEST SEED [plusargs...]   or   dv/tb/run_top.sh --build [+engines=1]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# WZ_COVERAGE=1 builds an instrumented copy into build/cov/top and writes coverage.dat per run.
# TOP_BUILD_ROOT moves both under another folder than build.
build_root=${TOP_BUILD_ROOT:-build}
base=$build_root/top
coverage_flags=()
coverage_args=()
coverage_dirs=()
if [[ -n "${WZ_COVERAGE:-}" ]]; then
  base=$build_root/cov/top
  coverage_flags=(--coverage-line --coverage-user)
  coverage_dirs=(dv/cov)
fi
# +engines=1 selects a second build of the testbench with a one-engine design.
engines=2
for argument in "$@"; do
  [[ "$argument" == +engines=* ]] && engines=${argument#+engines=}
done
obj=$base/obj
if [[ "$engines" != 2 ]]; then
  obj=$base/obj_engines$engines
fi
# The downlink, UCI and scheduling sides of the testbench are include files.
include_flags=(-Idv/tb +define+WZ_DESIGN_PROBES)
binary=$obj/Vwz_tb
sim_timeout=${TOP_TIMEOUT:-3600}

sources=(
  dv/tb/wz_tb_pkg.sv
  dv/bfm/wz_apb_master.sv
  dv/bfm/wz_llr_source.sv
  dv/bfm/wz_llr_req_source.sv
  dv/bfm/wz_axi_mem.sv
  dv/bfm/wz_cmpl_checker.sv
  dv/bfm/wz_dl_checker.sv
  dv/bfm/wz_uci_checker.sv
  dv/bfm/wz_sched_checker.sv
  dv/tb/wz_sva_top.sv
  dv/tb/wz_tb.sv
)
if [[ -n "${WZ_COVERAGE:-}" ]]; then
  sources+=(dv/cov/wz_cov_top.sv)
fi

# BUILD
# One build at a time per testbench variant. The lock is held only while the
# binary is checked and built: the descriptor is closed again on return, so
# the simulations of parallel runs do not inherit it and run side by side.
build() {
  mkdir -p "$obj"
  exec 9> "$obj.lock"
  flock 9
  build_locked
  local status=$?
  exec 9>&-
  return $status
}

# SYMRSVDWORD: wz_pkg has a job table field named abort, which Verilator renames in C++.
build_locked() {
  if [[ -x "$binary" ]] && [[ -z "$(find rtl dv/tb dv/bfm "${coverage_dirs[@]}" -newer "$binary" -name '*.s[v]*' -print -quit)" ]] \
    && [[ -z "$(find rtl -newer "$binary" -name '*.f' -print -quit)" ]]; then
    return 0
  fi
  echo "building $binary"
  verilator --binary --timing --assert \
    --x-assign unique --x-initial unique \
    -Wno-SYMRSVDWORD -GENGINES="$engines" "${coverage_flags[@]}" "${include_flags[@]}" \
    -j "${JOBS:-$(nproc)}" -Mdir "$obj" -o Vwz_tb \
    -f rtl/wz.f "${sources[@]}" --top-module wz_tb > "$obj.log" 2>&1
  local status=$?
  if [[ $status -ne 0 ]]; then
    grep -E '^%(Error|Warning)' "$obj.log" | head -20
    echo "build failed, see $obj.log"
    return 1
  fi
  return 0
}

mkdir -p "$base"
if [[ "${1:-}" == "--build" ]]; then
  build
  exit $?
fi
if [[ $# -lt 2 ]]; then
  echo "usage: $0 TEST SEED [plusargs...]"
  exit 2
fi

test=$1
seed=$2
shift 2
extra=("$@")
generator_test=$test
generator=gen_top
if [[ "$test" == dl_* ]]; then
  generator=gen_dl
  [[ "$test" == dl_reset ]] && extra+=(+reset_mid_traffic)
fi
if [[ "$test" == uci_* ]]; then
  generator=gen_uci
  [[ "$test" == uci_reset ]] && extra+=(+reset_mid_traffic)
fi
if [[ "$test" == sched_* ]]; then
  generator=gen_sched
  extra+=(+sched)
fi
if [[ "$test" == reset_mid_traffic ]]; then
  # The seed picks the job set under the reset, unless RESET_BASE_TEST names one.
  bases=(back_to_back dr2_flush_then_retx multi_block combine)
  generator_test=${RESET_BASE_TEST:-${bases[$((seed % ${#bases[@]}))]}}
  extra+=(+reset_mid_traffic)
fi
name=${test}_${seed}
for plusarg in "$@"; do
  name+=_$(echo "${plusarg#+}" | tr -c 'a-zA-Z0-9\n' '_')
done
out=$root/$base/$name
if [[ -n "${WZ_COVERAGE:-}" ]]; then
  coverage_args=(+verilator+coverage+file+"$out/coverage.dat")
fi

# VECTORS
rm -rf "$out"
mkdir -p "$out"
if ! (cd dv/model && python3 -m wz_model.$generator --test "$generator_test" --seed "$seed" --out "$out") \
  > "$out/gen.log" 2>&1; then
  tail -5 "$out/gen.log"
  echo "FAIL $test seed $seed: vector generation failed"
  exit 1
fi

if ! build; then
  echo "FAIL $test seed $seed: testbench build failed"
  exit 1
fi

# COMPLETION-TIME BOUND
# The generator writes jobs.txt only when the memory latencies keep to the conditions
# of the bound. Settings that slow the memories, halt the rings, ring the doorbell late
# or reset the block leave them as well.
timing_args=()
bound_check=0
if [[ -f "$out/jobs.txt" ]] && ! printf '%s\n' "${extra[@]}" |
  grep -qE '^\+(axi_ready_pct|cmpl_fault|incremental|reset_mid_traffic)'; then
  timing_args=(+timing_log="$out/timing.txt")
  bound_check=1
fi

# RUN
timeout "$sim_timeout" "$binary" +dir="$out" +test="$name" \
  +verilator+seed+"$seed" +verilator+rand+reset+"${RAND_RESET:-2}" "${extra[@]}" "${coverage_args[@]}" \
  "${timing_args[@]}" > "$out/run.log" 2>&1
status=$?
if [[ $status -eq 0 ]] && grep -q '^PASS ' "$out/run.log"; then
  if ((bound_check)) && ! (cd dv/model && python3 -m wz_model.faults bound --out "$out") > "$out/bound.log" 2>&1; then
    grep -v '^job .* cycles$' "$out/bound.log" | head -6
    echo "FAIL $test seed $seed: completion time above the bound (log $out/bound.log)"
    exit 1
  fi
  echo "PASS $test seed $seed"
  exit 0
fi
grep -E '^(ERROR|MISMATCH|%Error)' "$out/run.log" | head -12
if [[ $status -eq 124 ]]; then
  echo "FAIL $test seed $seed: simulation timed out after ${sim_timeout} s (log $out/run.log)"
else
  echo "FAIL $test seed $seed (exit $status, log $out/run.log)"
fi
exit 1

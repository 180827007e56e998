#!/usr/bin/env bash
# Usage: run.sh [SEED]
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
seed=${1:-${SEED:-1}}
build=${BUILD_DIR:-$root/build/sys_arb}
mkdir -p "$build"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh
need_tools verilator slang yosys python3

sources=(rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv rtl/dl/wz_sys_arb.sv rtl/seg/wz_seg_arb.sv)

# LINT
for top in wz_sys_arb wz_seg_arb; do
  verilator --lint-only -Wall lint/waivers.vlt dv/unit/rm/unit.vlt "${sources[@]}" --top-module $top \
    >"$build/lint_$top.log" 2>&1
  count $? "verilator lint of $top (see $build/lint_$top.log)"
  slang -q "${sources[@]}" --top $top -Werror >"$build/slang_$top.log" 2>&1
  count $? "slang of $top (see $build/slang_$top.log)"
done

# PORT PATHS
# Synthesized to generic gates, no m_rsp_i bit may reach m_req_o without a flop.
if yosys -q -l "$build/yosys.log" -p "read_slang -D SYNTHESIS rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv \
  rtl/dl/wz_sys_arb.sv --top wz_sys_arb; synth -flatten -top wz_sys_arb; write_json $build/sys_arb.json" \
  >/dev/null 2>&1; then
  python3 dv/unit/sys_arb/port_paths.py "$build/sys_arb.json"
  count $? "combinational path from m_rsp_i to m_req_o"
else
  count 1 "synthesis for the port path check (see $build/yosys.log)"
fi

# BUILD
if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_sys_arb -Mdir "$build/obj" -o tb_sys_arb "${sources[@]}" rtl/uci/wz_uci_pkg.sv \
  dv/unit/sys_arb/tb_sys_arb.sv \
  >"$build/build.log" 2>&1; then
  count 1 "bench build (see $build/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

# FORMAL HARNESS IN SIMULATION
# The properties of the SymbiYosys proofs run as concurrent assertions here,
# with three requesters as in the small proof and with the eight of wz_top.
for count in 3 8; do
  if verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
    --top-module tb_formal_sys_arb -GN=$count -Mdir "$build/obj_formal_$count" -o tb_formal_sys_arb \
    rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv rtl/dl/wz_sys_arb.sv dv/formal/sys_arb/wz_formal_sys_arb.sv \
    dv/formal/sys_arb/tb_formal_sys_arb.sv >"$build/build_formal_$count.log" 2>&1; then
    log=$build/formal_sim_$count.log
    timeout 600 "$build/obj_formal_$count/tb_formal_sys_arb" +verilator+seed+"$seed" >"$log" 2>&1
    rc=$?
    grep "^tb_formal_sys_arb" "$log"
    # The harness prints no result line, only its end, so it is one check.
    ! grep -q "%Error\|Assertion failed" "$log" && [ $rc -eq 0 ] &&
      grep -q "^tb_formal_sys_arb: done" "$log"
    count $? "formal harness with $count requesters in simulation (see $log)"
  else
    count 1 "formal harness build with $count requesters (see $build/build_formal_$count.log)"
  fi
done

# RUN
simulate() {
  local name=$1
  local log=$build/$1.log
  local data=$build/$1.dat
  shift
  timeout 900 "$build/obj/tb_sys_arb" "$random_start" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$data"} "$@" >"$log" 2>&1
  local rc=$?
  grep "^ERROR\|^transfers\|^measure" "$log"
  tally_log "$log" "$name" "$rc"
}

# SEGMENTATION ARBITER
if verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style -O2 -j 2 --build-jobs 2 \
  ${WZ_COVERAGE:+--coverage-line --coverage-user} --top-module tb_seg_arb -Mdir "$build/obj_seg" -o tb_seg_arb rtl/common/wz_pkg.sv rtl/seg/wz_seg_arb.sv \
  dv/unit/sys_arb/tb_seg_arb.sv >"$build/build_seg.log" 2>&1; then
  timeout 300 "$build/obj_seg/tb_seg_arb" "$random_start" +verilator+seed+"$seed" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+$build/seg_arb.dat"} >"$build/seg_arb.log" 2>&1
  rc=$?
  grep "^seg_arb\|^ERROR" "$build/seg_arb.log"
  # One check: the bench runs a single test and must end with its one pass.
  ! grep -q "%Error\|Assertion failed" "$build/seg_arb.log" && [ $rc -eq 0 ] &&
    grep -q "^1 passed, 0 failed" "$build/seg_arb.log"
  count $? "wz_seg_arb bench (see $build/seg_arb.log)"
else
  count 1 "wz_seg_arb bench build (see $build/build_seg.log)"
fi

simulate random
simulate slow_slave +ready=20 +gap=10 +resp_delay=200
simulate busy_requesters +ready=95 +gap=60 +max_len=3
simulate full_rate +full_rate +bursts=400
simulate slow_aw +ready=100 +aw_ready=15 +gap=10 +max_len=8 +resp_delay=10 +need_lead

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

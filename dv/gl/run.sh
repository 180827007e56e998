#!/usr/bin/env bash
# Runs the reset and top-level checks on the synthesized netlist of the whole design.
set -u
cd "$(dirname "$0")/../.."
build=${GL_BUILD:-build/gl}
test=${GL_TEST:-small_zc}
seed=${SEED:-1}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
netlist=$build/netlist/wz_top_gl.v
mkdir -p "$build"
passed=0
failed=0

fail() {
  echo "FAIL: $1"
  failed=$((failed + 1))
}

tally() {
  local log=$1 what=$2 line
  line=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
  if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    echo "$what: $line"
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    fail "$what gave no result line, see $log"
  fi
}

# NETLIST
inputs=(rtl syn/wz_elab_top.sv syn/macros.f dv/gl/synth.sh)
if [[ ! -f $netlist || -n "$(find "${inputs[@]}" -newer "$netlist" -type f -print -quit)" ]]; then
  dv/gl/synth.sh || { fail "synthesis, see $build/netlist/yosys.log"; echo "$passed passed, $failed failed"; exit 1; }
fi

# PORT LAYOUT
slang rtl/common/wz_pkg.sv dv/gl/wz_gl_ports.sv --top wz_gl_ports 2>&1 |
  sed -n 's/.*\$info encountered: \(WZ_GL_[A-Z_]*\) \([0-9]*\)$/`define \1 \2/p' >"$build/wz_gl_ports.svh"
if [[ $(grep -c define "$build/wz_gl_ports.svh") -ne 20 ]]; then
  fail "port layout, see $build/wz_gl_ports.svh"
fi

# RESET CHECK
mkdir -p "$build/reset"
if iverilog -g2012 -gno-specify -I "$build" -s tb_gl_reset -o "$build/reset/tb" \
  "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" dv/macros/fake*.sv "$netlist" \
  dv/gl/tb_gl_reset.sv >"$build/reset/build.log" 2>&1; then
  timeout 1800 vvp -n "$build/reset/tb" >"$build/reset/run.log" 2>&1
  grep -E "^FAIL|: (known|unknown)$" "$build/reset/run.log"
  tally "$build/reset/run.log" "reset check"
else
  fail "reset check build, see $build/reset/build.log"
fi

# TOP-LEVEL TEST
# The testbench and its models are the RTL run's, with the netlist behind a
# stand-in wz_top, so the test compares against the same model vectors.
top=$build/top
out=$PWD/$top/${test}_$seed
rm -rf "$out"
mkdir -p "$out"
if [[ $test == engine_balance ]]; then
  fail "engine_balance reads engine nets that the netlist does not keep"
elif ! (cd dv/model && python3 -m wz_model.gen_top --test "$test" --seed "$seed" --out "$out") >"$out/gen.log" 2>&1; then
  fail "vector generation for $test, see $out/gen.log"
elif ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-SYMRSVDWORD -j 3 \
  -Mdir "$top/obj" -o Vwz_tb --top-module wz_tb -I"$build" \
  "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" dv/macros/fake*.sv "$netlist" \
  rtl/common/wz_pkg.sv dv/gl/wz_top.sv dv/tb/wz_tb_pkg.sv dv/bfm/wz_apb_master.sv \
  dv/bfm/wz_llr_source.sv dv/bfm/wz_axi_mem.sv dv/bfm/wz_cmpl_checker.sv dv/tb/wz_sva_top.sv \
  dv/tb/wz_tb.sv >"$top/build.log" 2>&1; then
  fail "top-level build, see $top/build.log"
else
  timeout "${GL_TIMEOUT:-7200}" "$top/obj/Vwz_tb" +dir="$out" +test="gl_${test}_$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$out/run.log" 2>&1
  status=$?
  if [[ $status -eq 0 ]] && grep -q '^PASS ' "$out/run.log"; then
    echo "top-level $test seed $seed on the netlist: PASS"
    passed=$((passed + 1))
  else
    grep -E '^(ERROR|MISMATCH|%Error)' "$out/run.log" | head -12
    fail "top-level $test seed $seed on the netlist (exit $status, log $out/run.log)"
  fi
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

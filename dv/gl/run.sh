#!/usr/bin/env bash
# Runs the cell-model, reset and top-level checks on the synthesized netlist of the whole design.
# Usage: dv/gl/run.sh [--ports]   (--ports runs only the port checks against the RTL top)
set -u
cd "$(dirname "$0")/../.."
ports_only=0
[[ "${1:-}" == --ports ]] && ports_only=1
build=${GL_BUILD:-build/gl}
# small_zc is an uplink test and dl_zc2 a downlink one, both at lifting sizes
# that the 32-lane netlist accepts. uci_n32 decodes polar codes of N = 32,
# which the lane count does not limit.
tests=${GL_TESTS:-small_zc dl_zc2 uci_n32}
seed=${SEED:-1}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
netlist=$build/netlist/wz_top_gl.v
mkdir -p "$build"
passed=0
failed=0

fail() {
  echo "FAIL: $1"
  failed=$((failed + 1))
}

port_check() {
  local what=$1
  shift
  if python3 dv/gl/ports.py "$@"; then
    passed=$((passed + 1))
  else
    fail "$what"
    return 1
  fi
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

# PORT LAYOUT
slang rtl/common/wz_pkg.sv dv/gl/wz_gl_ports.sv --top wz_gl_ports 2>&1 |
  sed -n 's/.*\$info encountered: \(WZ_GL_[A-Z_]*\) \([0-9]*\)$/`define \1 \2/p' >"$build/wz_gl_ports.svh"
if [[ $(grep -c define "$build/wz_gl_ports.svh") -ne $(grep -cE '^ *`WZ_GL_(WIDTH|BIT)\(' dv/gl/wz_gl_ports.sv) ]]; then
  fail "port layout, see $build/wz_gl_ports.svh"
fi

# PORT CHECKS
# Icarus leaves an unconnected input floating without a word, so every port
# of the top must appear by name in the reset bench and in the stand-in, first
# against the RTL top and after synthesis against the netlist. Icarus cannot
# read the RTL, so the bench is also compiled against an empty module with
# the RTL top's ports.
ports=$build/ports
mkdir -p "$ports"
if ! slang -q -f rtl/wz.f --top wz_top --ast-json "$ports/wz_top.json" --ast-json-scope wz_top \
  >"$ports/slang.log" 2>&1; then
  fail "RTL top ports, see $ports/slang.log"
else
  port_check "stand-in ports against the RTL top" --slang-json "$ports/wz_top.json" --module wz_top \
    --bench dv/gl/wz_top.sv --instance-of wz_top_gl
  if port_check "reset bench ports against the RTL top" --slang-json "$ports/wz_top.json" --module wz_top \
    --bench dv/gl/tb_gl_reset.sv --instance-of wz_top_gl --stub "$ports/wz_top_gl_stub.v" \
    --widths "$build/wz_gl_ports.svh" --macros dv/gl/wz_gl_ports.sv; then
    if iverilog -g2012 -I "$build" -s tb_gl_reset -o "$ports/tb" "$ports/wz_top_gl_stub.v" \
      dv/gl/tb_gl_reset.sv >"$ports/build.log" 2>&1 && ! grep -q 'of module wz_top_gl expects' "$ports/build.log"; then
      echo "reset bench compiled against the RTL top's ports"
      passed=$((passed + 1))
    else
      fail "reset bench against the RTL top's ports, see $ports/build.log"
    fi
  fi
fi
if ((ports_only)); then
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit $?
fi

# NETLIST
inputs=(rtl syn/wz_elab_top.sv syn/macros.f dv/gl/synth.sh)
if [[ ! -f $netlist || $(cat "$build/netlist/lanes" 2>/dev/null) != "${GL_LANES:-32}" ||
  -n "$(find "${inputs[@]}" -newer "$netlist" -type f -print -quit)" ]]; then
  dv/gl/synth.sh || { fail "synthesis, see $build/netlist/yosys.log"; echo "$passed passed, $failed failed"; exit 1; }
fi

# CELL MODELS
# Verilator cannot run the PDK's UDP tables, so the top-level test uses models
# written from the Liberty functions. They are checked here against the PDK's
# own models in Icarus, and the reset check keeps the PDK's models.
models=$build/cells
functional=$models/wz_top_gl_functional.v
mkdir -p "$models"
liberty=(
  "$nldm"/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  "$nldm"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  "$nldm"/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  "$nldm"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  "$nldm"/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
)
if python3 dv/gl/cells.py --out "$models/cells_check.v" --suffix _model --bench "$models/tb_gl_cells.v" \
  "${liberty[@]}" >"$models/gen.log" 2>&1 &&
  iverilog -g2012 -gno-specify -s tb_gl_cells -o "$models/tb" "$cells"/asap7sc7p5t_*_RVT_TT_*.v \
    "$models/cells_check.v" "$models/tb_gl_cells.v" >"$models/build.log" 2>&1; then
  timeout 600 vvp -n "$models/tb" >"$models/run.log" 2>&1
  grep -E "^FAIL" "$models/run.log"
  tally "$models/run.log" "cell models against the PDK's"
else
  fail "cell models, see $models/gen.log and $models/build.log"
fi

# Verilator had not finished inlining the 416,000 cell instances after 20
# minutes, so the top-level test reads the netlist with every cell written
# out as its model's function.
rm -f "$functional"
python3 dv/gl/expand.py --netlist "$netlist" --out "$functional" "${liberty[@]}" >"$models/expand.log" 2>&1 ||
  rm -f "$functional"

port_check "stand-in ports against the netlist" --netlist "$netlist" --module wz_top_gl \
  --bench dv/gl/wz_top.sv --instance-of wz_top_gl

# RESET CHECK
mkdir -p "$build/reset"
if port_check "reset bench ports against the netlist" --netlist "$netlist" --module wz_top_gl \
  --bench dv/gl/tb_gl_reset.sv --instance-of wz_top_gl; then
  if iverilog -g2012 -gno-specify -I "$build" -s tb_gl_reset -o "$build/reset/tb" \
    "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" dv/macros/fake*.sv "$netlist" \
    dv/gl/tb_gl_reset.sv >"$build/reset/build.log" 2>&1 && ! grep -q 'of module wz_top_gl expects' "$build/reset/build.log"; then
    timeout 1800 vvp -n "$build/reset/tb" >"$build/reset/run.log" 2>&1
    grep -E "^FAIL|: (known|unknown)$" "$build/reset/run.log"
    tally "$build/reset/run.log" "reset check"
  else
    fail "reset check build, see $build/reset/build.log"
  fi
else
  fail "reset check not run"
fi

# TOP-LEVEL TESTS
# The testbench and its models are the RTL run's, with the netlist behind a
# stand-in wz_top, so each test compares against the same model vectors. The
# C++ is compiled without optimization, which takes a few minutes for the
# 200 MB that Verilator writes for the netlist, and the short tests do not
# need the speed. One build serves every test.
top=$build/top
built=0
if [[ ! -s $functional ]]; then
  fail "netlist expansion, see $models/expand.log"
elif ! rm -rf "$top/obj" || ! mkdir -p "$top" || ! /usr/bin/time -v verilator --binary --timing --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style -Wno-SYMRSVDWORD \
  -j "${GL_JOBS:-2}" -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" \
  -Mdir "$top/obj" -o Vwz_tb --top-module wz_tb -I"$build" -Idv/tb \
  dv/macros/fake*.sv "$functional" rtl/common/wz_pkg.sv dv/gl/wz_top.sv dv/tb/wz_tb_pkg.sv \
  dv/bfm/wz_apb_master.sv dv/bfm/wz_llr_source.sv dv/bfm/wz_llr_req_source.sv dv/bfm/wz_axi_mem.sv \
  dv/bfm/wz_cmpl_checker.sv dv/bfm/wz_dl_checker.sv dv/bfm/wz_uci_checker.sv dv/bfm/wz_sched_checker.sv \
  dv/tb/wz_sva_top.sv dv/tb/wz_tb.sv >"$top/build.log" 2>&1; then
  fail "top-level build, see $top/build.log"
else
  built=1
fi

for test in $tests; do
  out=$PWD/$top/${test}_$seed
  generator=gen_top
  [[ $test == dl_* ]] && generator=gen_dl
  [[ $test == uci_* ]] && generator=gen_uci
  rm -rf "$out"
  mkdir -p "$out"
  if [[ $test == engine_balance ]]; then
    fail "engine_balance reads engine nets that the netlist does not keep"
  elif [[ $built -ne 1 ]]; then
    fail "top-level $test seed $seed not run, the netlist testbench did not build"
  elif ! (cd dv/model && python3 -m "wz_model.$generator" --test "$test" --seed "$seed" --out "$out") >"$out/gen.log" 2>&1; then
    fail "vector generation for $test, see $out/gen.log"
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
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

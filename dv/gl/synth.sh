#!/usr/bin/env bash
# Synthesizes the whole design at a reduced lane count into an ASAP7 gate netlist.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
lanes=${GL_LANES:-32}
out=${GL_BUILD:-build/gl}/netlist
mkdir -p "$out"
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$nldm"/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  "$nldm"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  "$nldm"/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  "$nldm"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  "$nldm"/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
)
lib_args=$(printf -- '-liberty %s ' "${libs[@]}")
macro_reads=$(printf 'read_liberty -lib %s; ' $nldm/fakeregfile_*.lib $nldm/fakeram7_256x32.lib \
  $nldm/fakeram7_128x64.lib $nldm/fakeram7_64x256.lib)

# The RAM wrappers take the macro mapping, so the netlist holds the macros as
# black boxes and the gate-level bench adds their simulation models.
# Flop cells with a scan or enable pin are left out because dfflibmap cannot
# use them, and the cells with x1p or xp drive are left out as in the flow.
TMPDIR=/tmp yosys -l "$out/yosys.log" -p "
  $macro_reads
  read_slang -D SYNTHESIS -D WZ_ASAP7_MACROS -f rtl/wz.f -f syn/macros.f syn/wz_elab_top.sv \
    --top wz_elab_top -G LANES=$lanes
  hierarchy -check -top wz_elab_top
  synth -flatten -top wz_elab_top
  dfflibmap $lib_args -dont_use *x1p* -dont_use *xp*
  abc -D 2604 $lib_args -dont_use *x1p* -dont_use *xp* -dont_use SDF* -dont_use ICG*
  opt_clean
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  setundef -zero
  rename wz_elab_top wz_top_gl
  tee -o $out/stat.txt stat $lib_args
  write_verilog -noattr -noexpr -nohex -nodec $out/wz_top_gl.v
" > "$out/yosys.stdout" 2>&1
echo "$lanes" >"$out/lanes"
echo "netlist at $lanes lanes: $out/wz_top_gl.v"

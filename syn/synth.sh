#!/usr/bin/env bash
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=${BUILD:-build}/synth
units=(${SYNTH_UNITS:-wz_engine wz_top wz_jobq wz_seg wz_ingress wz_rr wz_harq wz_dispatch wz_out wz_dlq wz_enc_src wz_enc wz_rm wz_sys_arb
  wz_ucq wz_pol_cons wz_pol_src wz_pol_chbuf wz_pol_dec wz_pol_out})
platform=$FLOW_HOME/platforms/asap7
mkdir -p "$build/lib"

# SLOW-CORNER LIBRARIES
# ABC reads plain Liberty only, so the gzipped cell libraries are unpacked once.
for group in AO INVBUF OA SIMPLE; do
  target=$build/lib/asap7sc7p5t_${group}_RVT_SS.lib
  [[ -s $target ]] || zcat "$platform"/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz > "$target" || exit 1
done
cp "$platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$build/lib/asap7sc7p5t_SEQ_RVT_SS.lib" || exit 1

# FILE LISTS
# The UCI units use only the common modules and their own, so they are read
# from those two lists rather than the whole of rtl/wz.f.
file_lists() {
  case "$1" in
    wz_ucq | wz_pol_*) echo "rtl/common/common.f rtl/uci/uci.f" ;;
    *) echo "rtl/wz.f" ;;
  esac
}

status=0
for unit in "${units[@]}"; do
  out=$build/$unit
  rm -rf "$out"
  mkdir -p "$out"
  echo "$unit: synthesis"

  # The top's ports are clk and rst_n, the units' clk_i and rst_ni. An SDC
  # that names only the unit ports is renamed for the top.
  if [[ $unit == wz_top ]]; then
    if grep -qw rst_n syn/constraints.sdc; then
      cp syn/constraints.sdc "$out/constraints.sdc"
    else
      sed -e 's/\bclk_i\b/clk/g' -e 's/\brst_ni\b/rst_n/g' syn/constraints.sdc > "$out/constraints.sdc"
    fi
    python3 syn/box_model.py "$build/wz_engine/netlist.v" wz_engine --sdc syn/constraints.sdc \
      --port-slack "$build/wz_engine/port_slack.txt" \
      --liberty "$out/engine_models.lib" --verilog "$out/engine_box.v" ||
      { echo "$unit: no engine box (synthesize wz_engine first)"; status=1; continue; }
  else
    cp syn/constraints.sdc "$out/constraints.sdc"
  fi

  WZ_UNIT=$unit WZ_OUT=$out WZ_FILE_LISTS=$(file_lists "$unit") WZ_LIB_DIR=$build/lib WZ_DFF_LIB=$build/lib/asap7sc7p5t_SEQ_RVT_SS.lib \
    /usr/bin/time -v -o "$out/yosys_time.txt" yosys -q -l "$out/yosys.log" -c syn/synth.tcl > /dev/null ||
    { echo "$unit: yosys failed, see $out/yosys.log"; status=1; continue; }

  echo "$unit: timing"
  WZ_UNIT=$unit WZ_OUT=$out WZ_LIB_DIR=$build/lib \
    /usr/bin/time -v -o "$out/sta_time.txt" sta -no_init -exit syn/sta.tcl > "$out/sta.log" 2>&1 ||
    { echo "$unit: sta failed, see $out/sta.log"; status=1; continue; }
done

python3 syn/synth_summary.py "$build" "${units[@]}" || status=1
exit $status

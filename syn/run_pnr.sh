#!/usr/bin/env bash
# Places and routes each unit listed below with the stock OpenROAD flow.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
units=(${PNR_UNITS:-wz_seg})
for unit in "${units[@]}"; do
  work="$root/build/pnr/$unit"
  mkdir -p "$work"
  case "$unit" in
    wz_seg) files="$root/rtl/common/wz_pkg.sv $(sed "s|^|$root/|" "$root/rtl/seg/seg.f" | tr '\n' ' ')" ;;
    wz_crc) files="$root/rtl/common/wz_pkg.sv $root/rtl/crc/wz_crc.sv" ;;
    *) echo "no file list for $unit"; exit 1 ;;
  esac
  (cd "$work" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" VERILOG_FILES="$files" WORK_HOME="$work" WZ_ROOT="$root" \
    NUM_CORES="$(nproc)" finish > "$work/flow.log" 2>&1) || { echo "$unit: flow failed, see $work/flow.log"; exit 1; }
  echo "$unit: flow finished"
done

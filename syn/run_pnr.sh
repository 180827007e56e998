#!/usr/bin/env bash
# Places and routes each unit listed below with the stock OpenROAD flow.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
units=(${PNR_UNITS:-wz_crc wz_ingress wz_out wz_dispatch wz_engine wz_rr wz_harq wz_seg wz_jobq wz_dlq wz_enc_src wz_enc wz_rm wz_sys_arb})
cores=${NUM_CORES:-4}
# Detailed routing takes about 350 MB per thousand placed cells, and
# placement adds a quarter to a half to the synthesized count, so a 24 GB
# machine routes units up to about 45,000 synthesized cells.
max_cells=${PNR_MAX_CELLS:-45000}
max_utilization=${PNR_MAX_UTILIZATION:-40}

# FILE LISTS
unit_files() {
  local unit=$1 dir=${1#wz_}
  local lists=("$root/rtl/common/common.f")
  case "$unit" in
    wz_out | wz_engine) lists+=("$root/rtl/crc/crc.f") ;;
    # The downlink units share one list and use the CRC kernels, the
    # divider and the decoder's base-graph tables and shift lookup.
    wz_dlq | wz_enc_src | wz_enc | wz_rm | wz_sys_arb)
      lists+=("$root/rtl/crc/crc.f" "$root/rtl/seg/seg.f" "$root/rtl/engine/engine.f")
      dir=dl
      ;;
  esac
  [[ -f "$root/rtl/$dir/$dir.f" ]] || { echo "no file list for $unit" >&2; return 1; }
  lists+=("$root/rtl/$dir/$dir.f")
  cat "$root/syn/macros.f" "${lists[@]}" | awk '!seen[$0]++' | sed "s|^|$root/|" | tr '\n' ' '
}

# Keeps the IO ring long enough for the ports. Pins go on two layers per
# direction (config.mk) at two tracks apart, about 18 positions per um of
# die edge; the core side is set from the port bits at 0.07 um a pin and the
# utilization lowered to match it where the ports, not the cells, need room.
core_utilization() {
  local stat=$1
  python3 - "$stat" "$max_utilization" <<'PY'
import re, sys
text = open(sys.argv[1]).read()
area = float(re.search(r"Chip area for module '\\?[\w$]+': ([0-9.]+)", text).group(1))
pins = int(re.search(r"^\s*(\d+)\s+-?\s*port bits", text, re.M).group(1))
side = pins * 0.07 / 4.0
print(max(1, min(int(sys.argv[2]), int(100.0 * area / (side * side)))))
PY
}

# The engine's base-graph tables are constant arrays that Yosys reads as
# read-only memories of up to 73,728 bits. They become logic, so the flow's
# memory size check is raised for the engine and the encoder, which read the
# same tables; their RAMs are macros.
unit_args() {
  case "$1" in
    wz_engine | wz_enc) echo "SYNTH_MEMORY_MAX_BITS=131072" ;;
  esac
}

run_flow() {
  (cd "$work" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$top" DESIGN_NICKNAME="$unit" VERILOG_FILES="$files" WORK_HOME="$work" \
    WZ_ROOT="$root" NUM_CORES="$cores" $(unit_args "$unit") "$@" ${PNR_FLOW_ARGS:-} >> "$work/flow.log" 2>&1)
}

status=0
for unit in "${units[@]}"; do
  work="$root/build/pnr/$unit"
  rm -rf "$work"
  mkdir -p "$work"
  files=$(unit_files "$unit")
  top=$unit
  if [[ -f "$root/syn/${unit}_pnr_top.sv" ]]; then
    files="$files $root/syn/${unit}_pnr_top.sv"
    top=${unit}_pnr_top
  fi
  git -C "$root" rev-parse --short HEAD > "$work/commit.txt"
  git -C "$root" status --porcelain -- rtl syn >> "$work/commit.txt"
  start=$(date +%s)

  # SYNTHESIS AND SIZE CHECK
  if ! run_flow synth; then
    echo "$unit: synthesis failed, see $work/flow.log"
    status=1
    continue
  fi
  stat="$work/reports/asap7/$unit/base/synth_stat.txt"
  cells=$(awk '/ cells$/ {print $1; exit}' "$stat")
  if (( cells > max_cells )); then
    echo "$unit: $cells cells exceed the layout budget of $max_cells, not placed"
    status=1
    continue
  fi
  utilization=$(core_utilization "$stat")
  echo "$utilization" > "$work/utilization.txt"

  # LAYOUT
  if run_flow CORE_UTILIZATION="$utilization" finish &&
    run_flow CORE_UTILIZATION="$utilization" run RUN_SCRIPT="$root/syn/corner_slack.tcl" \
      CORNER_SLACK_FILE="$work/corner_slack.txt"; then
    echo "$unit: flow finished at $utilization % utilization"
  else
    echo "$unit: flow failed, see $work/flow.log"
    status=1
  fi
  echo "$(($(date +%s) - start))" > "$work/runtime_s.txt"
done
exit $status

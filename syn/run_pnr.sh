#!/usr/bin/env bash
# Places and routes each unit listed below with the stock OpenROAD flow.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
units=(${PNR_UNITS:-wz_crc wz_ingress wz_out wz_dispatch wz_engine wz_rr wz_harq wz_seg wz_jobq wz_dlq wz_enc_src wz_enc wz_rm wz_sys_arb
  wz_ucq wz_pol_cons wz_pol_src wz_pol_chbuf wz_pol_dec wz_pol_out})
cores=${NUM_CORES:-4}
# Detailed routing takes about 180 MB per thousand placed cells, and
# placement adds a quarter to a half to the synthesized count, so 40,000
# synthesized cells route in about 11 GB, beside other work on a 24 GB machine.
max_cells=${PNR_MAX_CELLS:-40000}
max_utilization=${PNR_MAX_UTILIZATION:-40}
# Layouts that need more room than the default. wz_ldpc_ctl was stopped in
# detailed routing at 40 % with thousands of violations left and routed
# clean at 30 %. At 40 % the macro placer of wz_pol_chbuf found no room for
# its cells beside its RAM macros and their halos (MPL-0065); it routed clean
# at 20 %. The 32 bank macros of wz_ldpc_dp_rest took 24,691 of the 29,991 um2
# of its 40 % floorplan with their halos, and the macro placer found no
# placement (MPL-0040); the whole datapath, which has the same banks, starts
# at 20 %. wz_harq_rest stopped in global routing at 24 % on an internal
# error of the router (GRT-0183) and routed clean at 20 %. The polar LLR
# store banks alone, 23 register-file macros, stopped at 40 % on MPL-0065
# like wz_pol_chbuf and routes at 20 %.
# PNR_MAX_UTILIZATION, where given, sets every layout.
declare -A layout_max_utilization=([wz_ldpc_ctl]=30 [wz_pol_chbuf]=20 [wz_ldpc_dp]=20 [wz_harq_rest]=20 [wz_pol_llr_st]=20)
# Layouts whose fast-corner hold repair needs more margin than the 20 ps of
# syn/config.mk. wz_out_rest routed at 20 ps with -4.5 ps fast-corner hold
# after detailed routing, on reorder-buffer write address and data paths from
# flops to the register-file macros: the routed clock net to the macros was
# slower than its global-routing estimate, and that path lost 24.5 ps.
# The polar LLR store banks take less: with input minimum delay 0 their
# repair at 20 ps reached the buffer cap after clock-tree synthesis with
# -2.5 ps left (on the clock-tree options below), and 16 ps is the largest of
# the margins tried (10, 13 and 16 ps, each run to the end of clock-tree
# synthesis) whose repair stays under the cap. With it the layout routes but
# misses fast-corner hold by -5.9 ps (Sign-off, Layouts of the tree).
# PNR_FLOW_ARGS, given after these, can set the margin for a run.
declare -A layout_hold_margin=([wz_out_rest]=40 [wz_pol_llr_st]=16)
# Hold repair inserts at most a share of the layout's instances as buffers.
# The polar LLR store banks are register-file macros with their write pins
# on the input ports and almost no cells of their own, so at the default 20 %
# the repair after clock-tree synthesis stopped at the cap (RSZ-0060) with
# -36.6 ps left. Their layout takes the whole share the tool allows.
declare -A layout_hold_buffer_percent=([wz_pol_llr_st]=100)
# Clock-tree options of a layout, in place of the flow's list. TritonCTS puts
# the clock pins of the RAM macros in a tree of their own with up to four
# macros on a leaf buffer, so in the whole decoder datapath the macro clocks
# arrive up to 87 ps after the flops that write them, and hold repair fills
# the layout with buffers. -no_insertion_delay builds one tree for flops and
# macros; the macro models have no insertion delay of their own, so no clock,
# port delay or macro timing changes. On the datapath's placement it cut the
# skew on those paths to 33 ps and the hold buffers from 3,167 to 783.
# The 23 macros of the polar LLR store banks are the only sinks of their
# layout. With the flow's options one leaf buffer drives 12 to 14 macro clock
# pins across the die, their clocks arrive 130 to 421 ps after the clock port,
# and the input hold paths start at -206 ps. Without sink clustering and with
# buffers every 10 um the worst input hold path starts at -133 ps.
declare -A layout_cts_args=([wz_ldpc_dp]="-sink_clustering_enable -repair_clock_nets -no_insertion_delay -distance_between_buffers 30" [wz_pol_llr_st]="-repair_clock_nets -distance_between_buffers 10")
# PNR_SYNTH_ONLY=1 stops each layout after synthesis and the size check.
synth_only=${PNR_SYNTH_ONLY:-0}
# PNR_RESUME=1 continues a stopped layout from the last stage result in its
# build folder, with the commit, utilization and sources of its first start;
# the flow's make reruns only the stages after that result. resumed.txt
# records each resumption, and runtime_s.txt then holds the resumed part only.
resume=${PNR_RESUME:-0}
# PNR_BUILD holds the build folders, one per layout, so a layout built in
# another worktree can be read.
build=$(realpath -m "${PNR_BUILD:-$root/build/pnr}")

# SUB-UNIT TABLE
# A unit named in syn/pnr_split.txt is laid out as the sub-units listed there,
# from the unit's file list, each on its own top with its own parameters.
declare -A layout_unit layout_top layout_params layout_cut
declare -A split_layouts
while read -r unit layout top count params cut; do
  [[ -z $unit || $unit == \#* ]] && continue
  [[ -n $cut && $count =~ ^[1-9][0-9]*$ ]] || { echo "bad row for $layout in syn/pnr_split.txt" >&2; exit 1; }
  layout_unit[$layout]=$unit
  layout_top[$layout]=$top
  [[ $params == - ]] && params=
  [[ $cut == - ]] && cut=
  layout_params[$layout]=${params//,/ }
  layout_cut[$layout]=${cut//,/ }
  split_layouts[$unit]+=" $layout"
done < "$root/syn/pnr_split.txt"

layouts=()
for name in "${units[@]}"; do
  for layout in ${split_layouts[$name]:-$name}; do
    [[ " ${layouts[*]} " == *" $layout "* ]] || layouts+=("$layout")
  done
done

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
    wz_ucq | wz_pol_*) dir=uci ;;
  esac
  [[ -f "$root/rtl/$dir/$dir.f" ]] || { echo "no file list for $unit" >&2; return 1; }
  lists+=("$root/rtl/$dir/$dir.f")
  cat "$root/syn/macros.f" "${lists[@]}" | awk '!seen[$0]++' | sed "s|^|$root/|" | tr '\n' ' '
}

# Sets unit, top and files of a layout; a top named *_pnr_top is a wrapper in syn/.
layout_sources() {
  local layout=$1
  unit=${layout_unit[$layout]:-$layout}
  files=$(unit_files "$unit")
  top=${layout_top[$layout]:-$layout}
  if [[ $top == "$layout" && -f "$root/syn/${layout}_pnr_top.sv" ]]; then
    top=${layout}_pnr_top
  fi
  if [[ $top == *_pnr_top ]]; then
    files="$files $root/syn/$top.sv"
  fi
}

# --files LAYOUT prints the layout's top, parameters and source files, one a
# line, for scripts/pnr_report.py.
if [[ ${1:-} == --files ]]; then
  [[ -n ${2:-} ]] || { echo "usage: $0 --files LAYOUT" >&2; exit 1; }
  layout_sources "$2"
  echo "top $top"
  for param in ${layout_params[$2]:-}; do
    echo "param $param"
  done
  for file in $files; do
    echo "file ${file#"$root/"}"
  done
  exit 0
fi

# Keeps the IO ring long enough for the ports. Pins go on two layers per
# direction (config.mk) at two tracks apart, about 18 positions per um of
# die edge; the core side is set from the port bits at 0.07 um a pin and the
# utilization lowered to match it where the ports, not the cells, need room.
core_utilization() {
  local stat=$1 limit=$max_utilization
  [[ -z ${PNR_MAX_UTILIZATION:-} && -n ${layout_max_utilization[$layout]:-} ]] && limit=${layout_max_utilization[$layout]}
  python3 - "$stat" "$limit" <<'PY'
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
# same tables; their RAMs are macros. The rate matcher's write beat FIFO
# (32 beats of 144 bits) is in flops, just past the check, which is raised to
# its size. The polar construction reads the reliability sequence and its
# rank table, 10,240 bits each, in the same way.
unit_args() {
  case "$1" in
    wz_engine | wz_enc) echo "SYNTH_MEMORY_MAX_BITS=131072" ;;
    wz_rm) echo "SYNTH_MEMORY_MAX_BITS=4608" ;;
    wz_pol_cons) echo "SYNTH_MEMORY_MAX_BITS=10240" ;;
  esac
}

# A sub-unit's parameters go to the flow as top parameters. The remaining top
# of a unit has its listed children cut out by syn/cut_children.tcl, which
# turns each of their instances into ports of the top in the flow's
# canonicalize step, so the layout holds only the remaining logic and the
# children's ports take the same port delays. SYNTH_BLACKBOXES would not do,
# because the slang frontend refuses a black box with a type parameter
# (wz_jobq_regs, wz_out_wr, wz_rm_wr).
layout_args() {
  local layout=$1 params=${layout_params[$1]:-} cut=${layout_cut[$1]:-}
  [[ -n $params ]] && echo "VERILOG_TOP_PARAMS=${params//=/ }"
  [[ -n ${layout_hold_margin[$1]:-} ]] && echo "HOLD_SLACK_MARGIN=${layout_hold_margin[$1]}"
  [[ -n ${layout_hold_buffer_percent[$1]:-} ]] && echo "WZ_HOLD_BUFFER_PERCENT=${layout_hold_buffer_percent[$1]}"
  [[ -n ${layout_cts_args[$1]:-} ]] && echo "CTS_ARGS=${layout_cts_args[$1]}"
  [[ -n $cut ]] && printf '%s\n' "WZ_CUT_MODULES=$cut" "SYNTH_CANONICALIZE_TCL=$root/syn/cut_children.tcl"
  return 0
}

run_flow() {
  local args=()
  mapfile -t args < <(unit_args "$unit"; layout_args "$layout")
  (cd "$work" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$top" DESIGN_NICKNAME="$layout" VERILOG_FILES="$files" WORK_HOME="$work" \
    WZ_ROOT="$root" WZ_PORT_CLOCK_FILE="$work/port_clock.txt" NUM_CORES="$cores" "${args[@]}" "$@" ${PNR_FLOW_ARGS:-} >> "$log" 2>&1)
}

# --hold LAYOUT reports the hold paths of a built layout in hold_paths.rpt
# (before repair, on its placement) and hold_buffers.rpt (after repair, on its
# clock tree) of its build folder. Nothing else there is written, because the
# folder may belong to a layout still in progress. The rebuilt clock tree
# records its port clock in hold_port_clock.txt, and the logs go to a scratch
# folder that is kept only when a step fails.
if [[ ${1:-} == --hold ]]; then
  [[ -n ${2:-} ]] || { echo "usage: $0 --hold LAYOUT" >&2; exit 1; }
  layout=$2
  work="$build/$layout"
  results="$work/results/asap7/$layout/base"
  for file in "$work/utilization.txt" "$results/3_place.odb" "$results/3_place.sdc" \
    "$results/4_1_cts.odb" "$results/4_cts.sdc"; do
    if [[ ! -f $file ]]; then
      echo "$layout: no $file, hold not reported"
      exit 1
    fi
  done
  layout_sources "$layout"
  utilization=$(cat "$work/utilization.txt")
  scratch=$(mktemp -d)
  log="$scratch/flow.log"
  hold_args=(CORE_UTILIZATION="$utilization" LOG_DIR="$scratch" WZ_PORT_CLOCK_FILE="$work/hold_port_clock.txt")

  # Reports go to the scratch folder first, so a failed step leaves the
  # reports of an earlier run in place.
  if run_flow "${hold_args[@]}" run RUN_SCRIPT="$root/syn/hold_paths.tcl" RUN_LOG_NAME_STEM=hold_paths \
    HOLD_PATHS_FILE="$scratch/hold_paths.rpt" &&
    run_flow "${hold_args[@]}" run RUN_SCRIPT="$root/syn/hold_buffers.tcl" RUN_LOG_NAME_STEM=hold_buffers \
      HOLD_BUFFERS_FILE="$scratch/hold_buffers.rpt" &&
    [[ -s $scratch/hold_paths.rpt && -s $scratch/hold_buffers.rpt ]]; then
    mv "$scratch/hold_paths.rpt" "$scratch/hold_buffers.rpt" "$work/"
    rm -rf "$scratch"
    echo "$layout: hold reported in $work/hold_paths.rpt and $work/hold_buffers.rpt"
    exit 0
  fi
  echo "$layout: hold report failed, see $log"
  exit 1
fi

status=0
for layout in "${layouts[@]}"; do
  work="$build/$layout"
  log="$work/flow.log"
  layout_sources "$layout"
  start=$(date +%s)
  if (( resume )); then
    if [[ ! -f $work/utilization.txt || ! -f $work/commit.txt ]]; then
      echo "$layout: nothing to resume in $work"
      status=1
      continue
    fi
    if [[ $(head -1 "$work/commit.txt") != $(git -C "$root" rev-parse --short HEAD) ]]; then
      echo "$layout: started on $(head -1 "$work/commit.txt"), not on this checkout's commit, not resumed"
      status=1
      continue
    fi
    utilization=$(cat "$work/utilization.txt")
    echo "resumed $(date -u +%FT%TZ) after $(ls "$work/results/asap7/$layout/base" | grep -E '^[0-9]_[0-9]?_?[a-z_]*\.odb$' | sort | tail -1)" >> "$work/resumed.txt"
  else
    rm -rf "$work"
    mkdir -p "$work"
    git -C "$root" rev-parse --short HEAD > "$work/commit.txt"
    git -C "$root" status --porcelain -- rtl syn >> "$work/commit.txt"

    # SYNTHESIS AND SIZE CHECK
    if ! run_flow synth; then
      echo "$layout: synthesis failed, see $log"
      status=1
      continue
    fi
    stat="$work/reports/asap7/$layout/base/synth_stat.txt"
    cells=$(awk '/ cells$/ {print $1; exit}' "$stat" 2> /dev/null || true)
    port_bits=$(awk '/ port bits$/ {print $1; exit}' "$stat" 2> /dev/null || true)
    if [[ -z $cells || -z $port_bits ]]; then
      echo "$layout: no cell or port count in $stat"
      status=1
      continue
    fi
    if (( cells > max_cells )); then
      echo "$layout: $cells cells, $port_bits port bits, over the layout budget of $max_cells, not placed"
      status=1
      continue
    fi
    if (( synth_only )); then
      echo "$layout: $cells cells, $port_bits port bits, synthesized only"
      continue
    fi
    utilization=$(core_utilization "$stat")
    echo "$utilization" > "$work/utilization.txt"
  fi

  # LAYOUT
  if run_flow CORE_UTILIZATION="$utilization" finish &&
    run_flow CORE_UTILIZATION="$utilization" run RUN_SCRIPT="$root/syn/corner_slack.tcl" \
      CORNER_SLACK_FILE="$work/corner_slack.txt"; then
    echo "$layout: flow finished at $utilization % utilization"
  else
    echo "$layout: flow failed, see $log"
    status=1
  fi
  echo "$(($(date +%s) - start))" > "$work/runtime_s.txt"
done
exit $status

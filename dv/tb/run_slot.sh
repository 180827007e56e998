#!/usr/bin/env bash
# Slot-time measurement at RV0 to RV3 in both HARQ modes, on the low-rate QPSK slot and with the
# downlink and UCI slots beside the uplink RV2 slot in both modes against the requirement's bound,
# and the UCI latency cases against theirs. SLOT_CASES selects cases by name.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
bound=172800
jobs=${SLOT_JOBS:-1}
out=build/slot
binary=build/top/obj/Vwz_tb
# rvN combines RV N with the RV0 image of the same slot, and rvN_flush is a
# first transmission at RV N. The downlink slot runs alone (dl) and beside
# the uplink case rv2 or rv2_flush (dl_rv2, dl_rv2_flush), and the UCI slot
# beside both (uci_slot, uci_slot_flush).
all_cases=(rv0 rv1 rv2 rv3 rv0_flush rv1_flush rv2_flush rv3_flush low_rate dl dl_rv2 dl_rv2_flush
  uci_ack uci_ack12 uci_max uci_slot uci_slot_flush)
read -r -a cases <<< "${SLOT_CASES:-${all_cases[*]}}"
slot_args=()
declare -A case_bound=([uci_ack]=4000 [uci_ack12]=4000 [uci_max]=24000)
uplink_cases=()
uci_cases=()
for name in "${cases[@]}"; do
  if [[ "$name" == uci_* ]]; then uci_cases+=("$name"); else uplink_cases+=("$name"); fi
done
printf '%s\n' "${uplink_cases[@]}" | grep -qx 'low_rate' || slot_args+=(--no-low-rate)
rvs=()
flush_rvs=()
downlink_cases=()
for name in "${uplink_cases[@]}"; do
  if [[ "$name" =~ ^rv([0-3])$ ]]; then
    rvs+=("${BASH_REMATCH[1]}")
  elif [[ "$name" =~ ^rv([0-3])_flush$ ]]; then
    flush_rvs+=("${BASH_REMATCH[1]}")
  elif [[ "$name" == dl* ]]; then
    downlink_cases+=("$name")
  fi
done
mkdir -p "$out"
dv/tb/run_top.sh --build || exit 1
if ((${#uplink_cases[@]})); then
  (cd dv/model && python3 -m wz_model.slot --seed 1 --out "$root/$out" --rv "${rvs[@]}" --flush-rv "${flush_rvs[@]}" \
    --downlink "${downlink_cases[@]}" "${slot_args[@]}") > "$out/gen.log" 2>&1 || {
    echo "slot vector generation failed"; tail -5 "$out/gen.log"; echo "0 passed, 1 failed"; exit 1; }
fi
if ((${#uci_cases[@]})); then
  (cd dv/model && python3 -m wz_model.uci_slot --seed 1 --out "$root/$out" --cases "${uci_cases[@]}") > "$out/gen_uci.log" 2>&1 || {
    echo "UCI slot vector generation failed"; tail -5 "$out/gen_uci.log"; echo "0 passed, 1 failed"; exit 1; }
fi

# RUNS
for name in "${cases[@]}"; do
  dir=$out/$name
  [[ -d "$dir" ]] || continue
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  timeout 7200 "$binary" +dir="$dir" +test=slot_${name} +verilator+seed+1 \
    +verilator+rand+reset+2 > "$dir/run.log" 2>&1 &
done
wait

# RESULTS
worst=0
failed=0
declare -A rv_cycles=()
declare -A beside_cycles=()
: > "$out/result.txt"
for name in "${cases[@]}"; do
  dir=$out/$name
  if [[ ! -d "$dir" ]]; then
    echo "${name}: no vectors" | tee -a "$out/result.txt"; failed=$((failed + 1)); continue
  fi
  cycles=$(sed -n 's/^slot time: .* \([0-9]*\) cycles$/\1/p' "$dir/run.log")
  # The downlink bound runs from the first downlink descriptor read.
  dl_cycles=$(sed -n 's/^dl slot time: .* \([0-9]*\) cycles$/\1/p' "$dir/run.log")
  uci_cycles=$(sed -n 's/^uci slot time: .* \([0-9]*\) cycles$/\1/p' "$dir/run.log")
  # The UCI slot is timed from the first UCI descriptor read, the uplink and downlink slots
  # beside it as alone, and the longest of the slots is the case's figure.
  detail=""
  beside=0
  case "$name" in
    dl)
      cycles=$dl_cycles
      ;;
    dl_rv2 | dl_rv2_flush)
      beside=1
      if [[ -n "$cycles" && -n "$dl_cycles" ]]; then
        detail=" (uplink ${cycles}, downlink ${dl_cycles})"
        ((dl_cycles > cycles)) && cycles=$dl_cycles
      fi
      ;;
    uci_slot | uci_slot_flush)
      beside=1
      if [[ -n "$cycles" && -n "$dl_cycles" && -n "$uci_cycles" ]]; then
        detail=" (uplink ${cycles}, downlink ${dl_cycles}, UCI ${uci_cycles})"
        ((dl_cycles > cycles)) && cycles=$dl_cycles
        ((uci_cycles > cycles)) && cycles=$uci_cycles
      fi
      ;;
    uci_*)
      cycles=$uci_cycles
      ;;
  esac
  if ! grep -q '^PASS ' "$dir/run.log" || [[ -z "$cycles" ]] || [[ "$name" == dl* && -z "$dl_cycles" ]] ||
    ((beside && ${#detail} == 0)) || ((cycles < 0)); then
    echo "${name}: run failed (see $dir/run.log)" | tee -a "$out/result.txt"
    failed=$((failed + 1)); continue
  fi
  limit=${case_bound[$name]:-$bound}
  verdict=met
  if ((cycles > limit)); then
    verdict="over the bound"
    failed=$((failed + 1))
  fi
  echo "${name}: ${cycles} cycles${detail}, bound ${limit}, ${verdict}" | tee -a "$out/result.txt"
  ((limit == bound && cycles > worst)) && worst=$cycles
  [[ "$name" =~ ^rv[0-3](_flush)?$ ]] && rv_cycles[$name]=$cycles
  ((beside)) && beside_cycles[$name]=$cycles
done

# Each RV's figure, and that of each case beside RV2, is the worse of its two HARQ modes.
report_modes() {
  local label=$1 combine=$2 flush=$3
  [[ -n "$combine" && -n "$flush" ]] || return 0
  local mode=combine worse=$combine
  if ((flush > combine)); then
    mode=flush
    worse=$flush
  fi
  echo "${label}: ${worse} cycles in ${mode} mode (combine ${combine}, flush ${flush})" | tee -a "$out/result.txt"
}
for rv in 0 1 2 3; do
  report_modes "RV${rv}" "${rv_cycles[rv$rv]:-}" "${rv_cycles[rv${rv}_flush]:-}"
done
report_modes "downlink beside RV2" "${beside_cycles[dl_rv2]:-}" "${beside_cycles[dl_rv2_flush]:-}"
report_modes "UCI slot beside RV2" "${beside_cycles[uci_slot]:-}" "${beside_cycles[uci_slot_flush]:-}"
((worst > 0)) && echo "worst slot case: ${worst} cycles, bound ${bound}" | tee -a "$out/result.txt"
if ((failed == 0)); then
  echo "1 passed, 0 failed"
  exit 0
fi
echo "0 passed, 1 failed"
exit 1

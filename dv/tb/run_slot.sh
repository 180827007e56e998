#!/usr/bin/env bash
# Slot-time measurement at RV0 to RV3 and on the low-rate QPSK slot against the requirement's bound.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
bound=172800
jobs=${SLOT_JOBS:-1}
out=build/slot
binary=build/top/obj/Vwz_tb
# The downlink slot runs alone (dl) and beside the uplink RV2 case (dl_rv2).
cases=(rv0 rv1 rv2 rv3 low_rate dl dl_rv2)
slot_args=(--downlink)
mkdir -p "$out"
dv/tb/run_top.sh --build || exit 1
(cd dv/model && python3 -m wz_model.slot --seed 1 --out "$root/$out" "${slot_args[@]}") > "$out/gen.log" 2>&1 || {
  echo "slot vector generation failed"; tail -5 "$out/gen.log"; echo "0 passed, 1 failed"; exit 1; }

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
: > "$out/result.txt"
for name in "${cases[@]}"; do
  dir=$out/$name
  if [[ ! -d "$dir" ]]; then
    echo "${name}: no vectors" | tee -a "$out/result.txt"; failed=$((failed + 1)); continue
  fi
  cycles=$(sed -n 's/^slot time: .* \([0-9]*\) cycles$/\1/p' "$dir/run.log")
  # The downlink bound runs from the first downlink descriptor read.
  dl_cycles=$(sed -n 's/^dl slot time: .* \([0-9]*\) cycles$/\1/p' "$dir/run.log")
  if [[ "$name" == dl ]]; then
    cycles=$dl_cycles
  elif [[ "$name" == dl_rv2 && -n "$dl_cycles" ]] && ((dl_cycles > cycles)); then
    cycles=$dl_cycles
  fi
  if ! grep -q '^PASS ' "$dir/run.log" || [[ -z "$cycles" ]] || [[ "$name" == dl* && -z "$dl_cycles" ]]; then
    echo "${name}: run failed (see $dir/run.log)" | tee -a "$out/result.txt"
    failed=$((failed + 1)); continue
  fi
  verdict=met
  if ((cycles > bound)); then
    verdict="over the bound"
    failed=$((failed + 1))
  fi
  echo "${name}: ${cycles} cycles, ${verdict}" | tee -a "$out/result.txt"
  ((cycles > worst)) && worst=$cycles
done
echo "worst case: ${worst} cycles, bound ${bound}" | tee -a "$out/result.txt"
if ((failed == 0)); then
  echo "1 passed, 0 failed"
  exit 0
fi
echo "0 passed, 1 failed"
exit 1

#!/usr/bin/env bash
# Slot-time measurement at RV0 to RV3 against the requirement's bound.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
bound=172800
out=build/slot
mkdir -p "$out"
dv/tb/run_top.sh --build || exit 1
(cd dv/model && python3 -m wz_model.slot --seed 1 --out "$root/$out") > "$out/gen.log" 2>&1 || {
  echo "slot vector generation failed"; tail -5 "$out/gen.log"; echo "0 passed, 1 failed"; exit 1; }
worst=0
failed=0
for rv in 0 1 2 3; do
  dir=$(ls -d "$out"/*rv${rv}* 2>/dev/null | head -n 1)
  if [[ -z "$dir" ]]; then
    echo "RV${rv}: no vectors"; failed=$((failed + 1)); continue
  fi
  timeout 7200 build/top/obj/Vwz_tb +dir="$dir" +test=slot_rv${rv} +verilator+seed+1 \
    +verilator+rand+reset+2 > "$dir/run.log" 2>&1
  cycles=$(sed -n 's/^slot time: .* \([0-9]*\) cycles$/\1/p' "$dir/run.log")
  if ! grep -q '^PASS ' "$dir/run.log" || [[ -z "$cycles" ]]; then
    echo "RV${rv}: run failed (see $dir/run.log)"; failed=$((failed + 1)); continue
  fi
  echo "RV${rv}: ${cycles} cycles"
  ((cycles > worst)) && worst=$cycles
done
echo "worst RV: ${worst} cycles, bound ${bound}" | tee "$out/result.txt"
if ((failed == 0 && worst <= bound)); then
  echo "1 passed, 0 failed"
  exit 0
fi
echo "0 passed, 1 failed"
exit 1

#!/usr/bin/env bash
# Usage: dv/tb/run_faults.sh   (BATCHES, FAULT_SEED, JOBS and TOP_TIMEOUT override the defaults)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=build/faults
batches=${BATCHES:-100}
seed=${FAULT_SEED:-1000}
jobs=${JOBS:-$(nproc)}
export sim_timeout=${TOP_TIMEOUT:-600}
total=$((batches * 20))

give_up() {
  echo "$1"
  echo "0 passed, ${total} failed"
  exit 1
}

# TESTBENCH
# The binary is copied so that a rebuild started elsewhere cannot replace it during the campaign.
if ! dv/tb/run_top.sh --build; then
  give_up "testbench build failed"
fi
rm -rf "$out"
mkdir -p "$out"
cp build/top/obj/Vwz_tb "$out/Vwz_tb" || give_up "cannot copy the testbench binary"

# VECTORS
if ! (cd dv/model && python3 -m wz_model.faults generate --out "$root/$out" \
  --batches "$batches" --seed "$seed" --jobs "$jobs") > "$out/generate.log" 2>&1; then
  tail -5 "$out/generate.log"
  give_up "vector generation failed"
fi

# SIMULATIONS
run_batch() {
  local name=$1
  local batch_seed=$2
  local dir=build/faults/$name
  timeout "$sim_timeout" build/faults/Vwz_tb +dir="$dir" +test="$name" +verilator+seed+"$batch_seed" \
    +verilator+rand+reset+2 +timing_log="$dir/timing.txt" > "$dir/run.log" 2>&1
  local status=$?
  if [[ $status -eq 124 ]]; then
    echo "ERROR simulation timed out after ${sim_timeout} s" >> "$dir/run.log"
  fi
  echo "$name exit $status"
}
export -f run_batch
xargs -P "$jobs" -L 1 bash -c 'run_batch "$@"' _ < "$out/batches.txt" > "$out/simulations.log"

# CHECK
(cd dv/model && python3 -m wz_model.faults check --out "$root/$out" --expect "$total")

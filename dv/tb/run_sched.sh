#!/usr/bin/env bash
# Usage: dv/tb/run_sched.sh   (SEED selects the seed, TOP_BUILD_ROOT the build folder)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

seed=${SEED:-1}
base=${TOP_BUILD_ROOT:-build}/top
cases=(sched_order sched_mixed sched_mixed_inorder sched_overload)
mkdir -p "$base/sched"

# RUNS
if ! dv/tb/run_top.sh --build; then
  echo "0 passed, ${#cases[@]} failed"
  exit 1
fi
printf '%s\n' "${cases[@]}" | xargs -P 2 -I{} bash -c \
  "dv/tb/run_top.sh {} $seed > $base/sched/{}.log 2>&1; tail -n 1 $base/sched/{}.log"

# FIGURES
passed=0
failed=0
declare -A state
for test in "${cases[@]}"; do
  if grep -q "^PASS $test seed $seed" "$base/sched/$test.log"; then
    passed=$((passed + 1))
    state[$test]=passed
  else
    failed=$((failed + 1))
    state[$test]=failed
  fi
done

run_log() {
  echo "$base/${1}_${seed}/run.log"
}

# A figure from a failed run is shown with that state beside it.
figure_line() {
  local test=$1 pattern=$2 line
  line=$(grep -h "$pattern" "$(run_log "$test")" 2>/dev/null | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "not measured (${state[$test]})"
  elif [[ "${state[$test]}" == passed ]]; then
    echo "$line"
  else
    echo "$line (run failed)"
  fi
}

checked=0
violations=0
order_runs=0
worst=-1
timed=0
for test in "${cases[@]}"; do
  line=$(grep -h '^sched order:' "$(run_log "$test")" 2>/dev/null | tail -n 1)
  if [[ -n "$line" ]]; then
    order_runs=$((order_runs + 1))
    checked=$((checked + $(sed -E 's/.* ([0-9]+) checked.*/\1/' <<< "$line")))
    violations=$((violations + $(sed -E 's/.* ([0-9]+) violations.*/\1/' <<< "$line")))
  fi
  line=$(grep -h '^sched preemption:' "$(run_log "$test")" 2>/dev/null | tail -n 1)
  if [[ -n "$line" ]]; then
    count=$(sed -E 's/^sched preemption: ([0-9]+) .*/\1/' <<< "$line")
    cycles=$(sed -E 's/^sched preemption: [0-9]+ undecoded blocks timed, worst (-?[0-9]+) cycles.*/\1/' <<< "$line")
    timed=$((timed + count))
    ((cycles > worst)) && worst=$cycles
  fi
done

echo "figures, seed $seed:"
if ((order_runs > 0)); then
  echo "  order: $checked requests checked, $violations violations ($order_runs of ${#cases[@]} runs)"
else
  echo "  order: not measured"
fi
echo "  mixed, deadline mode: $(figure_line sched_mixed '^sched misses:')"
echo "  mixed, in-order mode: $(figure_line sched_mixed_inorder '^sched misses:')"
echo "  overload: $(figure_line sched_overload '^sched misses:')"
if ((timed > 0)); then
  echo "  preemption: worst $worst cycles over $timed blocks, bound 64"
else
  echo "  preemption: not measured"
fi
echo "${passed} passed, ${failed} failed"
[[ $failed -eq 0 ]]

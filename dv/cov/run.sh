#!/usr/bin/env bash
# Usage: dv/cov/run.sh [--reuse]   (runs the top suite and the unit benches instrumented, then merges)
# --reuse merges the data of an earlier instrumented `make test` (WZ_COVERAGE=1) instead of running again.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=build/cov
reuse=0
[[ "${1:-}" == --reuse ]] && reuse=1
units=(seg jobq crc ingress rr harq engine out dlq enc rm sys_arb pol_cons pol_src pol_out ucq pol_dec uci)
passed=0
failed=0

tally() {
  if [[ "$1" -eq 0 ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAIL: $2"
  fi
}

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "$tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# INSTRUMENTED RUNS
run_tests() {
  rm -rf "$out"
  mkdir -p "$out"
  export WZ_COVERAGE=1
  dv/tb/run_suite.sh > "$out/top_suite.log" 2>&1
  echo "top suite: $(tail -n 1 "$out/top_suite.log")"

  # The benches run side by side, each with its own build folder.
  local pids=()
  for unit in "${units[@]}"; do
    BUILD_DIR=$root/$out/$unit "dv/unit/$unit/run.sh" > "$out/$unit.log" 2>&1 &
    pids+=($!)
  done
  for index in "${!units[@]}"; do
    wait "${pids[$index]}"
    echo "unit ${units[$index]}: $(tail -n 1 "$out/${units[$index]}.log")"
  done
}

if ((reuse)); then
  if [[ ! -d "$out" ]]; then
    echo "no instrumented test results in $out to reuse"
    echo "0 passed, 1 failed"
    exit 1
  fi
  rm -rf "$out/merged.dat" "$out/annotated"
else
  run_tests
fi

# COMPLETED RUNS
# A run counts when it wrote its coverage data. Test failures are shown
# here but gated by the test targets, not by coverage. A listed known failure
# stops at its first error and writes no data, so it is passed over when its
# log shows the listed first failing line (dv/tb/known_failures.py).
if ! known_runs=$(python3 dv/tb/known_failures.py runs); then
  tally 1 "$known_runs"
  known_runs=
fi
shopt -s nullglob
results=("$out"/top/suite/*.result)
shopt -u nullglob
for result_file in "${results[@]}"; do
  result=$(<"$result_file")
  entry=${result#* }
  name=$(echo "$entry" | awk '{print $1 "_" $2}')
  for plusarg in $(echo "$entry" | cut -d' ' -f3-); do
    name+=_$(echo "${plusarg#+}" | tr -c 'a-zA-Z0-9\n' '_')
  done
  [[ "$result" == fail* ]] && echo "note: top run $entry failed its checks"
  if [[ "$result" == fail* && -n "$known_runs" ]] && grep -qxF -- "$(tr -s ' ' <<< "$entry")" <<< "$known_runs"; then
    if check=$(python3 dv/tb/known_failures.py check "$entry" "${result_file%.result}.log"); then
      [[ -s "$out/top/$name/coverage.dat" ]] || echo "note: top run $entry is a listed known failure and wrote no coverage data"
      continue
    fi
    echo "$check" | sed 's/^FAIL: /note: /'
  fi
  [[ -s "$out/top/$name/coverage.dat" ]]
  tally $? "top run $entry wrote no coverage data"
done
if ((${#results[@]} == 0)); then
  tally 1 "top suite produced no runs"
fi

for unit in "${units[@]}"; do
  count=$(find "$out/$unit" -name '*.dat' -size +0 2> /dev/null | wc -l)
  grep -qE '^[0-9]+ passed, 0 failed$' <(tail -n 1 "$out/$unit.log") ||
    echo "note: unit $unit did not pass (see $out/$unit.log)"
  [[ $count -gt 0 ]]
  tally $? "unit $unit wrote no coverage data"
done

# MERGE AND REPORT
mapfile -t data < <(find "$out" -name '*.dat' -size +0 -not -path '*/obj*' | sort)
if [[ ${#data[@]} -eq 0 ]]; then
  tally 1 "no coverage data"
  echo "$passed passed, $failed failed"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}" > "$out/merge.log" 2>&1
tally $? "verilator_coverage merge"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log" 2>&1
tally $? "verilator_coverage annotate"

python3 dv/cov/summary.py --covers dv/cov/wz_cov_top.sv --summary "$out/summary.txt" \
  --uncovered "$out/uncovered.txt" "$out/merged.dat" > "$out/report.log" 2>&1
status=$?
grep -v '^RESULT' "$out/report.log"
result=$(grep '^RESULT' "$out/report.log")
if [[ $status -ne 0 || -z "$result" ]]; then
  tally 1 "summary failed (see $out/report.log)"
else
  passed=$((passed + $(echo "$result" | awk '{print $2}')))
  failed=$((failed + $(echo "$result" | awk '{print $3}')))
fi

echo "summary in $out/summary.txt"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

#!/usr/bin/env bash
# Runs every unit testbench and sums their results.
set -u
cd "$(dirname "$0")/.."
units=(seg jobq crc ingress rr harq engine out dlq enc rm sys_arb dl_bfm)
passed=0
failed=0
# WZ_COVERAGE=1 runs instrumented builds where dv/cov/run.sh --reuse finds them.
base=build
if [[ -n "${WZ_COVERAGE:-}" ]]; then
  base=build/cov
fi
for unit in "${units[@]}"; do
  script="dv/unit/${unit}/run.sh"
  log="${base}/${unit}.log"
  mkdir -p "${base}/${unit}"
  if [[ ! -x "$script" ]]; then
    echo "unit ${unit}: run script missing"
    failed=$((failed + 1))
    continue
  fi
  if BUILD_DIR="$PWD/${base}/${unit}" "$script" > "$log" 2>&1; then
    status=ok
  else
    status=fail
  fi
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "unit ${unit}: no result line (see ${log})"
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$line" | awk '{print $1}')
  f=$(echo "$line" | awk '{print $3}')
  if [[ "$status" == fail && "$f" == 0 ]]; then
    f=1
  fi
  echo "unit ${unit}: ${p} passed, ${f} failed"
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "${passed} passed, ${failed} failed"
[[ "$failed" == 0 ]]

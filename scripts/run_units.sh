#!/usr/bin/env bash
# Runs every unit testbench and sums their results.
set -u
cd "$(dirname "$0")/.."
units=(seg jobq crc ingress rr harq engine out dlq enc rm sys_arb dl_bfm uci_bfm pol_cons pol_src pol_out ucq pol_dec uci)
# Each bench builds with up to two compile jobs, so half the cores run benches.
jobs=${UNIT_JOBS:-$(((${JOBS:-$(nproc)} + 1) / 2))}
# WZ_COVERAGE=1 runs instrumented builds where dv/cov/run.sh --reuse finds them.
base=build
if [[ -n "${WZ_COVERAGE:-}" ]]; then
  base=build/cov
fi
export base

# RUNS
run_unit() {
  local unit=$1
  local script="dv/unit/${unit}/run.sh"
  local log="${base}/${unit}.log"
  mkdir -p "${base}/${unit}"
  rm -f "${base}/${unit}.status"
  if [[ ! -x "$script" ]]; then
    echo "run script missing" > "$log"
    echo fail > "${base}/${unit}.status"
    return
  fi
  if BUILD_DIR="$PWD/${base}/${unit}" "$script" > "$log" 2>&1; then
    echo ok > "${base}/${unit}.status"
  else
    echo fail > "${base}/${unit}.status"
  fi
}
export -f run_unit
# The longest benches start first, so that none of them starts last.
long=(pol_dec engine uci ucq pol_src)
order=()
for unit in "${long[@]}" "${units[@]}"; do
  [[ " ${units[*]} " == *" $unit "* && " ${order[*]} " != *" $unit "* ]] && order+=("$unit")
done
printf '%s\n' "${order[@]}" | xargs -P "$jobs" -I{} bash -c 'run_unit "$@"' _ {}

# SUMMARY
passed=0
failed=0
for unit in "${units[@]}"; do
  log="${base}/${unit}.log"
  status=$(cat "${base}/${unit}.status" 2>/dev/null)
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "unit ${unit}: no result line (see ${log})"
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$line" | awk '{print $1}')
  f=$(echo "$line" | awk '{print $3}')
  if [[ "$status" != ok && "$f" == 0 ]]; then
    f=1
  fi
  echo "unit ${unit}: ${p} passed, ${f} failed"
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "${passed} passed, ${failed} failed"
[[ "$failed" == 0 ]]

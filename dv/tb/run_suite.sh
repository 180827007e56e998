#!/usr/bin/env bash
# Usage: dv/tb/run_suite.sh [--build] [list file]   (SEED selects the seed of the generator tests)
# --build makes the builds of the suite's runs and runs nothing.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build_only=0
if [[ "${1:-}" == --build ]]; then
  build_only=1
  shift
fi
list=${1:-dv/tests/cases/top_suite.txt}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
logs=${TOP_BUILD_ROOT:-build}/top/suite
if [[ -n "${WZ_COVERAGE:-}" ]]; then
  logs=${TOP_BUILD_ROOT:-build}/cov/top/suite
fi
export logs
mkdir -p "$logs"
((build_only)) || rm -f "$logs"/*.result

# RUN LIST
if ! tests=$(cd dv/model && python3 -m wz_model.gen_top --list); then
  echo "cannot list the generator tests"
  echo "0 passed, 1 failed"
  exit 1
fi
runs=()
for test in $tests; do
  runs+=("$test $seed")
done
if [[ ! -f "$list" ]]; then
  echo "run list $list missing"
  echo "0 passed, 1 failed"
  exit 1
fi
while read -r line; do
  [[ -z "$line" || "$line" == \#* ]] && continue
  if ! printf '%s\n' "${runs[@]}" | grep -qxF -- "$line"; then
    runs+=("$line")
  fi
done < "$list"

# BUILDS
# Runs with +engines=1 use a second build with a one-engine design. The two
# builds are made side by side.
builds=("")
if printf '%s\n' "${runs[@]}" | grep -q -- '+engines=1'; then
  builds+=(+engines=1)
fi
build_pids=()
for variant in "${builds[@]}"; do
  # shellcheck disable=SC2086
  dv/tb/run_top.sh --build $variant &
  build_pids+=($!)
done
build_status=0
for pid in "${build_pids[@]}"; do
  wait "$pid" || build_status=1
done
if ((build_status)); then
  echo "0 passed, ${#runs[@]} failed"
  exit 1
fi
((build_only)) && exit 0

# RUNS
run_one() {
  local number=${1%% *}
  local entry=${1#* }
  local name
  name=${number}_$(echo "$entry" | tr ' +=' '__-')
  # shellcheck disable=SC2086
  if dv/tb/run_top.sh $entry > "$logs/${name}.log" 2>&1; then
    echo "pass $entry" > "$logs/${name}.result"
  else
    echo "fail $entry" > "$logs/${name}.result"
  fi
  tail -n 1 "$logs/${name}.log"
}
export -f run_one
for index in "${!runs[@]}"; do
  echo "$index ${runs[$index]}"
done | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# SUMMARY
# A run named in the known-failures list passes the suite only when its log
# shows the listed first failing line (dv/tb/known_failures.py). One that
# passes is reported so the list can be shortened.
known=dv/tests/cases/known_failures.txt
passed=0
failed=0
expected=0
if ! known_runs=$(python3 dv/tb/known_failures.py --list "$known" runs); then
  echo "$known_runs"
  known_runs=
  failed=1
fi
for index in "${!runs[@]}"; do
  entry=${runs[$index]}
  name=${index}_$(echo "$entry" | tr ' +=' '__-')
  result=$(cut -d' ' -f1 "$logs/${name}.result" 2>/dev/null)
  listed=0
  if [[ -n "$known_runs" ]] && grep -qxF -- "$(tr -s ' ' <<< "$entry")" <<< "$known_runs"; then
    listed=1
  fi
  if [[ "$result" == pass ]]; then
    passed=$((passed + 1))
    ((listed)) && echo "known failure now passes: $entry"
  elif ((listed)); then
    if python3 dv/tb/known_failures.py --list "$known" check "$entry" "$logs/${name}.log"; then
      expected=$((expected + 1))
    else
      failed=$((failed + 1))
    fi
  else
    failed=$((failed + 1))
  fi
done
while read -r entry; do
  [[ -n "$entry" ]] || continue
  printf '%s\n' "${runs[@]}" | tr -s ' ' | grep -qxF -- "$entry" || echo "note: known failure $entry is not in this run list"
done <<< "$known_runs"
echo "${expected} known failures, each on its listed line (${known})"
echo "${passed} passed, ${failed} failed"
[[ $failed -eq 0 ]]

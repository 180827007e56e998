#!/usr/bin/env bash
# Usage: dv/tb/run_suite.sh [list file]   (SEED selects the seed of the generator tests)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

list=${1:-dv/tests/cases/top_suite.txt}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
logs=build/top/suite
mkdir -p "$logs"
rm -f "$logs"/*.result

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

if ! dv/tb/run_top.sh --build; then
  echo "0 passed, ${#runs[@]} failed"
  exit 1
fi

# RUNS
run_one() {
  local number=${1%% *}
  local entry=${1#* }
  local name
  name=${number}_$(echo "$entry" | tr ' +=' '__-')
  # shellcheck disable=SC2086
  if dv/tb/run_top.sh $entry > "build/top/suite/${name}.log" 2>&1; then
    echo "pass $entry" > "build/top/suite/${name}.result"
  else
    echo "fail $entry" > "build/top/suite/${name}.result"
  fi
  tail -n 1 "build/top/suite/${name}.log"
}
export -f run_one
for index in "${!runs[@]}"; do
  echo "$index ${runs[$index]}"
done | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# SUMMARY
passed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^pass')
failed=$((${#runs[@]} - passed))
echo "${passed} passed, ${failed} failed"
[[ $failed -eq 0 ]]

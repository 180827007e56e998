#!/usr/bin/env bash
# Builds and runs the wz_harq unit testbench.
set -u
cd "$(dirname "$0")/../../.."
out=${BUILD_DIR:-build/harq}
mkdir -p "$out"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh
# The known failures below come off the count after the tally, so the bench
# never stops at its first failure.
unset WZ_FIRST_FAILURE

if ! python3 dv/unit/harq/gen_cases.py "$out/cases.txt" "${SEED:-1}" > "$out/gen.log" 2>&1; then
  cat "$out/gen.log"
  count 1 "case generation (see $out/gen.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

if ! verilator --binary --assert --timing -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
  -j "${JOBS:-3}" -Mdir "$out/obj" --top-module tb_harq \
  -f rtl/common/common.f -f rtl/harq/harq.f dv/unit/harq/tb_harq.sv \
  > "$out/build.log" 2>&1; then
  tail -n 30 "$out/build.log"
  count 1 "bench build (see $out/build.log)"
  echo "$passed passed, $failed failed"
  exit 1
fi

timeout 600 "$out/obj/Vtb_harq" "$random_start" +verilator+seed+1 +cases="$out/cases.txt" \
  ${WZ_COVERAGE:+"+verilator+coverage+file+$out/coverage.dat"} > "$out/sim.log" 2>&1
status=$?
cat "$out/sim.log"
# A log without a result stops here, before the known failures below could
# take a case's FAIL line off a run that gave no result.
if ! grep -qE '^[0-9]+ passed, [0-9]+ failed$' "$out/sim.log"; then
  count 1 "simulation ended without a result (exit ${status})"
  echo "$passed passed, $failed failed"
  exit 1
fi
tally_log "$out/sim.log" "simulation" "$status"

# KNOWN FAILURES
# Listed cases still run and are reported, but do not fail the bench. One that
# passes is reported so the list can be shortened. This part is the bench's
# own: it takes the listed failures off the failed count after tally_log.
known=dv/unit/harq/known_failures.txt
expected=0
if [[ -f "$known" ]]; then
  for name in $(grep -v '^#' "$known" | cut -d'|' -f1); do
    if grep -qE "^\[[0-9]+\] ${name}: FAIL" "$out/sim.log"; then
      expected=$((expected + 1))
      echo "known failure: ${name}"
    elif grep -q "^${name}: PASS" "$out/sim.log"; then
      echo "known failure now passes: ${name}"
    fi
  done
fi
echo "${expected} known failures (${known})"
if [[ $failed -ge $expected ]]; then
  failed=$((failed - expected))
fi
echo "$passed passed, $failed failed"
[[ "$failed" == 0 ]]

#!/usr/bin/env bash
# Builds the wz_ingress testbench, generates the cases and runs each of them.
set -u
root="$(cd "$(dirname "$0")/../../.." && pwd)"
out="${BUILD_DIR:-${root}/build/ingress}"
cases="${out}/cases"
seed="${SEED:-1}"
mkdir -p "${out}"
cd "${root}"

# shellcheck source=dv/unit/bench_lib.sh
source dv/unit/bench_lib.sh

if ! python3 dv/unit/ingress/gen_cases.py "${cases}" --seed "${seed}"; then
  count 1 "case generation"
  echo "${passed} passed, ${failed} failed"
  exit 1
fi

sources=(rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv)
while read -r file; do
  [[ -n "${file}" ]] && sources+=("${file}")
done < rtl/ingress/ingress.f
sources+=(dv/unit/ingress/tb_ingress.sv)

if ! verilator --binary --assert --timing -j 2 -Wno-fatal "${elaboration_errors[@]}" -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
  --top-module tb_ingress -Mdir "${out}/obj" -o tb_ingress "${sources[@]}" \
  > "${out}/build.log" 2>&1; then
  count 1 "bench build (see ${out}/build.log)"
  echo "${passed} passed, ${failed} failed"
  exit 1
fi

# Each case is a run of its own that ends with "CASE name PASS" instead of an
# "N passed, M failed" line, so a case counts as one check, not by tally_log.
while read -r name; do
  [[ -z "${name}" ]] && continue
  log="${out}/${name}.log"
  timeout 600 "${out}/obj/tb_ingress" "$random_start" +verilator+seed+1 +case="${name}" +dir="${cases}" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+${out}/${name}.dat"} > "${log}" 2>&1
  status=$?
  timeout_check "${status}" "${name}"
  if [[ ${status} -eq 0 ]] && grep -q "^CASE ${name} PASS" "${log}"; then
    echo "PASS ${name}"
    count 0
  else
    count 1 "${name} (see ${log})"
  fi
done < "${cases}/cases.txt"

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]

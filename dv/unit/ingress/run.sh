#!/usr/bin/env bash
# Builds the wz_ingress testbench, generates the cases and runs each of them.
set -u
root="$(cd "$(dirname "$0")/../../.." && pwd)"
out="${BUILD_DIR:-${root}/build/ingress}"
cases="${out}/cases"
seed="${SEED:-1}"
mkdir -p "${out}"
cd "${root}"

fail_all() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

python3 dv/unit/ingress/gen_cases.py "${cases}" --seed "${seed}" || fail_all "case generation failed"

sources=(rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv)
while read -r file; do
  [[ -n "${file}" ]] && sources+=("${file}")
done < rtl/ingress/ingress.f
sources+=(dv/unit/ingress/tb_ingress.sv)

verilator --binary --assert --timing -j 2 -Wno-fatal -Wno-lint -Wno-style ${WZ_COVERAGE:+--coverage-line --coverage-user} \
  --top-module tb_ingress -Mdir "${out}/obj" -o tb_ingress "${sources[@]}" \
  > "${out}/build.log" 2>&1 || fail_all "build failed (see ${out}/build.log)"

passed=0
failed=0
while read -r name; do
  [[ -z "${name}" ]] && continue
  log="${out}/${name}.log"
  timeout 600 "${out}/obj/tb_ingress" +case="${name}" +dir="${cases}" \
    ${WZ_COVERAGE:+"+verilator+coverage+file+${out}/${name}.dat"} > "${log}" 2>&1
  status=$?
  if [[ ${status} -eq 0 ]] && grep -q "^CASE ${name} PASS" "${log}"; then
    echo "PASS ${name}"
    passed=$((passed + 1))
  else
    echo "FAIL ${name} (see ${log})"
    failed=$((failed + 1))
  fi
done < "${cases}/cases.txt"

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]

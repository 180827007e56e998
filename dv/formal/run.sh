#!/usr/bin/env bash
# Runs every SymbiYosys proof, then the harnesses in a random Verilator run.
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
out="${root}/build/formal"
mkdir -p "${out}"

proofs=(fifo/fifo bitpack/bitpack seg_div/seg_div dispatch/dispatch dispatch/dispatch_cover dispatch/dispatch_one hmask/hmask sys_arb/sys_arb sys_arb/sys_arb_full pol_sel/pol_sel:600 pol_sel/pol_count:60 pol_sel/pol_sel_rank pol_ptr/pol_ptr pol_ptr/pol_ptr_walk
  jobq_sched/jobq_sched:300 jobq_sched/jobq_sched_cover:120 jobq_sched/jobq_flow:300 jobq_sched/jobq_flow_cover:300)
passed=0
failed=0

# PROOFS
# The proofs run side by side, FORMAL_JOBS at a time, and report in list order.
# An entry may carry its own time limit in seconds after a colon.
run_proof() {
  local entry=${1%:*}
  local limit=${FORMAL_TIMEOUT:-1800}
  [[ "$1" == *:* ]] && limit=${1##*:}
  local dir="dv/formal/${entry%/*}"
  local proof="${entry#*/}"
  local work="${out}/${proof}"
  rm -rf "${work}"
  (cd "${dir}" && timeout "${limit}" sby -f -d "${work}" "${proof}.sby") \
    > "${out}/${proof}.log" 2>&1
}
formal_jobs=${FORMAL_JOBS:-$(( $(nproc) > 1 ? $(nproc) / 2 : 1 ))}
if command -v sby > /dev/null; then
  running=0
  for entry in "${proofs[@]}"; do
    if ((running >= formal_jobs)); then
      wait -n
      running=$((running - 1))
    fi
    run_proof "${entry}" &
    running=$((running + 1))
  done
  wait
fi
for entry in "${proofs[@]}"; do
  proof="${entry%:*}"
  proof="${proof#*/}"
  work="${out}/${proof}"
  if ! command -v sby > /dev/null; then
    echo "FAIL ${proof}: sby not found"
    failed=$((failed + 1))
    continue
  fi
  status=$(cat "${work}/status" 2>/dev/null | awk '{print $1}')
  if [[ "${status}" == PASS ]]; then
    echo "PASS ${proof}"
    passed=$((passed + 1))
  else
    echo "FAIL ${proof}: ${status:-no status} (see ${out}/${proof}.log)"
    failed=$((failed + 1))
  fi
done

# SIMULATION
sim="${out}/sim"
rm -rf "${sim}"
mkdir -p "${sim}"
if verilator --binary --assert --timing -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style \
  --top-module wz_formal_tb -Mdir "${sim}/obj" -o wz_formal_tb -Idv/formal/pol_sel \
  rtl/common/wz_pkg.sv rtl/common/wz_fifo.sv rtl/common/wz_ram_1r1w.sv \
  rtl/crc/wz_bitpack.sv rtl/seg/wz_seg_div.sv rtl/dispatch/wz_sb_buf.sv \
  rtl/dispatch/wz_dispatch.sv rtl/jobq/wz_jobq_hmask.sv rtl/uci/wz_uci_pkg.sv \
  rtl/uci/wz_pol_dec_pkg.sv rtl/uci/wz_pol_sel.sv rtl/uci/wz_pol_ptr.sv rtl/uci/wz_pol_ctl.sv \
  dv/formal/pol_sel/wz_formal_pol_count.sv dv/formal/pol_sel/wz_formal_pol_sel.sv \
  dv/formal/pol_ptr/wz_formal_pol_ptr.sv \
  dv/formal/fifo/wz_formal_fifo.sv \
  dv/formal/bitpack/wz_formal_bitpack.sv dv/formal/seg_div/wz_formal_seg_div.sv \
  dv/formal/dispatch/wz_formal_dispatch.sv dv/formal/hmask/wz_formal_hmask.sv \
  dv/formal/wz_formal_tb.sv \
  > "${sim}/build.log" 2>&1; then
  for seed in ${FORMAL_SEEDS:-1 2 3}; do
    log="${sim}/seed_${seed}.log"
    if timeout 300 "${sim}/obj/wz_formal_tb" "+verilator+seed+${seed}" \
      "+verilator+rand+reset+2" > "${log}" 2>&1 &&
      grep -q '^wz_formal_tb: done' "${log}"; then
      echo "PASS sim seed ${seed}"
      passed=$((passed + 1))
    else
      echo "FAIL sim seed ${seed} (see ${log})"
      failed=$((failed + 1))
    fi
  done
else
  echo "FAIL sim: build failed (see ${sim}/build.log)"
  failed=$((failed + 1))
fi

echo "${passed} passed, ${failed} failed"
[[ "${failed}" == 0 ]]

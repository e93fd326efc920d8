#!/usr/bin/env bash
# Builds the RAS register bank testbench with Verilator and runs it on three seeds
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_C}/ras_regs}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"
cycles="${LTH_CYCLES:-40000}"

mkdir -p "${build}"

verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_ras_regs \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/ras/lth_ras_pkg.sv" \
  "${root}/rtl/ras/lth_ras_regs.sv" \
  "${root}/rtl/ras/lth_ras_regs_checker.sv" \
  "${here}/tb_lth_ras_regs.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_ras_regs" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+seed=${seed}" "+cycles=${cycles}" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    echo "PASS: ras_regs seed ${seed}"
  else
    tail -n 30 "${log}"
    echo "FAIL: ras_regs seed ${seed}"
    status=1
  fi
done
exit "${status}"

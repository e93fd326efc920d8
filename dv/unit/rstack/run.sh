#!/usr/bin/env bash
# Builds the return-stack unit testbench with Verilator and runs it on three seeds
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_C}/rstack}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"
cycles="${LTH_CYCLES:-200000}"

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }

sources=("${root}/rtl/pkg/lth_pkg.sv" "${root}/rtl/lib/lth_sram_1p.sv"
  "${root}/rtl/lib/lth_regfile_1r1w.sv" "${root}/rtl/pred/lth_rstack.sv")
[ -e "${root}/rtl/pred/lth_rstack.sv" ] || { echo "FAIL: rtl/pred/lth_rstack.sv not found"; exit 3; }

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_rstack \
  "${sources[@]}" \
  "${here}/lth_rstack_ref_pkg.sv" \
  "${here}/tb_lth_rstack.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_rstack" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+seed=${seed}" "+cycles=${cycles}" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    echo "PASS: return stack seed ${seed}"
  else
    tail -n 30 "${log}"
    echo "FAIL: return stack seed ${seed}"
    status=1
  fi
done
exit "${status}"

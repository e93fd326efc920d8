#!/usr/bin/env bash
# Builds the BTB unit testbench with Verilator and runs it on three seeds
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_C}/btb}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"
cycles="${LTH_CYCLES:-150000}"

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }

# Unit sources: packages first, bound checkers last
sources=("${root}/rtl/pkg/lth_pkg.sv" "${root}/rtl/lib/lth_sram_1p.sv"
  "${root}/rtl/lib/lth_regfile_1r1w.sv")
for file in "${root}"/rtl/btb/*_pkg.sv; do
  [ -e "${file}" ] && sources+=("${file}")
done
for file in "${root}"/rtl/btb/*.sv; do
  case "${file}" in *_pkg.sv | *_checker.sv) ;; *) sources+=("${file}") ;; esac
done
for file in "${root}"/rtl/btb/*_checker.sv; do
  [ -e "${file}" ] && sources+=("${file}")
done
[ -e "${root}/rtl/btb/lth_btb.sv" ] || { echo "FAIL: rtl/btb/lth_btb.sv not found"; exit 3; }

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_btb \
  "${sources[@]}" \
  "${here}/lth_btb_ref_pkg.sv" \
  "${here}/tb_lth_btb.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_btb" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+seed=${seed}" "+cycles=${cycles}" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    echo "PASS: btb seed ${seed}"
  else
    tail -n 30 "${log}"
    echo "FAIL: btb seed ${seed}"
    status=1
  fi
done
exit "${status}"

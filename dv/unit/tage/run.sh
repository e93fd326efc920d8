#!/usr/bin/env bash
# Builds the TAGE and indirect predictor unit testbench with Verilator and runs it on three seeds
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_C}/tage}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"
cycles="${LTH_CYCLES:-150000}"

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }

# Unit sources: packages first, bound checkers last
sources=("${root}/rtl/pkg/lth_pkg.sv" "${root}/rtl/lib/lth_sram_1p.sv"
  "${root}/rtl/lib/lth_regfile_1r1w.sv")
for file in "${root}"/rtl/tage/*_pkg.sv; do
  [ -e "${file}" ] && sources+=("${file}")
done
for file in "${root}"/rtl/tage/*.sv; do
  case "${file}" in *_pkg.sv | *_checker.sv) ;; *) sources+=("${file}") ;; esac
done
for file in "${root}"/rtl/tage/*_checker.sv; do
  [ -e "${file}" ] && sources+=("${file}")
done
[ -e "${root}/rtl/tage/lth_tage.sv" ] || { echo "FAIL: rtl/tage/lth_tage.sv not found"; exit 3; }

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_tage \
  "${sources[@]}" \
  "${here}/lth_tage_ref_pkg.sv" \
  "${here}/tb_lth_tage.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_tage" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+seed=${seed}" "+cycles=${cycles}" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    echo "PASS: tage and ittage seed ${seed}"
  else
    tail -n 30 "${log}"
    echo "FAIL: tage and ittage seed ${seed}"
    status=1
  fi
done
exit "${status}"

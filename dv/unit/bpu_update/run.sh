#!/usr/bin/env bash
# Builds the predictor update queue testbench with Verilator and runs it on three seeds
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_C}/bpu_update}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_bpu_update \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/tage/lth_tage_pkg.sv" \
  "${root}/rtl/pred/lth_bpu_pkg.sv" \
  "${root}/rtl/lib/lth_regfile_1r1w.sv" \
  "${root}/rtl/ftq/lth_ftq_meta_store.sv" \
  "${root}/rtl/pred/lth_bpu_update.sv" \
  "${root}/rtl/pred/lth_bpu_checker.sv" \
  "${here}/tb_lth_bpu_update.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_bpu_update" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    grep -E '^(fill|total|keep|PASS)' "${log}"
    echo "PASS: bpu_update seed ${seed}"
  else
    tail -n 30 "${log}"
    echo "FAIL: bpu_update seed ${seed}"
    status=1
  fi
done
exit "${status}"

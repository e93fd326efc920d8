#!/usr/bin/env bash
# Builds the repair-rule testbench of the predictor top with Verilator and runs it
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_C}/bpu_repair}"

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_bpu_repair \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/pred/lth_bpu_pkg.sv" \
  "${root}/rtl/pred/lth_bpu_repair.sv" \
  "${here}/tb_lth_bpu_repair.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

log="${build}/run.log"
if "${build}/Vtb_lth_bpu_repair" +verilator+rand+reset+2 +verilator+seed+1 >"${log}" 2>&1 &&
  grep -q '^PASS' "${log}"; then
  grep '^PASS' "${log}"
else
  tail -n 30 "${log}"
  echo "FAIL: bpu_repair"
  exit 1
fi

#!/usr/bin/env bash
# Directed cases of the micro-op queue's requests to recovery control
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_R}/recovery}"

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_recovery_queue \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/recovery/lth_recovery.sv" \
  "${root}/rtl/recovery/lth_recovery_checker.sv" \
  "${here}/tb_lth_recovery_queue.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

log="${build}/run.log"
if "${build}/Vtb_lth_recovery_queue" +verilator+rand+reset+2 "+verilator+seed+1" >"${log}" 2>&1 &&
  grep -q '^PASS' "${log}"; then
  grep '^PASS' "${log}"
else
  tail -n 30 "${log}"
  echo "FAIL: recovery queue requests"
  exit 1
fi

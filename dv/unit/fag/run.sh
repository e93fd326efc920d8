#!/usr/bin/env bash
# Builds the fetch address generation testbench with Verilator and runs it on three seeds,
# then the directed cases
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_C}/fag}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_fag \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/fag/lth_fag.sv" \
  "${root}/rtl/fag/lth_fag_checker.sv" \
  "${here}/tb_lth_fag.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_fag" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+seed=${seed}" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    echo "PASS: fag seed ${seed}"
  else
    tail -n 30 "${log}"
    echo "FAIL: fag seed ${seed}"
    status=1
  fi
done
# Directed cases at the top of the legal range
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}/top" --top-module tb_lth_fag_top \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/fag/lth_fag.sv" \
  "${root}/rtl/fag/lth_fag_checker.sv" \
  "${here}/tb_lth_fag_top.sv" >"${build}/build_top.log" 2>&1 || {
  cat "${build}/build_top.log"
  echo "FAIL: build of the top cases"
  exit 3
}
log="${build}/top.log"
if "${build}/top/Vtb_lth_fag_top" +verilator+rand+reset+2 >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
  echo "PASS: fag top cases"
else
  tail -n 30 "${log}"
  echo "FAIL: fag top cases"
  status=1
fi
exit "${status}"

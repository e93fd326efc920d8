#!/usr/bin/env bash
# Builds the fetch address generation testbench with Verilator and runs it on three seeds,
# each with and without a micro-BTB tag flip, then the directed cases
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
  for flip in 0 1; do
    log="${build}/seed_${seed}_flip_${flip}.log"
    name="seed ${seed}"
    [ "${flip}" = 1 ] && name="${name} tag flip"
    if "${build}/Vtb_lth_fag" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
      "+seed=${seed}" "+tag_flip=${flip}" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
      echo "PASS: fag ${name}"
    else
      tail -n 30 "${log}"
      echo "FAIL: fag ${name}"
      status=1
    fi
  done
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

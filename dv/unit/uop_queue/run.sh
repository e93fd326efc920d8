#!/usr/bin/env bash
# Builds the micro-op queue unit testbench with Verilator and runs it on three seeds,
# then the directed lane cases
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_C}/uop_queue}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"
cycles="${LTH_CYCLES:-100000}"

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_uop_queue \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/lib/lth_regfile_1r1w.sv" \
  "${root}/rtl/uop_queue/lth_uop_queue_lane.sv" \
  "${root}/rtl/uop_queue/lth_uop_queue_order.sv" \
  "${root}/rtl/uop_queue/lth_uop_queue_write.sv" \
  "${root}/rtl/uop_queue/lth_uop_queue_restart.sv" \
  "${root}/rtl/uop_queue/lth_uop_queue.sv" \
  "${root}/rtl/uop_queue/lth_uop_queue_checker.sv" \
  "${here}/tb_lth_uop_queue.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_uop_queue" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+seed=${seed}" "+cycles=${cycles}" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    echo "PASS: uop_queue seed ${seed}"
  else
    tail -n 30 "${log}"
    echo "FAIL: uop_queue seed ${seed}"
    status=1
  fi
done
# Directed PC cases of one lane
verilator --binary --timing --assert -Wall -Wno-fatal \
  --build-jobs "${JOBS:-2}" -Mdir "${build}/lane" --top-module tb_lth_uop_queue_lane \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/uop_queue/lth_uop_queue_lane.sv" \
  "${here}/tb_lth_uop_queue_lane.sv" >"${build}/build_lane.log" 2>&1 || {
  cat "${build}/build_lane.log"
  echo "FAIL: build of the lane cases"
  exit 3
}
log="${build}/lane.log"
if "${build}/lane/Vtb_lth_uop_queue_lane" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
  echo "PASS: uop_queue lane cases"
else
  tail -n 30 "${log}"
  echo "FAIL: uop_queue lane cases"
  status=1
fi
exit "${status}"

#!/usr/bin/env bash
# Builds the I-cache unit testbench with Verilator and runs it on three seeds
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-/tmp/lth_B/icache}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"
cycles="${LTH_CYCLES:-100000}"

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }
mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_icache \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/lib/lth_sram_1p.sv" \
  "${root}/rtl/icache/lth_icache_pkg.sv" \
  "${root}/rtl/icache/lth_icache_fetch_queue.sv" \
  "${root}/rtl/icache/lth_icache_arrays.sv" \
  "${root}/rtl/icache/lth_icache_lookup.sv" \
  "${root}/rtl/icache/lth_icache_mshr.sv" \
  "${root}/rtl/icache/lth_icache_inv_probe.sv" \
  "${root}/rtl/icache/lth_icache_prefetch.sv" \
  "${root}/rtl/icache/lth_icache_parity.sv" \
  "${root}/rtl/icache/lth_icache.sv" \
  "${root}/rtl/icache/lth_icache_checker.sv" \
  "${here}/tb_lth_icache.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_icache" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+seed=${seed}" "+cycles=${cycles}" >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    echo "PASS: icache seed ${seed}"
  else
    tail -n 30 "${log}"
    echo "FAIL: icache seed ${seed}"
    status=1
  fi
done
exit "${status}"

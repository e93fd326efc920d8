#!/usr/bin/env bash
# Builds the micro-op cache unit testbench with Verilator and runs it on three seeds
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${root}/build/unit/uop_cache}"
seeds="${SEEDS:-${LTH_SEEDS:-1 2 3}}"
cycles="${LTH_CYCLES:-30000}"
# Extra plusargs, for example +avoid=1 to leave out the stimulus of a known failure
extra="${LTH_PLUSARGS:-}"

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }
units=()
for file in "${root}"/rtl/uop_cache/lth_uop_cache*.sv; do
  case "${file}" in
    *_pkg.sv) ;;
    *) units+=("${file}") ;;
  esac
done

mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${JOBS:-2}" -Mdir "${build}" --top-module tb_lth_uop_cache \
  "${root}/rtl/pkg/lth_pkg.sv" \
  "${root}/rtl/predecode/lth_predecode_pkg.sv" \
  "${root}/rtl/uop_cache/lth_uop_cache_pkg.sv" \
  "${root}/rtl/lib/lth_sram_1p.sv" \
  "${root}/rtl/lib/lth_regfile_1r1w.sv" \
  "${units[@]}" \
  "${root}/dv/model/lth_ref_model_pkg.sv" \
  "${here}/lth_uop_cache_ref_pkg.sv" \
  "${here}/tb_lth_uop_cache_probe.sv" \
  "${here}/tb_lth_uop_cache.sv" >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "FAIL: build"
  exit 3
}

status=0
for seed in ${seeds}; do
  log="${build}/seed_${seed}.log"
  if "${build}/Vtb_lth_uop_cache" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+seed=${seed}" "+cycles=${cycles}" ${extra} >"${log}" 2>&1 && grep -q '^PASS' "${log}"; then
    echo "PASS: uop_cache seed ${seed}"
  else
    tail -n 40 "${log}"
    echo "FAIL: uop_cache seed ${seed}"
    status=1
  fi
done
exit "${status}"

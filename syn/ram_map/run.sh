#!/usr/bin/env bash
# Checks the RAM wrappers' macro build against their flop build in Verilator.
# The macro models are written here from the bit widths in the platform
# Liberty files, and the flop build is a renamed copy of each wrapper with the
# macro define switched off.
set -u -o pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../.." && pwd)"
build="${BUILD_DIR:-/tmp/lth_S/ram_map}"
seeds=(${SEEDS:-1 2 3})
jobs="${JOBS:-2}"

fail() {
  echo "ram_map: FAIL: $*"
  exit 1
}

for tool in verilator python3; do
  command -v "${tool}" >/dev/null || fail "${tool} not found"
done
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME not set"
libs=("${FLOW_HOME}"/platforms/asap7/lib/NLDM/fake*.lib)
[ -f "${libs[0]}" ] || fail "no macro Liberty files under ${FLOW_HOME}"
mkdir -p "${build}"

# Macro models: a read returns the addressed word the next cycle, and any other
# cycle leaves random data on the output, which is what the hold logic must hide
python3 "${here}/macro_models.py" "${build}/macro_models.sv" "${libs[@]}" || fail "macro models"

# Flop builds under other names
for wrapper in sram_1p regfile_1r1w; do
  sed -e "s/^module lth_${wrapper}/module lth_ref_${wrapper}/" \
    -e 's/`ifdef LTH_RAM_MACROS/`ifdef LTH_RAM_MACROS_NEVER/' \
    "${root}/rtl/lib/lth_${wrapper}.sv" >"${build}/lth_ref_${wrapper}.sv"
  grep -q "^module lth_ref_${wrapper}" "${build}/lth_ref_${wrapper}.sv" || fail "no flop build of ${wrapper}"
done

verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -DSYNTHESIS -DLTH_RAM_MACROS \
  --build-jobs "${jobs}" -j "${jobs}" --top-module tb_lth_ram_map -Mdir "${build}/obj" \
  "${build}/macro_models.sv" "${build}/lth_ref_sram_1p.sv" "${build}/lth_ref_regfile_1r1w.sv" \
  "${root}/rtl/lib/lth_sram_1p.sv" "${root}/rtl/lib/lth_regfile_1r1w.sv" \
  "${here}/tb_lth_ram_map_sram.sv" "${here}/tb_lth_ram_map_regfile.sv" "${here}/tb_lth_ram_map.sv" \
  >"${build}/build.log" 2>&1 || {
  tail -20 "${build}/build.log"
  fail "build"
}

passed=0
failed=0
for seed in "${seeds[@]}"; do
  log="${build}/seed_${seed}.log"
  timeout 600 "${build}/obj/Vtb_lth_ram_map" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    >"${log}" 2>&1
  # Nine shapes are over the flop limit and two stay in flops
  shapes=$(grep "^MACRO " "${log}" | sed 's/.*\.\(u_[a-z0-9_]*\)\.u_macro_build.*/\1/' | sort -u | wc -l)
  if grep -q "^PASS$" "${log}" && [ "${shapes}" -eq 9 ] &&
    ! grep -q "u_sram_32x61.u_macro_build\|u_regfile_32x47.u_macro_build" "${log}"; then
    passed=$((passed + 1))
    echo "ok: seed ${seed}: $(grep "reads compared" "${log}")"
  else
    failed=$((failed + 1))
    echo "FAILED: seed ${seed} (${shapes} shapes in macros), see ${log}"
  fi
done

# Macro picked for each shape
grep "^MACRO " "${build}/seed_${seeds[0]}.log" |
  sed 's/^MACRO \([a-z0-9_]*\) .*\.\(u_[a-z0-9_]*\)\.u_macro_build.*/\2 \1/' | sort | uniq -c

echo "ram_map: ${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]

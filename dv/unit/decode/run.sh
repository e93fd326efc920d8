#!/usr/bin/env bash
# Decode unit tests: lint, build, then three seeded runs
set -u -o pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_E}}"
seeds=(${SEEDS:-${LTH_SEEDS:-1 2 3}})
jobs="${JOBS:-${LTH_BUILD_JOBS:-2}}"
mkdir -p "${build}"

rtl=(
  "${root}/rtl/pkg/lth_pkg.sv"
  "${root}/rtl/decode/lth_decode_pkg.sv"
  "${root}/rtl/decode/lth_decode_int.sv"
  "${root}/rtl/decode/lth_decode_fp.sv"
  "${root}/rtl/decode/lth_decode_lane.sv"
  "${root}/rtl/decode/lth_decode.sv"
  "${root}/rtl/decode/lth_decode_checker.sv"
)
tb=(
  "${here}/lth_decode_ref_pkg.sv"
  "${here}/tb_lth_decode.sv"
)

passed=0
failed=0

note_result() {
  if [ "$2" -eq 0 ]; then
    passed=$((passed + 1))
    echo "ok: $1"
  else
    failed=$((failed + 1))
    echo "FAILED: $1"
  fi
}

for tool in verilator slang; do
  if ! command -v "${tool}" >/dev/null; then
    echo "FAILED: ${tool} not found"
    echo "decode: 0 passed, 1 failed"
    exit 1
  fi
done

# The compressed path goes through the predecode expander when it is there
rvc_rtl="${root}/rtl/predecode/lth_rvc_expand.sv"
defines=()
if [ -f "${rvc_rtl}" ]; then
  rtl+=("${rvc_rtl}")
  defines+=(+define+LTH_HAVE_RVC_EXPAND)
else
  echo "SKIPPED: ${rvc_rtl#"${root}"/} not present, compressed halfwords are expanded by the testbench only"
fi

# Lint
verilator --lint-only -Wall --top-module lth_decode "${rtl[@]}" >"${build}/lint_verilator.log" 2>&1
note_result "verilator -Wall lint" $?
slang --top lth_decode "${rtl[@]}" >"${build}/lint_slang.log" 2>&1 &&
  grep -q "Build succeeded: 0 errors, 0 warnings" "${build}/lint_slang.log"
note_result "slang lint" $?

# Build
verilator --binary --timing --assert --timescale 1ns/1ps \
  --x-initial unique --x-assign unique \
  --build-jobs "${jobs}" -j "${jobs}" \
  --top-module tb_lth_decode --Mdir "${build}/obj" -o tb_lth_decode \
  "${defines[@]}" "${rtl[@]}" "${tb[@]}" >"${build}/build.log" 2>&1
build_rc=$?
note_result "build" ${build_rc}
if [ ${build_rc} -ne 0 ]; then
  tail -20 "${build}/build.log"
  echo "decode: build failed"
  exit 3
fi

# Runs
for seed in "${seeds[@]}"; do
  log="${build}/run_seed${seed}.log"
  if [ ${build_rc} -ne 0 ]; then
    note_result "seed ${seed} (not built)" 1
    continue
  fi
  timeout 1200 "${build}/obj/tb_lth_decode" +verilator+seed+"${seed}" +verilator+rand+reset+2 >"${log}" 2>&1
  rc=$?
  if [ ${rc} -eq 0 ] && grep -q "^PASS$" "${log}" && ! grep -q "%Error\|ERROR" "${log}"; then
    rc=0
  else
    rc=1
  fi
  grep "encodings compared" "${log}" | sed "s/^/seed ${seed}: /"
  note_result "seed ${seed}" ${rc}
done

echo "decode: ${passed} passed, ${failed} failed"
[ ${failed} -eq 0 ]

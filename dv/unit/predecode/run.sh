#!/usr/bin/env bash
# Predecode unit tests: lint, build, then three seeded runs
set -u -o pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../../.." && pwd)"
build="${BUILD_DIR:-${LTH_BUILD_DIR:-/tmp/lth_D}}"
seeds=(${SEEDS:-${LTH_SEEDS:-1 2 3}})
cycles="${LTH_CYCLES:-150000}"
jobs="${LTH_BUILD_JOBS:-2}"
mkdir -p "${build}"

rtl=(
  "${root}/rtl/pkg/lth_pkg.sv"
  "${root}/rtl/predecode/lth_predecode_pkg.sv"
  "${root}/rtl/predecode/lth_rvc_expand.sv"
  "${root}/rtl/predecode/lth_predecode_bound.sv"
  "${root}/rtl/predecode/lth_predecode_buffer.sv"
  "${root}/rtl/predecode/lth_predecode_cut.sv"
  "${root}/rtl/predecode/lth_predecode_select.sv"
  "${root}/rtl/predecode/lth_predecode.sv"
)
sva=("${root}/rtl/predecode/lth_predecode_checker.sv")
tb=(
  "${here}/lth_predecode_ref_pkg.sv"
  "${here}/tb_lth_predecode.sv"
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
    echo "predecode: 0 passed, 1 failed"
    exit 1
  fi
done

# Lint, with and without the bound checker
verilator --lint-only -Wall --top-module lth_predecode "${rtl[@]}" >"${build}/lint_verilator.log" 2>&1
note_result "verilator -Wall lint" $?
verilator --lint-only -Wall --top-module lth_predecode "${rtl[@]}" "${sva[@]}" \
  >"${build}/lint_verilator_sva.log" 2>&1
note_result "verilator -Wall lint with checker" $?
slang --top lth_predecode "${rtl[@]}" "${sva[@]}" >"${build}/lint_slang.log" 2>&1 &&
  grep -q "Build succeeded: 0 errors, 0 warnings" "${build}/lint_slang.log"
note_result "slang lint" $?

# Build
verilator --binary --timing --assert --timescale 1ns/1ps \
  --x-initial unique --x-assign unique -Wno-fatal \
  --build-jobs "${jobs}" -j "${jobs}" \
  --top-module tb_lth_predecode --Mdir "${build}/obj" -o tb_lth_predecode \
  "${rtl[@]}" "${sva[@]}" "${tb[@]}" >"${build}/build.log" 2>&1
build_rc=$?
note_result "build" ${build_rc}
if [ ${build_rc} -ne 0 ]; then
  tail -20 "${build}/build.log"
  echo "predecode: build failed"
  exit 3
fi

# Directed cases of the squash points
verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
  --build-jobs "${jobs}" -j "${jobs}" \
  --top-module tb_lth_predecode_cut --Mdir "${build}/obj_cut" -o tb_lth_predecode_cut \
  "${root}/rtl/pkg/lth_pkg.sv" "${root}/rtl/predecode/lth_predecode_pkg.sv" \
  "${root}/rtl/predecode/lth_predecode_cut.sv" "${here}/tb_lth_predecode_cut.sv" \
  >"${build}/build_cut.log" 2>&1 &&
  timeout 60 "${build}/obj_cut/tb_lth_predecode_cut" >"${build}/run_cut.log" 2>&1 &&
  grep -q "^PASS$" "${build}/run_cut.log" && ! grep -q "ERROR\|%Error" "${build}/run_cut.log"
cut_rc=$?
[ ${cut_rc} -ne 0 ] && tail -n 20 "${build}/build_cut.log" "${build}/run_cut.log"
note_result "squash point cases" ${cut_rc}

# Directed cases of a predicted end inside an instruction
verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${jobs}" -j "${jobs}" \
  --top-module tb_lth_predecode_held --Mdir "${build}/obj_held" -o tb_lth_predecode_held \
  "${rtl[@]}" "${sva[@]}" "${here}/tb_lth_predecode_held.sv" \
  >"${build}/build_held.log" 2>&1 &&
  timeout 60 "${build}/obj_held/tb_lth_predecode_held" +verilator+rand+reset+2 \
    >"${build}/run_held.log" 2>&1 &&
  grep -q "^PASS$" "${build}/run_held.log" && ! grep -q "ERROR\|%Error" "${build}/run_held.log"
held_rc=$?
[ ${held_rc} -ne 0 ] && tail -n 20 "${build}/build_held.log" "${build}/run_held.log"
note_result "end inside an instruction cases" ${held_rc}

# Directed cases of a grown block that the block rule ends early
verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
  --x-initial unique --x-assign unique \
  --build-jobs "${jobs}" -j "${jobs}" \
  --top-module tb_lth_predecode_grow --Mdir "${build}/obj_grow" -o tb_lth_predecode_grow \
  "${rtl[@]}" "${sva[@]}" "${here}/tb_lth_predecode_grow.sv" \
  >"${build}/build_grow.log" 2>&1 &&
  timeout 60 "${build}/obj_grow/tb_lth_predecode_grow" +verilator+rand+reset+2 \
    >"${build}/run_grow.log" 2>&1 &&
  grep -q "^PASS$" "${build}/run_grow.log" && ! grep -q "ERROR\|%Error" "${build}/run_grow.log"
grow_rc=$?
[ ${grow_rc} -ne 0 ] && tail -n 30 "${build}/build_grow.log" "${build}/run_grow.log"
note_result "grown block ended early cases" ${grow_rc}

# Runs
for seed in "${seeds[@]}"; do
  log="${build}/run_seed${seed}.log"
  if [ ${build_rc} -ne 0 ]; then
    note_result "seed ${seed} (not built)" 1
    continue
  fi
  timeout 1200 "${build}/obj/tb_lth_predecode" +verilator+seed+"${seed}" +verilator+rand+reset+2 \
    "+seed=${seed}" "+cycles=${cycles}" >"${log}" 2>&1
  rc=$?
  if [ ${rc} -eq 0 ] && grep -q "^PASS$" "${log}" && ! grep -q "%Error\|ERROR\|Assertion failed" "${log}"; then
    rc=0
  else
    rc=1
    tail -n 25 "${log}"
  fi
  grep -E "^(instructions|fetch faults|corrections|squashes)" "${log}" | sed "s/^/seed ${seed}: /"
  note_result "seed ${seed}" ${rc}
done

echo "predecode: ${passed} passed, ${failed} failed"
[ ${failed} -eq 0 ]

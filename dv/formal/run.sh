#!/usr/bin/env bash
# Formal proofs of the micro-op queue and the FTQ, their reachability checks,
# and the seeded faults each proof must catch
#
# Usage: run.sh [all|prove|cover|mutants|long]...   (default: all)
# all runs prove, cover and mutants. long runs the 16-entry queue proof,
# which takes 20 to 40 minutes. FORMAL_BUILD is the work folder
# (default /tmp/lth_F), FORMAL_TIMEOUT the limit per run in seconds.
set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../.." && pwd)"
build="${FORMAL_BUILD:-/tmp/lth_F}"
mkdir -p "${build}"
build="$(cd "${build}" && pwd)"
limit="${FORMAL_TIMEOUT:-1800}"
long_limit="${FORMAL_LONG_TIMEOUT:-3600}"

for tool in sby yosys yosys-abc yosys-smtbmc bitwuzla yices-smt2 timeout; do
  if ! command -v "${tool}" >/dev/null 2>&1; then
    echo "FAIL: ${tool} not found"
    exit 2
  fi
done

failures=0
known=0
summary=()

# Runs one task of one .sby file from a formal folder and prints the result.
# A time-out, an error or an undecided proof counts as a failure.
run_task() {
  local folder="$1" sby_file="$2" task="$3" work="$4" seconds="$5"
  local start status
  start=$(date +%s)
  rm -rf "${work}"
  (cd "${folder}" && timeout "${seconds}" sby -f -d "${work}" "${sby_file}" "${task}") \
    >"${work}.log" 2>&1
  status=$?
  RUN_SECONDS=$(($(date +%s) - start))
  RUN_STATUS="ERROR"
  if [ "${status}" -eq 124 ]; then
    RUN_STATUS="TIMEOUT"
  elif [ -f "${work}/status" ]; then
    RUN_STATUS="$(awk '{ print $1; exit }' "${work}/status")"
  fi
  RUN_FAILED="$(grep -o 'failed assertion [^ ]*' "${work}.log" | sed 's/.*\.//; s/^\\//' |
    sort -u | tr '\n' ' ')"
}

# A check that does not pass fails the run, unless dv/formal/known_failures.txt
# lists it with a reason. It is still reported as failed.
record() {
  local name="$1" verdict="$2" detail="$3"
  summary+=("$(printf '%-32s %-5s %s' "${name}" "${verdict}" "${detail}")")
  echo "${verdict}: ${name} ${detail}"
  if [ "${verdict}" != "PASS" ]; then
    if grep -Eq "^${name}:" "${here}/known_failures.txt" 2>/dev/null; then
      echo "known issue: ${name}, listed in dv/formal/known_failures.txt"
      known=$((known + 1))
    else
      failures=$((failures + 1))
    fi
  fi
}

# A proof or reachability run passes only when sby reports PASS
check_run() {
  local name="$1" sby_file="$2" task="$3" seconds="$4"
  run_task "${here}" "${sby_file}" "${task}" "${build}/${name}" "${seconds}"
  if [ "${RUN_STATUS}" = "PASS" ]; then
    record "${name}" PASS "(${RUN_SECONDS} s)"
  else
    record "${name}" FAIL "(${RUN_STATUS} after ${RUN_SECONDS} s; ${RUN_FAILED:-see ${build}/${name}.log})"
  fi
}

# Copies the sources, changes exactly one line of one RTL file and expects the
# bounded task to find a counterexample from reset on one of the named
# assertions. A failed induction step alone would be no counterexample.
check_mutant() {
  local name="$1" sby_file="$2" task="$3" rtl_file="$4" from="$5" to="$6" expect="$7"
  local copy="${build}/mutants/${name}" changed hit assertion
  rm -rf "${copy}"
  mkdir -p "${copy}/rtl" "${copy}/dv/formal"
  cp -r "${root}/rtl/pkg" "${root}/rtl/lib" "${root}/rtl/uop_queue" "${root}/rtl/ftq" "${copy}/rtl/"
  cp "${here}"/*.sv "${here}"/*.sby "${copy}/dv/formal/"
  FROM="${from}" TO="${to}" perl -pi -e 's/\Q$ENV{FROM}\E/$ENV{TO}/' "${copy}/${rtl_file}"
  changed="$(diff "${root}/${rtl_file}" "${copy}/${rtl_file}" | grep -c '^>')"
  if [ "${changed}" != "1" ]; then
    record "mutant_${name}" FAIL "(the fault changed ${changed} lines, expected 1)"
    return
  fi
  run_task "${copy}/dv/formal" "${sby_file}" "${task}" "${copy}/run" "${limit}"
  hit=0
  for assertion in ${RUN_FAILED}; do
    case " ${expect} " in
      *" ${assertion} "*) hit=1 ;;
    esac
  done
  if [ "${RUN_STATUS}" = "FAIL" ] && [ "${hit}" -eq 1 ]; then
    record "mutant_${name}" PASS "(caught by ${RUN_FAILED}in ${RUN_SECONDS} s)"
  else
    record "mutant_${name}" FAIL "(${RUN_STATUS} after ${RUN_SECONDS} s; ${RUN_FAILED:-no counterexample})"
  fi
}

run_prove() {
  check_run uop_queue_d8_prove uop_queue_d8.sby prove "${limit}"
  check_run ftq_d4_prove ftq_d4.sby prove "${limit}"
}

run_cover() {
  check_run uop_queue_d8_cover uop_queue_d8.sby cover "${limit}"
  check_run ftq_d4_cover ftq_d4.sby cover "${limit}"
}

run_mutants() {
  # The k-th next micro-op comes from the slot k places before fill instead of after it
  check_mutant uq_lane_order uop_queue_d8.sby bmc rtl/uop_queue/lth_uop_queue.sv \
    "assign bank = fill_q[BANK_W-1:0] + BANK_W'(i);" \
    "assign bank = fill_q[BANK_W-1:0] - BANK_W'(i);" \
    "a_early_once a_late_once a_late_after_early a_early_drains a_late_drains a_out_count a_out_matches_slot"
  # The read pointer moves by the lanes kept instead of the lanes taken
  check_mutant uq_read_step uop_queue_d8.sby bmc rtl/uop_queue/lth_uop_queue.sv \
    "assign head_next = head_q + PTR_W'(take_count);" \
    "assign head_next = head_q + PTR_W'(keep_count);" \
    "a_early_once a_late_once a_late_after_early a_early_drains a_late_drains a_out_count a_out_matches_slot"
  # The update reads the entry after the one being released
  check_mutant ftq_update_entry ftq_d4.sby bmc rtl/ftq/lth_ftq.sv \
    "assign release_idx = release_q[IDX_W-1:0];" \
    "assign release_idx = release_q[IDX_W-1:0] + 1'b1;" \
    "a_early_update_data a_late_update_data a_late_update_after_early"
  # Fetch is handed the next entry's block under the right pointer
  check_mutant ftq_fetch_entry ftq_d4.sby bmc rtl/ftq/lth_ftq.sv \
    "assign fetch_idx = fetch_q[IDX_W-1:0];" \
    "assign fetch_idx = fetch_q[IDX_W-1:0] + 1'b1;" \
    "a_early_fetch_data a_late_fetch_data"
  # Fetch skips the block after each one it hands over
  check_mutant ftq_fetch_skip ftq_d4.sby bmc rtl/ftq/lth_ftq.sv \
    "assign fetch_next = fetch_fire ? fetch_base + 1'b1 : fetch_base;" \
    "assign fetch_next = fetch_fire ? fetch_base + 2'd2 : fetch_base;" \
    "a_fetch_frontier a_early_fetch_data a_late_fetch_data a_fetch_prefetch_order a_prefetch_tail_order"
}

run_long() {
  check_run uop_queue_d16_prove uop_queue_d16.sby prove "${long_limit}"
}

targets=("$@")
if [ "${#targets[@]}" -eq 0 ]; then
  targets=(all)
fi

for target in "${targets[@]}"; do
  case "${target}" in
    all)
      run_prove
      run_cover
      run_mutants
      ;;
    prove) run_prove ;;
    cover) run_cover ;;
    mutants) run_mutants ;;
    long) run_long ;;
    *)
      echo "FAIL: unknown target ${target}"
      exit 2
      ;;
  esac
done

echo
echo "Formal summary (${build})"
printf '%s\n' "${summary[@]}"
if [ "${failures}" -ne 0 ]; then
  echo "FAIL: ${failures} formal check(s) failed"
  exit 1
fi
if [ "${known}" -ne 0 ]; then
  echo "PASS: every formal check passed except ${known} listed known issue(s)"
else
  echo "PASS: every formal check passed"
fi

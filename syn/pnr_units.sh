#!/usr/bin/env bash
# Lays out units through run_flow.sh a few at a time and prints one table.
# Usage: syn/pnr_units.sh UNIT...
set -u -o pipefail

# One function, read whole before the runs start, like run_flow.sh
main() {
  here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
  base="${LTH_SYN_DIR:-/tmp/lth_S}"
  jobs="${LTH_PNR_JOBS:-3}"
  [ "$#" -gt 0 ] || {
    echo "usage: syn/pnr_units.sh UNIT..."
    exit 2
  }
  [ "${jobs}" -ge 1 ] 2>/dev/null || {
    echo "pnr_units: LTH_PNR_JOBS must be a positive number"
    exit 2
  }
  cores=$(($(nproc) / jobs))
  [ "${cores}" -ge 1 ] || cores=1
  cores="${LTH_NUM_CORES:-${cores}}"

  # Reduced units first, because they are the largest
  reduced=$(grep -v '^#' "${here}/layout_sizes.tsv" | awk 'NF {print $1}' | sort -u)
  order=()
  for unit in "$@"; do
    grep -qx "${unit}" <<<"${reduced}" && order+=("${unit}")
  done
  for unit in "$@"; do
    grep -qx "${unit}" <<<"${reduced}" || order+=("${unit}")
  done

  mkdir -p "${base}"
  echo "pnr_units: ${#order[@]} units, ${jobs} at a time with ${cores} threads each, in ${base}"

  # Runs
  # Each run's exit code goes to its own file. A run killed before it writes
  # one, and a run that never started, count as failed below.
  for unit in "${order[@]}"; do
    rm -f "${base}/${unit}.route.rc"
  done
  running=0
  for unit in "${order[@]}"; do
    if [ "${running}" -ge "${jobs}" ]; then
      wait -n
      running=$((running - 1))
    fi
    (
      LTH_NUM_CORES="${cores}" "${here}/run_flow.sh" "${unit}" route >"${base}/${unit}.route.log" 2>&1
      echo "$?" >"${base}/${unit}.route.rc"
    ) &
    running=$((running + 1))
    echo "pnr_units: started ${unit} (log ${base}/${unit}.route.log)"
  done
  wait

  # Table
  field() {
    sed -n "$2" "$1" | head -1
  }

  table="${base}/pnr_summary.txt"
  failed=0
  {
    printf '%-10s %7s %9s %9s %9s %9s %5s %8s %-6s %s\n' unit cells "WC setup" "WC hold" \
      "BC setup" "BC hold" DRC unrouted result sizes
    for unit in "${order[@]}"; do
      summary="${base}/${unit}/route/summary.txt"
      rc=$(cat "${base}/${unit}.route.rc" 2>/dev/null)
      sizes="-" cells="-" wc_setup="-" wc_hold="-" bc_setup="-" bc_hold="-" drc="-" unrouted="-" result=""
      if [ -f "${summary}" ]; then
        sizes=$(field "${summary}" 's/^sizes //p')
        cells=$(field "${summary}" 's/^cells \([0-9]*\),.*/\1/p')
        wc_setup=$(field "${summary}" 's/^WC: setup worst slack \([-0-9.]*\) ps.*/\1/p')
        wc_hold=$(field "${summary}" 's/^WC: .*hold worst slack \([-0-9.]*\) ps.*/\1/p')
        bc_setup=$(field "${summary}" 's/^BC: setup worst slack \([-0-9.]*\) ps.*/\1/p')
        bc_hold=$(field "${summary}" 's/^BC: .*hold worst slack \([-0-9.]*\) ps.*/\1/p')
        drc=$(field "${summary}" 's/^route DRC violations \([0-9]*\)$/\1/p')
        unrouted=$(field "${summary}" 's/^unrouted nets \([0-9]*\) of .*/\1/p')
        result=$(field "${summary}" 's/^result //p')
        [ -n "${result}" ] || result=$(field "${summary}" 's/^run_flow: FAIL [^:]*: //p')
      fi
      # A pass needs a clean exit, a PASS line and every figure in the table
      status=PASS
      [ "${rc}" = 0 ] && [ "${result}" = PASS ] || status=FAIL
      for figure in "${sizes}" "${cells}" "${wc_setup}" "${wc_hold}" "${bc_setup}" "${bc_hold}" "${drc}" "${unrouted}"; do
        [ -n "${figure}" ] && [ "${figure}" != "-" ] || status=FAIL
      done
      if [ "${status}" = FAIL ]; then
        failed=$((failed + 1))
        [ -n "${result}" ] || result="no result (exit ${rc:-none})"
        [ "${result}" = PASS ] && result="PASS with a missing figure or exit ${rc:-none}"
      fi
      printf '%-10s %7s %9s %9s %9s %9s %5s %8s %-6s %s\n' "${unit}" "${cells:--}" "${wc_setup:--}" \
        "${wc_hold:--}" "${bc_setup:--}" "${bc_hold:--}" "${drc:--}" "${unrouted:--}" "${status}" \
        "${sizes:--}"
      [ "${status}" = PASS ] || echo "  ${unit}: ${result}"
    done
    echo "pnr_units: $((${#order[@]} - failed)) passed, ${failed} failed"
  } >"${table}"
  cat "${table}"
  [ "${failed}" -eq 0 ]
}

main "$@"; exit

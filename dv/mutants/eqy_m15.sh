#!/usr/bin/env bash
# Runs eqy on mutant M15 and, as a control, on a reset-value mutant of the
# same probe that is observable at the ports
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../.." && pwd)"
work="${BUILD:-${root}/build}/mutants/M15_eqy"
probe="${root}/rtl/icache/lth_icache_inv_probe.sv"

command -v eqy >/dev/null || { echo "FAIL: eqy not found"; exit 1; }
rm -rf "${work}"
mkdir -p "${work}"

# M15 resets compare_valid_q to 1, and the control resets busy_q to 1, which
# raises an acknowledge that no invalidation asked for
sed "s/compare_valid_q <= 1'b0;/compare_valid_q <= 1'b1;/" "${probe}" >"${work}/m15.sv"
sed "0,/busy_q <= 1'b0;/s//busy_q <= 1'b1;/" "${probe}" >"${work}/control.sv"
for name in m15 control; do
  cmp -s "${probe}" "${work}/${name}.sv" && { echo "FAIL: ${name} mutant not applied"; exit 1; }
  sed -e "s#@ROOT@#${root}#g" -e "s#@GATE@#${work}/${name}.sv#" "${here}/m15.eqy" \
    >"${work}/${name}.eqy"
  (cd "${work}" && eqy -f "${name}.eqy" >"${name}.log" 2>&1) || true
  if grep -q "DONE (PASS" "${work}/${name}.log"; then
    echo "${name}: eqy reports equivalent"
  elif grep -q "DONE (FAIL" "${work}/${name}.log"; then
    echo "${name}: eqy reports not equivalent"
  else
    echo "FAIL: ${name}: eqy gave no result (log ${work}/${name}.log)"
    exit 1
  fi
done

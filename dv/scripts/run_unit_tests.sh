#!/bin/sh
# Runs every unit testbench (dv/unit/<unit>/run.sh). A unit listed in
# dv/tests/known_failures.txt is run and reported but does not fail the run.
set -u
cd "$(dirname "$0")/../.."
BUILD="${BUILD:-build}"
mkdir -p "$BUILD/unit"
known=dv/tests/known_failures.txt
status=0
ran=0
for script in dv/unit/*/run.sh; do
  [ -x "$script" ] || { echo "unit: $script is not executable"; status=1; continue; }
  unit=$(basename "$(dirname "$script")")
  log="$BUILD/unit/$unit.log"
  ran=$((ran + 1))
  if BUILD_DIR="$PWD/$BUILD/unit/$unit" "$script" >"$log" 2>&1; then
    echo "unit $unit: PASS"
  elif grep -Eq "^unit $unit(:|\$)" "$known" 2>/dev/null; then
    echo "unit $unit: FAIL (known issue, listed in $known)"
    tail -5 "$log"
  else
    echo "unit $unit: FAIL (log $log)"
    tail -20 "$log"
    status=1
  fi
done
[ "$ran" -gt 0 ] || { echo "unit: no unit testbench found"; exit 1; }
exit $status

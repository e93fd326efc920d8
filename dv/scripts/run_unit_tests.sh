#!/usr/bin/env bash
# Runs every unit testbench (dv/unit/<unit>/run.sh), JOBS of them at a time.
# A unit listed in dv/tests/known_failures.txt is run and reported but does
# not fail the run.
set -u
cd "$(dirname "$0")/../.."
BUILD="${BUILD:-build}"
JOBS="${JOBS:-2}"
known=dv/tests/known_failures.txt
scripts=(dv/unit/*/run.sh)
[ -e "${scripts[0]}" ] || { echo "unit: no unit testbench found"; exit 1; }
mkdir -p "$BUILD/unit"

# Each unit builds with one job, so JOBS units keep JOBS cores busy
for script in "${scripts[@]}"; do
  unit=$(basename "$(dirname "$script")")
  rm -f "$BUILD/unit/$unit.status"
  while [ "$(jobs -pr | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  (
    status=1
    if [ -x "$script" ]; then
      BUILD_DIR="$PWD/$BUILD/unit/$unit" JOBS=1 "$script" >"$BUILD/unit/$unit.log" 2>&1
      status=$?
    else
      echo "unit: $script is not executable" >"$BUILD/unit/$unit.log"
    fi
    echo "$status" >"$BUILD/unit/$unit.status"
  ) &
done
wait

status=0
for script in "${scripts[@]}"; do
  unit=$(basename "$(dirname "$script")")
  log="$BUILD/unit/$unit.log"
  if [ "$(cat "$BUILD/unit/$unit.status" 2>/dev/null)" = 0 ]; then
    echo "unit $unit: PASS"
  elif grep -Eq "^unit ${unit}(:|$)" "$known" 2>/dev/null; then
    echo "unit $unit: FAIL (known issue, listed in $known)"
    tail -5 "$log"
  else
    echo "unit $unit: FAIL (log $log)"
    tail -20 "$log"
    status=1
  fi
done
exit $status

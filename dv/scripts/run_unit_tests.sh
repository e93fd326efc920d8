#!/usr/bin/env bash
# Runs every unit testbench (dv/unit/<unit>/run.sh), JOBS of them at a time.
# A failed unit is excused only when dv/tests/known_failures.txt lists it as
# "unit NAME /ERE/ REASON" and every error line of its run matches the ERE.
set -u
cd "$(dirname "$0")/../.."
BUILD="${BUILD:-build}"
JOBS="${JOBS:-2}"
known=dv/tests/known_failures.txt
scripts=(dv/unit/*/run.sh)
[ -e "${scripts[0]}" ] || { echo "unit: no unit testbench found"; exit 1; }
mkdir -p "$BUILD/unit"

# Lines that report an error, a build failure, a missing tool or a hang; the
# %Error that Verilator prints for the $stop of a $fatal is left out
error_lines() {
  cat "$@" 2>/dev/null |
    grep -E 'ERROR|%Error|[Ww]atchdog|time limit|not found|FAIL.*build' |
    grep -v 'Verilog \$stop'
}

# Patterns listed for one unit, one a line
known_patterns() {
  awk -v unit="$1" '$1 == "unit" && $2 == unit {
    start = index($0, "/")
    rest = substr($0, start + 1)
    print substr(rest, 1, index(rest, "/") - 1)
  }' "$known" 2>/dev/null
}

# A failure is excused when the unit is listed, its run left at least one
# error line and every one of them matches a listed pattern
known_unit() {
  local unit="$1" patterns lines
  patterns=$(known_patterns "$unit")
  [ -n "$patterns" ] || return 1
  mapfile -t logs < <(find "$BUILD/unit/$unit" -name '*.log' 2>/dev/null)
  lines=$(error_lines "$BUILD/unit/$unit.log" "${logs[@]}")
  [ -n "$lines" ] || return 1
  [ -z "$(grep -Ev -f <(echo "$patterns") <<<"$lines")" ]
}

# Unit entries must follow the format, so that a typo never excuses a unit
malformed=$(awk '$1 == "unit" && !/^unit [^ ]+ \/[^\/]+\/ [^ ]/ {
  print FILENAME ":" NR ": " $0
}' "$known" 2>/dev/null)
if [ -n "$malformed" ]; then
  echo "unit: malformed entries in $known:"
  echo "$malformed"
  exit 1
fi

# Each unit builds with one job, so JOBS units keep JOBS cores busy
for script in "${scripts[@]}"; do
  unit=$(basename "$(dirname "$script")")
  rm -f "$BUILD/unit/$unit.status"
  find "$BUILD/unit/$unit" -name '*.log' -delete 2>/dev/null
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
  elif known_unit "$unit"; then
    echo "unit $unit: KNOWN (every error matches its entry in $known)"
    tail -5 "$log"
  else
    echo "unit $unit: FAIL (log $log)"
    tail -20 "$log"
    status=1
  fi
done
exit $status

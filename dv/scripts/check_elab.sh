#!/bin/sh
# Fails unless the Yosys elaboration log exists and reports the design summary
set -eu
log="$1"
[ -s "$log" ] || { echo "elab: no log at $log"; exit 1; }
grep -q "Printing statistics" "$log" || { echo "elab: statistics missing from $log"; exit 1; }
if grep -Eq "[Ll]atch inferred|Found and reported [1-9][0-9]* problems|^ERROR" "$log"; then
  grep -E "[Ll]atch inferred|problems|^ERROR" "$log"
  exit 1
fi
echo "elab: PASS (no latch, loop, undriven or multiply driven net reported)"

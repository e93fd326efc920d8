#!/usr/bin/env bash
# Builds the FTQ, recovery and fetch address generation testbench with
# Verilator and runs it on fixed seeds. Exits nonzero on any failure.
set -euo pipefail

repo=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-${LTH_FTQ_BUILD:-/tmp/lth_A/tb_ftq}}
seeds=${SEEDS:-${LTH_FTQ_SEEDS:-"1 2 3"}}
cycles=${LTH_FTQ_CYCLES:-30000}

sources=(
  "$repo/rtl/pkg/lth_pkg.sv"
  "$repo/rtl/lib/lth_regfile_1r1w.sv"
  "$repo/rtl/ftq/lth_ftq_meta_store.sv"
  "$repo/rtl/ftq/lth_ftq.sv"
  "$repo/rtl/ftq/lth_ftq_checker.sv"
  "$repo/rtl/fag/lth_fag.sv"
  "$repo/rtl/fag/lth_fag_checker.sv"
  "$repo/rtl/recovery/lth_recovery.sv"
  "$repo/rtl/recovery/lth_recovery_checker.sv"
  "$repo/dv/unit/ftq/ftq_ref_pkg.sv"
  "$repo/dv/unit/ftq/tb_lth_ftq.sv"
)

mkdir -p "$build"
verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique \
  --top-module tb_lth_ftq --Mdir "$build/obj" --build-jobs "${JOBS:-2}" \
  -o tb_lth_ftq "${sources[@]}" > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "FAIL tb_lth_ftq build"
  exit 3
}

status=0
for seed in $seeds; do
  log="$build/seed_$seed.log"
  if "$build/obj/tb_lth_ftq" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" +cycles="$cycles" > "$log" 2>&1 &&
      grep -q "^PASS tb_lth_ftq seed $seed" "$log"; then
    grep "^COVER\|^PASS" "$log"
  else
    grep "^ERROR\|^FAIL\|Assertion\|%Error\|%Fatal" "$log" | head -20
    echo "FAIL tb_lth_ftq seed $seed (log $log)"
    status=1
  fi
done
exit $status

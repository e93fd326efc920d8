#!/usr/bin/env bash
# Builds the FTQ, recovery and fetch address generation testbench with
# Verilator and runs it on fixed seeds. Exits nonzero on any failure.
set -euo pipefail

repo=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-${LTH_FTQ_BUILD:-/tmp/lth_A/tb_ftq}}
seeds=${SEEDS:-${LTH_FTQ_SEEDS:-"1 2 3"}}
# Seed 5 always runs: it keeps a redirect in nearly every cycle for a long
# stretch, which checks that predictor updates still leave on time
case " ${seeds} " in
  *" 5 "*) ;;
  *) seeds="${seeds} 5" ;;
esac
cycles=${LTH_FTQ_CYCLES:-30000}
empty_commit=${LTH_FTQ_EMPTY_COMMIT:-1}

sources=(
  "$repo/rtl/pkg/lth_pkg.sv"
  "$repo/rtl/lib/lth_regfile_1r1w.sv"
  "$repo/rtl/ftq/lth_ftq_pkg.sv"
  "$repo/rtl/ftq/lth_ftq_errors.sv"
  "$repo/rtl/ftq/lth_ftq_continue.sv"
  "$repo/rtl/ftq/lth_ftq_meta_store.sv"
  "$repo/rtl/ftq/lth_ftq_queue_table.sv"
  "$repo/rtl/ftq/lth_ftq_update.sv"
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
  --top-module tb_lth_ftq --Mdir "$build/obj" --build-jobs "${JOBS:-2}" -I"$repo/dv/unit/ftq" \
  -o tb_lth_ftq "${sources[@]}" > "$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "FAIL tb_lth_ftq build"
  exit 3
}

# Directed cases, then random traffic
status=0
for seed in $seeds; do
  log="$build/seed_$seed.log"
  if "$build/obj/tb_lth_ftq" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" +cycles="$cycles" > "$log" 2>&1 &&
      grep -q "^PASS tb_lth_ftq seed $seed" "$log"; then
    grep "^CASE\|^COVER\|^PASS" "$log"
  else
    grep "^CASE\|^ERROR\|^FAIL\|Assertion\|%Error\|%Fatal" "$log" | sed -n '1,20p' || true
    echo "FAIL tb_lth_ftq seed $seed (log $log)"
    status=1
  fi
done

# A commit presented with the redirect in the first cycle after reset names
# no entry. The checker must flag it (a_commit_held) unless it is never
# taken, no other assertion may fire, and the run must go on unharmed. The
# error limit is raised so the run continues past the flag. One seed is
# enough, since only the addresses change between seeds.
empty_seeds=${seeds%% *}
if [ "$empty_commit" = 0 ]; then
  echo "SKIP tb_lth_ftq empty_commit (LTH_FTQ_EMPTY_COMMIT=0)"
  empty_seeds=""
fi
for seed in $empty_seeds; do
  log="$build/empty_commit_$seed.log"
  "$build/obj/tb_lth_ftq" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
    +test=empty_commit +verilator+error+limit+100000 > "$log" 2>&1 || true
  flagged=$(grep -c "Assertion failed in .*\.a_commit_held" "$log" || true)
  others=$(grep "Assertion failed in tb_lth_ftq\.u_" "$log" | grep -vc "\.a_commit_held" || true)
  grep "^CASE\|^NOTE" "$log" || true
  if grep -q "^PASS tb_lth_ftq seed $seed test empty_commit" "$log" &&
      { [ "$flagged" -gt 0 ] || grep -q "commit never taken" "$log"; } && [ "$others" -eq 0 ]; then
    echo "PASS tb_lth_ftq empty_commit seed $seed (a_commit_held fired $flagged times)"
  else
    grep "^ERROR\|Assertion failed" "$log" | sed -n '1,8p' || true
    echo "FAIL tb_lth_ftq empty_commit seed $seed: a_commit_held $flagged, other assertions $others (log $log)"
    status=1
  fi
done
exit $status

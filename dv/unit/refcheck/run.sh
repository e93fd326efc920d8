#!/usr/bin/env bash
# Builds the reference model self-test with Verilator and runs it on each seed.
# Exits 3 when the build fails and 1 on any mismatch.
set -uo pipefail

repo=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-/tmp/lth_V2/refcheck}
seeds=${SEEDS:-"1 2 3"}
words=${WORDS:-1500000}

decode_sources=()
for file in "$repo"/rtl/decode/*_pkg.sv "$repo"/rtl/decode/*.sv; do
  case " ${decode_sources[*]} " in
    *" $file "*) ;;
    *) decode_sources+=("$file") ;;
  esac
done
sources=(
  "$repo/rtl/pkg/lth_pkg.sv"
  "${decode_sources[@]}"
  "$repo/rtl/predecode/lth_rvc_expand.sv"
  "$repo/dv/model/lth_ref_model_pkg.sv"
  "$repo/dv/unit/refcheck/lth_refcheck_cases_pkg.sv"
  "$repo/dv/unit/refcheck/lth_refcheck_tb.sv"
)

mkdir -p "$build"
status=0
passed=0
failed=0

# Hand-written encodings against the assembler
if python3 "$repo/dv/unit/refcheck/check_encodings.py" > "$build/encodings.log" 2>&1; then
  tail -1 "$build/encodings.log"
  passed=$((passed + 1))
else
  cat "$build/encodings.log"
  echo "FAIL encodings"
  failed=$((failed + 1))
  status=1
fi

if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique \
    --top-module lth_refcheck_tb --Mdir "$build/obj" --build-jobs 2 \
    -o lth_refcheck_tb "${sources[@]}" > "$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL lth_refcheck build"
  exit 3
fi

for seed in $seeds; do
  log="$build/seed_$seed.log"
  if "$build/obj/lth_refcheck_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +seed="$seed" +words="$words" > "$log" 2>&1 &&
      grep -q "^PASS lth_refcheck seed $seed\$" "$log"; then
    grep "^directed\|^block\|^expander\|^decoder\|^coverage\|^PASS" "$log"
    passed=$((passed + 1))
  else
    grep "^directed\|^block\|^expander\|^decoder\|^coverage\|^MISMATCH\|^CLASS\|^FAIL\|Assertion\|%Error\|%Fatal" \
      "$log" | head -80
    echo "FAIL lth_refcheck seed $seed (log $log)"
    failed=$((failed + 1))
    status=1
  fi
done
echo "refcheck: $passed passed, $failed failed"
exit $status

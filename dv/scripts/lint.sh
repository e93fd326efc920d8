#!/bin/sh
# Verilator -Wall and slang on each shipped build: the design, and the design
# with its bound checkers; the C register header
set -eu
cd "$(dirname "$0")/../.."
for tool in verilator slang cc; do
  command -v "$tool" >/dev/null || { echo "lint: $tool not found"; exit 1; }
done
fail=0
verilator --lint-only -Wall -f rtl/lth_ifu.f --top-module lth_ifu || fail=1
verilator --lint-only -Wall -f rtl/lth_ifu.f -f rtl/lth_ifu_sva.f --top-module lth_ifu || fail=1
slang --quiet -f rtl/lth_ifu.f --top lth_ifu || fail=1
slang --quiet -f rtl/lth_ifu.f -f rtl/lth_ifu_sva.f --top lth_ifu || fail=1
# Predictor units on their own, with their checkers
predictor_files="rtl/pkg/lth_pkg.sv rtl/lib/lth_sram_1p.sv rtl/tage/lth_tage_pkg.sv $(ls rtl/tage/lth_*.sv | grep -v _pkg.sv)"
for top in lth_tage lth_ittage; do
  verilator --lint-only -Wall $predictor_files --top-module $top || fail=1
  slang --quiet $predictor_files --top $top || fail=1
done
# The micro-op cache on its own, with its checker. Its packages hold
# constants that only other units use, so unused parameters are waived here.
uop_cache_files="rtl/pkg/lth_pkg.sv rtl/predecode/lth_predecode_pkg.sv rtl/uop_cache/lth_uop_cache_pkg.sv rtl/lib/lth_sram_1p.sv rtl/lib/lth_regfile_1r1w.sv $(ls rtl/uop_cache/lth_*.sv | grep -v _pkg.sv)"
verilator --lint-only -Wall -Wno-UNUSEDPARAM $uop_cache_files --top-module lth_uop_cache || fail=1
slang --quiet $uop_cache_files --top lth_uop_cache || fail=1
# The register header compiles as C on its own
cc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c include/lth_ifu_ras.h || fail=1
if [ "$fail" -ne 0 ]; then
  echo "lint: FAIL"
  exit 1
fi
echo "lint: PASS"

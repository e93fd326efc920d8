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
# The register header compiles as C on its own
cc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c include/lth_ifu_ras.h || fail=1
if [ "$fail" -ne 0 ]; then
  echo "lint: FAIL"
  exit 1
fi
echo "lint: PASS"

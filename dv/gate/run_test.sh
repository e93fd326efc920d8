#!/bin/sh
# One top-level test on the lth_ifu netlist in Verilator, through the ports only
set -u
cd "$(dirname "$0")/../.."
GATE_BUILD="${GATE_BUILD:-build/gate}"
GATE_TEST="${GATE_TEST:-seq_rvc_dense}"
GATE_SEEDS="${GATE_SEEDS:-1}"
GATE_TIMEOUT="${GATE_TIMEOUT:-7200}"
GATE_MEMORY_GB="${GATE_MEMORY_GB:-6}"
JOBS="${JOBS:-2}"
build="$GATE_BUILD/test"
platform="${FLOW_HOME:-}/platforms/asap7"

fail() {
  echo "gate-test: FAIL: $*"
  exit 1
}

[ -n "${GATE_NETLIST:-}" ] || fail "GATE_NETLIST not set"
[ -f "$GATE_NETLIST" ] || fail "no netlist at $GATE_NETLIST"
for tool in verilator yosys python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
mkdir -p "$build"

# Every tool stops at GATE_MEMORY_GB of address space, because the host is
# shared and a whole-design netlist may not fit
ulimit -v $((GATE_MEMORY_GB * 1024 * 1024)) || fail "cannot limit memory"

# The micro-op cache checks read the design's internals, so stand-ins that
# only refuse their plusargs take their place
grep -v '^//' dv/tb/lth_tb.f | grep -v 'lth_tb_uc_sweep.sv\|lth_tb_uc_parity.sv' >"$build/tb.f"
echo dv/gate/lth_gate_tb_stubs.sv >>"$build/tb.f"

# A file list (rtl/lth_ifu.f) builds the RTL in place of a netlist
case "$GATE_NETLIST" in
  *.f)
    design="-f $GATE_NETLIST"
    ;;
  *)
    # Cell models from the Liberty functions, because Verilator does not take
    # the UDP tables of the ASAP7 Verilog models. The clock gates have no
    # function there and are left out, so a netlist that uses one fails to build.
    libs=""
    for lib in "$platform"/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*; do
      libs="$libs read_liberty -ignore_miss_func $lib;"
    done
    yosys -q -l "$build/cells.log" -p "$libs write_verilog -noattr $build/asap7_cells.v" \
      >/dev/null || fail "cell models (log $build/cells.log)"
    python3 syn/ram_map/macro_models.py "$build/macro_models.sv" "$platform"/lib/NLDM/fake*.lib ||
      fail "macro models"
    packages=$(grep '_pkg.sv$' rtl/lth_ifu.f | tr '\n' ' ')
    design="$packages $GATE_NETLIST $build/asap7_cells.v $build/macro_models.sv"
    ;;
esac

# The model is compiled without optimization, because g++ at -Os spent over
# 17 minutes on one 53 MB file of the stand-in netlist and had not finished
# shellcheck disable=SC2086
/usr/bin/time -v -o "$build/build.time" timeout "$GATE_TIMEOUT" verilator --binary --timing \
  --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  --top-module lth_tb_top -DLTH_TB_PORTS_ONLY --build-jobs "$JOBS" -Mdir "$build/obj" \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
  -o lth_tb_top $design -f "$build/tb.f" \
  >"$build/build.log" 2>&1 || {
  grep -m 20 '%Error' "$build/build.log"
  fail "build (log $build/build.log)"
}
awk '/Maximum resident/ { mb = $NF / 1024 } /Elapsed/ { t = $NF }
  END { printf "MEASURE gate_test_build peak %.0f MB, %s\n", mb, t }' "$build/build.time"

TOP_BUILD="$build" TOP_SEEDS="$GATE_SEEDS" TOP_TIMEOUT="$GATE_TIMEOUT" TOP_COVERAGE=0 \
  /usr/bin/time -v -o "$build/run.time" dv/scripts/run_top.sh run "$GATE_TEST"
status=$?
awk '/Maximum resident/ { mb = $NF / 1024 } /Elapsed/ { t = $NF }
  END { printf "MEASURE gate_test_run peak %.0f MB, %s\n", mb, t }' "$build/run.time"
exit $status

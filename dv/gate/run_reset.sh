#!/bin/sh
# Reset of the lth_ifu netlist from unknown state in Icarus Verilog
set -u
cd "$(dirname "$0")/../.."
GATE_BUILD="${GATE_BUILD:-build/gate}"
GATE_MEMORY_GB="${GATE_MEMORY_GB:-6}"
GATE_TIMEOUT="${GATE_TIMEOUT:-7200}"
build="$GATE_BUILD/reset"
cells="${FLOW_HOME:-}/platforms/asap7/verilog/stdcell"

fail() {
  echo "gate-reset: FAIL: $*"
  exit 1
}

[ -n "${GATE_NETLIST:-}" ] || fail "GATE_NETLIST not set"
[ -f "$GATE_NETLIST" ] || fail "no netlist at $GATE_NETLIST"
for tool in iverilog vvp python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -f "$cells/empty.v" ] || fail "no ASAP7 cell models under $cells"
mkdir -p "$build"

# Every tool stops at GATE_MEMORY_GB of address space, because the host is
# shared and a whole-design netlist may not fit
ulimit -v $((GATE_MEMORY_GB * 1024 * 1024)) || fail "cannot limit memory"

dv/gate/port_widths.sh "$GATE_NETLIST" >"$build/lth_gate_ports.vh" ||
  fail "no lth_ifu ports in $GATE_NETLIST"
python3 syn/ram_map/macro_models.py "$build/macro_models.sv" \
  "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake*.lib || fail "macro models"

# Timing checks and path delays are left out, so every cell switches at once
/usr/bin/time -v -o "$build/build.time" timeout "$GATE_TIMEOUT" iverilog -g2012 -gno-specify \
  -s lth_gate_reset_tb -I "$build" -o "$build/reset.vvp" dv/gate/lth_gate_reset_tb.sv \
  "$GATE_NETLIST" "$build/macro_models.sv" "$cells"/*RVT*.v "$cells/empty.v" >"$build/build.log" 2>&1 ||
  fail "build (log $build/build.log)"
/usr/bin/time -v -o "$build/run.time" timeout "$GATE_TIMEOUT" vvp -n "$build/reset.vvp" \
  >"$build/reset.log" 2>&1 ||
  fail "simulation (log $build/reset.log)"

grep -E '^(INFO|KNOWN|UNKNOWN|STATS|PASS|FAIL)' "$build/reset.log"
for step in build run; do
  awk -v step="$step" '/Maximum resident/ { mb = $NF / 1024 } /Elapsed/ { t = $NF }
    END { printf "MEASURE gate_reset_%s peak %.0f MB, %s\n", step, mb, t }' "$build/$step.time"
done
grep -qx "PASS gate_reset" "$build/reset.log"

#!/bin/sh
# Port widths of lth_ifu in a Verilog netlist, as localparams NAME_BITS
set -eu
awk '
  /^module lth_ifu[ (]/ { top = 1; next }
  top && /^endmodule/ { exit }
  top && /^  (input|output) / {
    name = $NF
    sub(";", "", name)
    if (name in seen) next
    seen[name] = 1
    bits = 1
    if ($2 ~ /^\[/) {
      split(substr($2, 2, length($2) - 2), range, ":")
      bits = range[1] - range[2] + 1
    }
    printf "localparam integer %s_BITS = %d;\n", toupper(name), bits
    ports++
  }
  END { if (!ports) exit 1 }
' "$1"

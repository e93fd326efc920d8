#!/usr/bin/env python3
# Simulation models of the platform RAM macros, from their Liberty bit widths
# Usage: macro_models.py OUTPUT.sv MACRO.lib...
import os
import re
import sys

models = ["/* verilator lint_off DECLFILENAME */", "/* verilator lint_off WIDTHTRUNC */"]
for path in sys.argv[2:]:
    name = os.path.basename(path)[:-4]
    widths = [int(w) for w in re.findall(r"bit_width\s*:\s*(\d+)", open(path).read())]
    data_w, addr_w = widths[0], widths[1]
    noise = "{%d{$urandom}}" % ((data_w + 31) // 32)
    if name.startswith("fakeregfile"):
        models.append(f"""module {name} (
    input rclk, input wclk, input ren_in, input wen_in,
    input [{addr_w - 1}:0] raddr_in, input [{addr_w - 1}:0] waddr_in,
    input [{data_w - 1}:0] wdata_in, input [{data_w - 1}:0] wmask_in,
    output logic [{data_w - 1}:0] rdata_out);
  logic [{data_w - 1}:0] mem[1 << {addr_w}];
  initial $display("MACRO {name} %m");
  always @(posedge wclk)
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  always @(posedge rclk) rdata_out <= ren_in ? mem[raddr_in] : {noise};
endmodule""")
    else:
        models.append(f"""module {name} (
    input clk, input ce_in, input we_in, input [{addr_w - 1}:0] addr_in,
    input [{data_w - 1}:0] wd_in, output logic [{data_w - 1}:0] rd_out);
  logic [{data_w - 1}:0] mem[1 << {addr_w}];
  initial $display("MACRO {name} %m");
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : {noise};
  end
endmodule""")
open(sys.argv[1], "w").write("\n".join(models) + "\n")

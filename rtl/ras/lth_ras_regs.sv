// APB slave of the RAS register bank
//
// The error records, counters and injection controls are not built yet, so
// every access completes in its access phase with PSLVERR set and reads
// return zero. The injection output stays disarmed.
module lth_ras_regs
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_STRB_W-1:0] apb_pstrb,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic ras_irq,
    output lth_inject_t ras_all_inject
);

  logic bank_ready_q;

  // Ready rises one cycle after reset ends, so no access completes in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_ready_q <= 1'b0;
    end else begin
      bank_ready_q <= 1'b1;
    end
  end

  assign apb_pready = bank_ready_q && apb_psel && apb_penable;
  assign apb_pslverr = apb_pready;
  assign apb_prdata = '0;
  assign ras_irq = 1'b0;
  assign ras_all_inject = '0;

  // verilator lint_off UNUSEDSIGNAL
  // Address, data and strobes are decoded once the register map exists
  logic unused_apb;
  assign unused_apb = ^{apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb};
  // verilator lint_on UNUSEDSIGNAL

endmodule

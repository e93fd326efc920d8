// Reset of the lth_ifu netlist from unknown state, in Icarus Verilog
`timescale 1ns / 10ps

module lth_gate_reset_tb;

  // Port widths of the netlist
  `include "lth_gate_ports.vh"

  localparam integer RESET_CYCLES = 16;
  localparam integer SYNC_STAGES = 2;
  localparam integer RUN_CYCLES = 400;
  localparam integer CONTROL_OUTPUTS = 12;

  reg clk;
  reg rst_n;

  reg rename_ifu_ready;
  reg be_ifu_redirect_valid;
  reg [BE_IFU_REDIRECT_BITS-1:0] be_ifu_redirect;
  reg be_ifu_commit_valid;
  reg [BE_IFU_COMMIT_FTQ_IDX_BITS-1:0] be_ifu_commit_ftq_idx;
  reg l2_ifu_req_ready;
  reg l2_ifu_resp_valid;
  reg [L2_IFU_RESP_BITS-1:0] l2_ifu_resp;
  reg l2_ifu_inv_valid;
  reg [L2_IFU_INV_LINE_BITS-1:0] l2_ifu_inv_line;
  reg l2tlb_ifu_req_ready;
  reg l2tlb_ifu_resp_valid;
  reg [L2TLB_IFU_RESP_BITS-1:0] l2tlb_ifu_resp;
  reg apb_psel;
  reg apb_penable;
  reg apb_pwrite;
  reg [APB_PADDR_BITS-1:0] apb_paddr;
  reg [APB_PWDATA_BITS-1:0] apb_pwdata;
  reg [APB_PSTRB_BITS-1:0] apb_pstrb;

  wire [IFU_RENAME_VALID_BITS-1:0] ifu_rename_valid;
  wire [IFU_RENAME_UOP_BITS-1:0] ifu_rename_uop;
  wire ifu_be_redirect_ready;
  wire ifu_be_commit_ready;
  wire ifu_l2_req_valid;
  wire [IFU_L2_REQ_BITS-1:0] ifu_l2_req;
  wire ifu_l2_resp_ready;
  wire ifu_l2_inv_ready;
  wire ifu_l2_inv_ack;
  wire ifu_l2tlb_req_valid;
  wire [IFU_L2TLB_REQ_BITS-1:0] ifu_l2tlb_req;
  wire ifu_l2tlb_resp_ready;
  wire [APB_PRDATA_BITS-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire ras_irq;

  lth_ifu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ifu_rename_valid(ifu_rename_valid),
      .ifu_rename_uop(ifu_rename_uop),
      .rename_ifu_ready(rename_ifu_ready),
      .be_ifu_redirect_valid(be_ifu_redirect_valid),
      .be_ifu_redirect(be_ifu_redirect),
      .ifu_be_redirect_ready(ifu_be_redirect_ready),
      .be_ifu_commit_valid(be_ifu_commit_valid),
      .be_ifu_commit_ftq_idx(be_ifu_commit_ftq_idx),
      .ifu_be_commit_ready(ifu_be_commit_ready),
      .ifu_l2_req_valid(ifu_l2_req_valid),
      .ifu_l2_req(ifu_l2_req),
      .l2_ifu_req_ready(l2_ifu_req_ready),
      .l2_ifu_resp_valid(l2_ifu_resp_valid),
      .l2_ifu_resp(l2_ifu_resp),
      .ifu_l2_resp_ready(ifu_l2_resp_ready),
      .l2_ifu_inv_valid(l2_ifu_inv_valid),
      .l2_ifu_inv_line(l2_ifu_inv_line),
      .ifu_l2_inv_ready(ifu_l2_inv_ready),
      .ifu_l2_inv_ack(ifu_l2_inv_ack),
      .ifu_l2tlb_req_valid(ifu_l2tlb_req_valid),
      .ifu_l2tlb_req(ifu_l2tlb_req),
      .l2tlb_ifu_req_ready(l2tlb_ifu_req_ready),
      .l2tlb_ifu_resp_valid(l2tlb_ifu_resp_valid),
      .l2tlb_ifu_resp(l2tlb_ifu_resp),
      .ifu_l2tlb_resp_ready(ifu_l2tlb_resp_ready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .ras_irq(ras_irq)
  );

  // Control outputs
  wire [CONTROL_OUTPUTS-1:0] control_known;
  assign control_known = {
    ^ifu_rename_valid !== 1'bx,
    ^ifu_be_redirect_ready !== 1'bx,
    ^ifu_be_commit_ready !== 1'bx,
    ^ifu_l2_req_valid !== 1'bx,
    ^ifu_l2_resp_ready !== 1'bx,
    ^ifu_l2_inv_ready !== 1'bx,
    ^ifu_l2_inv_ack !== 1'bx,
    ^ifu_l2tlb_req_valid !== 1'bx,
    ^ifu_l2tlb_resp_ready !== 1'bx,
    ^apb_pready !== 1'bx,
    ^apb_pslverr !== 1'bx,
    ^ras_irq !== 1'bx
  };

  function [8*24-1:0] control_name(input integer index);
    case (index)
      11: control_name = "ifu_rename_valid";
      10: control_name = "ifu_be_redirect_ready";
      9: control_name = "ifu_be_commit_ready";
      8: control_name = "ifu_l2_req_valid";
      7: control_name = "ifu_l2_resp_ready";
      6: control_name = "ifu_l2_inv_ready";
      5: control_name = "ifu_l2_inv_ack";
      4: control_name = "ifu_l2tlb_req_valid";
      3: control_name = "ifu_l2tlb_resp_ready";
      2: control_name = "apb_pready";
      1: control_name = "apb_pslverr";
      default: control_name = "ras_irq";
    endcase
  endfunction

  // Unknown bits of a data output
  function integer unknown_bits(input [IFU_RENAME_UOP_BITS-1:0] value, input integer width);
    integer i;
    begin
      unknown_bits = 0;
      for (i = 0; i < width; i = i + 1) begin
        if (value[i] === 1'bx || value[i] === 1'bz) unknown_bits = unknown_bits + 1;
      end
    end
  endfunction

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  integer cycle;
  integer i;
  integer failures;
  integer unknown_cycles[0:CONTROL_OUTPUTS-1];
  integer last_unknown  [0:CONTROL_OUTPUTS-1];

  initial begin
    rst_n = 1'b0;
    rename_ifu_ready = 1'b1;
    be_ifu_redirect_valid = 1'b0;
    be_ifu_redirect = '0;
    be_ifu_commit_valid = 1'b0;
    be_ifu_commit_ftq_idx = '0;
    l2_ifu_req_ready = 1'b1;
    l2_ifu_resp_valid = 1'b0;
    l2_ifu_resp = '0;
    l2_ifu_inv_valid = 1'b0;
    l2_ifu_inv_line = '0;
    l2tlb_ifu_req_ready = 1'b1;
    l2tlb_ifu_resp_valid = 1'b0;
    l2tlb_ifu_resp = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    failures = 0;
    for (i = 0; i < CONTROL_OUTPUTS; i = i + 1) begin
      unknown_cycles[i] = 0;
      last_unknown[i]   = -1;
    end

    // Reset and release
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    $display("INFO reset released after %0d cycles, control outputs known %b", RESET_CYCLES,
             control_known);
    repeat (SYNC_STAGES + 1) @(posedge clk);

    // Control outputs after every edge
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (i = 0; i < CONTROL_OUTPUTS; i = i + 1) begin
        if (!control_known[i]) begin
          unknown_cycles[i] = unknown_cycles[i] + 1;
          last_unknown[i]   = cycle;
        end
      end
      @(posedge clk);
    end

    // Results
    for (i = CONTROL_OUTPUTS - 1; i >= 0; i = i - 1) begin
      if (unknown_cycles[i] == 0) begin
        $display("KNOWN %0s", control_name(i));
      end else begin
        failures = failures + 1;
        $display("UNKNOWN %0s in %0d of %0d cycles, last at cycle %0d", control_name(i),
                 unknown_cycles[i], RUN_CYCLES, last_unknown[i]);
      end
    end
    $display("STATS ifu_rename_uop %0d of %0d bits unknown", unknown_bits(
             ifu_rename_uop, IFU_RENAME_UOP_BITS), IFU_RENAME_UOP_BITS);
    $display("STATS ifu_l2_req %0d of %0d bits unknown", unknown_bits(ifu_l2_req, IFU_L2_REQ_BITS),
             IFU_L2_REQ_BITS);
    $display("STATS ifu_l2tlb_req %0d of %0d bits unknown", unknown_bits(
             ifu_l2tlb_req, IFU_L2TLB_REQ_BITS), IFU_L2TLB_REQ_BITS);
    $display("STATS apb_prdata %0d of %0d bits unknown", unknown_bits(apb_prdata, APB_PRDATA_BITS),
             APB_PRDATA_BITS);
    if (failures == 0) $display("PASS gate_reset");
    else $display("FAIL gate_reset: %0d control outputs unknown after reset", failures);
    $finish;
  end

endmodule

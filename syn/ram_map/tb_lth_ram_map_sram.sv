// Drives one lth_sram_1p shape in its macro build and in its flop build with
// the same random traffic and counts cycles where they differ
module tb_lth_ram_map_sram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned PARITY_GRAIN = WIDTH,
    parameter bit STORE_PARITY = 1'b1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned PARITY_W = (WIDTH + PARITY_GRAIN - 1) / PARITY_GRAIN,
    localparam int unsigned STORED_W = WIDTH + (STORE_PARITY ? PARITY_W : 0),
    localparam int unsigned BIT_W = $clog2(STORED_W + 1)
) (
    input logic clk,
    input int unsigned cycle,
    output int unsigned mismatches,
    output int unsigned reads
);

  logic req;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic inject_arm;
  logic [BIT_W-1:0] inject_bit;
  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] flop_rdata;
  logic [PARITY_W-1:0] macro_parity_error;
  logic [PARITY_W-1:0] flop_parity_error;
  logic macro_inject_done;
  logic flop_inject_done;
  logic compare;
  logic differs;

  lth_sram_1p #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .PARITY_GRAIN(PARITY_GRAIN),
      .STORE_PARITY(STORE_PARITY)
  ) u_macro_build (
      .clk               (clk),
      .req               (req),
      .we                (we),
      .addr              (addr),
      .wdata             (wdata),
      .rdata             (macro_rdata),
      .rdata_parity_error(macro_parity_error),
      .inject_arm        (inject_arm),
      .inject_bit        (inject_bit),
      .inject_done       (macro_inject_done)
  );

  lth_ref_sram_1p #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .PARITY_GRAIN(PARITY_GRAIN),
      .STORE_PARITY(STORE_PARITY)
  ) u_flop_build (
      .clk               (clk),
      .req               (req),
      .we                (we),
      .addr              (addr),
      .wdata             (wdata),
      .rdata             (flop_rdata),
      .rdata_parity_error(flop_parity_error),
      .inject_arm        (inject_arm),
      .inject_bit        (inject_bit),
      .inject_done       (flop_inject_done)
  );

  initial begin
    mismatches = 0;
    reads = 0;
    compare = 1'b0;
  end

  // Fill every row first, so that no read sees the two builds' random contents
  always @(negedge clk) begin
    differs = (macro_rdata !== flop_rdata) || (macro_parity_error !== flop_parity_error) ||
        (macro_inject_done !== flop_inject_done);
    if (compare && differs) begin
      mismatches++;
      if (mismatches <= 3) begin
        $display("MISMATCH %m cycle %0d: macro %h flop %h", cycle, macro_rdata, flop_rdata);
      end
    end
    if (cycle <= DEPTH) begin
      req  = 1'b1;
      we   = 1'b1;
      addr = ADDR_W'(cycle - 1);
    end else begin
      req  = ($urandom % 4) != 0;
      we   = ($urandom % 3) == 0;
      addr = ADDR_W'($urandom % DEPTH);
    end
    for (int b = 0; b < WIDTH; b += 32) begin
      wdata[b+:32] = $urandom;
    end
    inject_arm = ($urandom % 16) == 0;
    inject_bit = BIT_W'($urandom % STORED_W);
  end

  always @(posedge clk) begin
    if (req && !we && (cycle > DEPTH)) begin
      compare <= 1'b1;
      reads++;
    end
  end

endmodule

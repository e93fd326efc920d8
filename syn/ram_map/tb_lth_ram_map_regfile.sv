// Drives one lth_regfile_1r1w shape in its macro build and in its flop build with
// the same random traffic and counts cycles where they differ
module tb_lth_ram_map_regfile #(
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

  logic rd_en;
  logic wr_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ADDR_W-1:0] wr_addr;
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

  lth_regfile_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .PARITY_GRAIN(PARITY_GRAIN),
      .STORE_PARITY(STORE_PARITY)
  ) u_macro_build (
      .clk            (clk),
      .rd_en          (rd_en),
      .rd_addr        (rd_addr),
      .rd_data        (macro_rdata),
      .rd_parity_error(macro_parity_error),
      .wr_en          (wr_en),
      .wr_addr        (wr_addr),
      .wr_data        (wdata),
      .inject_arm     (inject_arm),
      .inject_bit     (inject_bit),
      .inject_done    (macro_inject_done)
  );

  lth_ref_regfile_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .PARITY_GRAIN(PARITY_GRAIN),
      .STORE_PARITY(STORE_PARITY)
  ) u_flop_build (
      .clk            (clk),
      .rd_en          (rd_en),
      .rd_addr        (rd_addr),
      .rd_data        (flop_rdata),
      .rd_parity_error(flop_parity_error),
      .wr_en          (wr_en),
      .wr_addr        (wr_addr),
      .wr_data        (wdata),
      .inject_arm     (inject_arm),
      .inject_bit     (inject_bit),
      .inject_done    (flop_inject_done)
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
      rd_en   = 1'b0;
      wr_en   = 1'b1;
      rd_addr = '0;
      wr_addr = ADDR_W'(cycle - 1);
    end else begin
      // Every fourth write goes to the row being read
      rd_en   = ($urandom % 3) != 0;
      wr_en   = ($urandom % 2) == 0;
      rd_addr = ADDR_W'($urandom % DEPTH);
      wr_addr = (($urandom % 4) == 0) ? rd_addr : ADDR_W'($urandom % DEPTH);
    end
    for (int b = 0; b < WIDTH; b += 32) begin
      wdata[b+:32] = $urandom;
    end
    inject_arm = ($urandom % 16) == 0;
    inject_bit = BIT_W'($urandom % STORED_W);
  end

  always @(posedge clk) begin
    if (rd_en && (cycle > DEPTH)) begin
      compare <= 1'b1;
      reads++;
    end
  end

endmodule

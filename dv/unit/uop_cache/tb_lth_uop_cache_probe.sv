// Reports each write of the micro-op data and tag arrays to the unit testbench
module tb_lth_uop_cache_probe #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic req,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] data
);

  // Sampled mid-cycle, so the cycle process reads it at the next edge in any order
  always @(negedge clk) begin
    if ((DEPTH == lth_pkg::UC_SETS * lth_pkg::UC_WAYS) && req && we) begin
      lth_uop_cache_ref_pkg::data_writes.push_back(int'(addr));
    end
    if ((DEPTH == lth_pkg::UC_SETS) && (WIDTH == lth_uop_cache_ref_pkg::TAG_WORD_BITS - 1) && req && we) begin
      lth_uop_cache_ref_pkg::tag_writes.push_back(64'(data));
    end
  end

endmodule

bind lth_sram_1p tb_lth_uop_cache_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_write_probe (
    .clk (clk),
    .req (req),
    .we  (we),
    .addr(addr),
    .data(wdata)
);

bind lth_regfile_1r1w tb_lth_uop_cache_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_write_probe (
    .clk (clk),
    .req (wr_en),
    .we  (wr_en),
    .addr(wr_addr),
    .data(wr_data)
);

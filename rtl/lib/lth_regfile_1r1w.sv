// One-read one-write register file wrapper with stored parity, write-side
// error injection and a testbench backdoor
//
// Read and write may happen in the same cycle. Read data is valid the cycle
// after the read. A read of the row being written in the same cycle returns
// the old word.
module lth_regfile_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 46,
    parameter int unsigned PARITY_GRAIN = WIDTH,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned PARITY_W = (WIDTH + PARITY_GRAIN - 1) / PARITY_GRAIN,
    localparam int unsigned STORED_W = WIDTH + PARITY_W,
    localparam int unsigned BIT_W = $clog2(STORED_W + 1)
) (
    input logic clk,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    output logic [PARITY_W-1:0] rd_parity_error,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic inject_arm,
    input logic [BIT_W-1:0] inject_bit,
    output logic inject_done
);

  logic [STORED_W-1:0] mem[DEPTH];
  logic [STORED_W-1:0] stored_word;
  logic [STORED_W-1:0] read_word;
  logic [PARITY_W-1:0] write_parity;
  logic [PARITY_W-1:0] read_parity;

  // Parity per grain
  always_comb begin
    for (int g = 0; g < PARITY_W; g++) begin
      write_parity[g] = 1'b0;
      read_parity[g]  = 1'b0;
      for (int b = g * PARITY_GRAIN; b < (g + 1) * PARITY_GRAIN; b++) begin
        if (b < WIDTH) begin
          write_parity[g] = write_parity[g] ^ wr_data[b];
          read_parity[g]  = read_parity[g] ^ read_word[b];
        end
      end
    end
  end

  // Injected flip lands on the next word written
  always_comb begin
    stored_word = {write_parity, wr_data};
    if (inject_arm && (32'(inject_bit) < STORED_W)) begin
      stored_word[inject_bit] = ~stored_word[inject_bit];
    end
  end

  assign inject_done = wr_en && inject_arm;

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= stored_word;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_word <= mem[rd_addr];
    end
  end

  assign rd_data = read_word[WIDTH-1:0];
  assign rd_parity_error = read_word[STORED_W-1:WIDTH] ^ read_parity;

`ifndef SYNTHESIS
  // Testbench backdoor
  function automatic void backdoor_flip(input int unsigned row, input int unsigned bit_index);
    if ((row < DEPTH) && (bit_index < STORED_W)) begin
      mem[row][bit_index] = ~mem[row][bit_index];
    end
  endfunction
`endif

endmodule

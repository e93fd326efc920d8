// One-port RAM wrapper with stored parity, write-side error injection and a
// testbench backdoor
//
// One access a cycle, read or write, no write mask, read data valid the cycle
// after the access and held until the next read. Each PARITY_GRAIN-bit group
// of a word carries one even-parity bit, generated on write and checked on
// read. Arrays that the flow would refuse as flops are mapped onto the
// platform macros in syn/.
module lth_sram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned PARITY_GRAIN = WIDTH,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned PARITY_W = (WIDTH + PARITY_GRAIN - 1) / PARITY_GRAIN,
    localparam int unsigned STORED_W = WIDTH + PARITY_W,
    localparam int unsigned BIT_W = $clog2(STORED_W + 1)
) (
    input logic clk,
    input logic req,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata,
    output logic [PARITY_W-1:0] rdata_parity_error,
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
          write_parity[g] = write_parity[g] ^ wdata[b];
          read_parity[g]  = read_parity[g] ^ read_word[b];
        end
      end
    end
  end

  // Injected flip lands on the next word written
  always_comb begin
    stored_word = {write_parity, wdata};
    if (inject_arm && (32'(inject_bit) < STORED_W)) begin
      stored_word[inject_bit] = ~stored_word[inject_bit];
    end
  end

  assign inject_done = req && we && inject_arm;

  always_ff @(posedge clk) begin
    if (req) begin
      if (we) begin
        mem[addr] <= stored_word;
      end else begin
        read_word <= mem[addr];
      end
    end
  end

  assign rdata = read_word[WIDTH-1:0];
  assign rdata_parity_error = read_word[STORED_W-1:WIDTH] ^ read_parity;

`ifndef SYNTHESIS
  // Testbench backdoor
  function automatic void backdoor_flip(input int unsigned row, input int unsigned bit_index);
    if ((row < DEPTH) && (bit_index < STORED_W)) begin
      mem[row][bit_index] = ~mem[row][bit_index];
    end
  endfunction

`endif

endmodule

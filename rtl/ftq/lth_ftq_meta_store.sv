// FTQ checkpoint and predictor metadata store, sliced into register files
// narrow enough for the 32x46 register file macro (45 data bits and parity)
module lth_ftq_meta_store
  import lth_pkg::*;
#(
    parameter int unsigned DEPTH = FTQ_DEPTH,
    parameter int unsigned WIDTH = 303,
    parameter int unsigned SLICE_W = 45,
    // Put every slice in a macro in the layout flow, although one slice is
    // below the flop threshold
    parameter bit PREFER_MACRO = 1'b0,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W,
    localparam int unsigned INJECT_W = $bits(lth_inject_t) - $bits(lth_array_e) - 1
) (
    input logic clk,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data,
    output logic [SLICES-1:0] rd_parity_error,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic inject_arm,
    input logic [INJECT_W-1:0] inject_bit,
    output logic inject_done
);

  localparam int unsigned STORED_W = SLICE_W + 1;
  localparam int unsigned BIT_W = $clog2(STORED_W + 1);
  localparam int unsigned PADDED_W = SLICES * SLICE_W;

  logic [PADDED_W-1:0] wr_word;
  // The padding bits of the last slice are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_W-1:0] rd_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  SLICES-1:0] slice_inject_done;

  assign wr_word = PADDED_W'(wr_data);

  // The injection bit counts across the stored words of all slices
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int unsigned BASE = s * STORED_W;

    logic [31:0] slice_offset;
    logic slice_arm;
    logic [BIT_W-1:0] slice_bit;

    // A bit below this slice wraps to a large offset
    assign slice_offset = 32'(inject_bit) - BASE;
    assign slice_arm = inject_arm && (slice_offset < STORED_W);
    assign slice_bit = BIT_W'(slice_offset);

    lth_regfile_1r1w #(
        .DEPTH       (DEPTH),
        .WIDTH       (SLICE_W),
        .PREFER_MACRO(PREFER_MACRO)
    ) u_regfile (
        .clk            (clk),
        .rd_en          (rd_en),
        .rd_addr        (rd_addr),
        .rd_data        (rd_word[s*SLICE_W+:SLICE_W]),
        .rd_parity_error(rd_parity_error[s]),
        .wr_en          (wr_en),
        .wr_addr        (wr_addr),
        .wr_data        (wr_word[s*SLICE_W+:SLICE_W]),
        .inject_arm     (slice_arm),
        .inject_bit     (slice_bit),
        .inject_done    (slice_inject_done[s])
    );
  end

  assign inject_done = |slice_inject_done;

  assign rd_data = rd_word[WIDTH-1:0];

endmodule

// Predictor array in two banks of one-port RAMs, each bank optionally split
// into parts that are addressed by the low row bit
module lth_tage_array #(
    parameter int unsigned ROWS = 512,
    parameter int unsigned WIDTH = 17,
    parameter int unsigned PARTS = 1,
    parameter logic [WIDTH-1:0] CLEAN = '0,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned PART_W = (PARTS > 1) ? $clog2(PARTS) : 1,
    localparam int unsigned PART_ROWS = ROWS / PARTS,
    localparam int unsigned PART_ROW_W = $clog2(PART_ROWS),
    localparam int unsigned RAMS = 2 * PARTS,
    localparam int unsigned RAM_W = $clog2(RAMS),
    localparam int unsigned INJECT_W = 10
) (
    input logic clk,

    // Reset walk, every part and bank at once
    input logic walk_valid,
    input logic [PART_ROW_W-1:0] walk_row,

    // Lookup at p0, data at p1
    input logic read_valid,
    input logic read_bank,
    input logic [ROW_W-1:0] read_row,
    output logic [WIDTH-1:0] read_data,
    output logic read_parity_error,

    // Update write
    input logic write_valid,
    input logic write_bank,
    input logic [ROW_W-1:0] write_row,
    input logic [WIDTH-1:0] write_data,

    input logic inject_arm,
    input logic [INJECT_W-1:0] inject_bit,
    output logic inject_done
);

  localparam int unsigned STORED_W = WIDTH + 1;
  localparam int unsigned BIT_W = $clog2(STORED_W + 1);

  logic [PART_W-1:0] read_part;
  logic [PART_W-1:0] write_part;
  logic [BIT_W-1:0] flip_bit;
  logic [RAMS-1:0][WIDTH-1:0] ram_rdata;
  logic [RAMS-1:0] ram_perr;
  logic [RAMS-1:0] ram_inject_done;
  logic [RAM_W-1:0] read_ram_q;

  if (PARTS > 1) begin : g_parts
    assign read_part  = read_row[PART_W-1:0];
    assign write_part = write_row[PART_W-1:0];
  end else begin : g_whole
    assign read_part  = '0;
    assign write_part = '0;
  end

  // An index past the stored word flips nothing
  assign flip_bit = (32'(inject_bit) < STORED_W) ? BIT_W'(inject_bit) : '1;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned RAM = bank * PARTS + part;

      logic reading;
      logic writing;
      logic req;
      logic we;
      logic [PART_ROW_W-1:0] addr;
      logic [WIDTH-1:0] wdata;

      assign reading = read_valid && (read_bank == 1'(bank)) && (32'(read_part) == part);
      assign writing = write_valid && (write_bank == 1'(bank)) && (32'(write_part) == part);

      // Walk, then update, then lookup
      always_comb begin
        req = walk_valid || writing || reading;
        we = walk_valid || writing;
        wdata = walk_valid ? CLEAN : write_data;
        if (walk_valid) begin
          addr = walk_row;
        end else if (writing) begin
          addr = PART_ROW_W'(write_row >> (PARTS > 1 ? PART_W : 0));
        end else begin
          addr = PART_ROW_W'(read_row >> (PARTS > 1 ? PART_W : 0));
        end
      end

      lth_sram_1p #(
          .DEPTH(PART_ROWS),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk               (clk),
          .req               (req),
          .we                (we),
          .addr              (addr),
          .wdata             (wdata),
          .rdata             (ram_rdata[RAM]),
          .rdata_parity_error(ram_perr[RAM]),
          .inject_arm        (inject_arm && writing && !walk_valid),
          .inject_bit        (flip_bit),
          .inject_done       (ram_inject_done[RAM])
      );
    end
  end

  assign inject_done = |ram_inject_done;

  // The read RAM is only needed at p1, after a read, so it needs no reset
  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_ram_q <= RAM_W'(32'(read_bank) * PARTS + 32'(read_part));
    end
  end

  assign read_data = ram_rdata[read_ram_q];
  assign read_parity_error = ram_perr[read_ram_q];

endmodule

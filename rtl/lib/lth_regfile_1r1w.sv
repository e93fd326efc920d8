// One-read one-write register file wrapper with stored parity, write-side
// error injection and a testbench backdoor
//
// Read and write may happen in the same cycle. Read data is valid the cycle
// after the read and held until the next read. A read of the row being
// written in the same cycle returns the old word. In the ASAP7 layout flow
// (SYNTHESIS and LTH_RAM_MACROS defined) an array over FLOP_MAX_BITS is tiled
// onto the platform 1R1W macro with the smallest total footprint, and every
// other build keeps it in flops.
module lth_regfile_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 46,
    parameter int unsigned PARITY_GRAIN = WIDTH,
    parameter bit STORE_PARITY = 1'b1,
    // Map onto a macro in the layout flow even below FLOP_MAX_BITS
    parameter bit PREFER_MACRO = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned PARITY_W = (WIDTH + PARITY_GRAIN - 1) / PARITY_GRAIN,
    localparam int unsigned STORED_W = WIDTH + (STORE_PARITY ? PARITY_W : 0),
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

  // Largest array the layout flow accepts as flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef SYNTHESIS
`ifdef LTH_RAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;

  // Platform 1R1W macros
  typedef enum int unsigned {
    FAKEREGFILE_128X64,
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64
  } macro_kind_e;

  localparam int unsigned MACRO_KINDS = 3;

  // Words, bits and outline in units of 10 nm from the macro LEF
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_shape_t;

  localparam macro_shape_t MACRO_SHAPE[MACRO_KINDS] = '{
      '{128, 64, 836, 3360},  // fakeregfile_128x64
      '{32, 46, 608, 1680},  // fakeregfile_32x46
      '{64, 64, 836, 2800}  // fakeregfile_64x64
  };

  // Placement halo on each side, as given to the macro placer
  localparam int unsigned MACRO_HALO = 200;

  // Cheapest tiling, counting each macro with its halo
  function automatic macro_kind_e pick_macro();
    macro_kind_e best = FAKEREGFILE_128X64;
    longint unsigned best_cost = '1;
    for (int unsigned kind = 0; kind < MACRO_KINDS; kind++) begin
      int unsigned tiles;
      int unsigned footprint;
      longint unsigned cost;
      tiles = ((DEPTH + MACRO_SHAPE[kind].depth - 1) / MACRO_SHAPE[kind].depth) *
          ((STORED_W + MACRO_SHAPE[kind].width - 1) / MACRO_SHAPE[kind].width);
      footprint = (MACRO_SHAPE[kind].size_x + 2 * MACRO_HALO) *
          (MACRO_SHAPE[kind].size_y + 2 * MACRO_HALO);
      cost = longint'(tiles) * longint'(footprint);
      if (cost < best_cost) begin
        best = macro_kind_e'(kind);
        best_cost = cost;
      end
    end
    return best;
  endfunction

`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  localparam bit USE_MACROS = MACRO_BUILD && (PREFER_MACRO || (DEPTH * STORED_W > FLOP_MAX_BITS));

  // Stays empty when the array sits in macros
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STORED_W-1:0] mem[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */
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
    stored_word = STORED_W'({write_parity, wr_data});
    if (!STORE_PARITY) begin
      stored_word = STORED_W'(wr_data);
    end
    for (int unsigned b = 0; b < STORED_W; b++) begin
      if (inject_arm && (32'(inject_bit) == b)) begin
        stored_word[b] = ~stored_word[b];
      end
    end
  end

  assign inject_done = wr_en && inject_arm;

  if (USE_MACROS) begin : g_macro
`ifdef SYNTHESIS
`ifdef LTH_RAM_MACROS
    localparam macro_kind_e KIND = pick_macro();
    localparam int unsigned TILE_DEPTH = MACRO_SHAPE[KIND].depth;
    localparam int unsigned TILE_WIDTH = MACRO_SHAPE[KIND].width;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (STORED_W + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0] tile_rd_addr;
    logic [TILE_ADDR_W-1:0] tile_wr_addr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROWS-1:0] tile_rd_enable;
    logic [ROWS-1:0] tile_wr_enable;
    logic [COLUMNS*TILE_WIDTH-1:0] tile_wdata;
    logic [ROWS-1:0][COLUMNS*TILE_WIDTH-1:0] tile_rdata;
    // Padding columns of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLUMNS*TILE_WIDTH-1:0] macro_word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic read_pending_q;
    logic [STORED_W-1:0] held_word_q;

    // Row select from the upper address bits
    if (ADDR_W > TILE_ADDR_W) begin : g_rows
      assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
      assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];
      assign read_row = ROW_W'(rd_addr[ADDR_W-1:TILE_ADDR_W]);
      assign write_row = ROW_W'(wr_addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign tile_rd_addr = TILE_ADDR_W'(rd_addr);
      assign tile_wr_addr = TILE_ADDR_W'(wr_addr);
      assign read_row = '0;
      assign write_row = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_enable
      assign tile_rd_enable[row] = rd_en && (32'(read_row) == row);
      assign tile_wr_enable[row] = wr_en && (32'(write_row) == row);
    end

    assign tile_wdata = (COLUMNS * TILE_WIDTH)'(stored_word);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (KIND)
          FAKEREGFILE_128X64: begin : g_tile
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_enable[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (tile_wr_enable[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1)
            );
          end
          FAKEREGFILE_32X46: begin : g_tile
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_enable[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (tile_wr_enable[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_tile
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_rd_enable[row]),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (tile_wr_enable[row]),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // The macro output is only good the cycle after a read, so we hold the
    // word in flops to keep the wrapper's read data stable until the next
    // read. The pending flag loads every cycle and the row is only used after
    // a read has loaded it, so neither needs a reset.
    always_ff @(posedge clk) begin
      read_pending_q <= rd_en;
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_row_q <= read_row;
        end
      end

      assign macro_word = tile_rdata[read_row_q];
    end else begin : g_single_row
      assign macro_word = tile_rdata[0];
    end

    always_ff @(posedge clk) begin
      if (read_pending_q) begin
        held_word_q <= macro_word[STORED_W-1:0];
      end
    end

    assign read_word = read_pending_q ? macro_word[STORED_W-1:0] : held_word_q;
`endif
`endif
  end else begin : g_flops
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
  end

  assign rd_data = read_word[WIDTH-1:0];
  // Arrays whose parity is kept elsewhere report no error here
  if (STORE_PARITY) begin : g_parity
    assign rd_parity_error = read_word[STORED_W-1:WIDTH] ^ read_parity;
  end else begin : g_no_parity
    assign rd_parity_error = '0;
  end

`ifndef SYNTHESIS
  // Testbench backdoor
  function automatic void backdoor_flip(input int unsigned row, input int unsigned bit_index);
    if ((row < DEPTH) && (bit_index < STORED_W)) begin
      mem[row][bit_index] = ~mem[row][bit_index];
    end
  endfunction

  function automatic logic [STORED_W-1:0] backdoor_read(input int unsigned row);
    if (row < DEPTH) begin
      return mem[row];
    end
    return '0;
  endfunction
`endif

endmodule

// One-port RAM wrapper with stored parity, write-side error injection and a
// testbench backdoor
//
// One access a cycle, read or write, no write mask, read data valid the cycle
// after the access and held until the next read. Each PARITY_GRAIN-bit group
// of a word carries one even-parity bit, generated on write and checked on
// read, unless STORE_PARITY is clear because the unit keeps that array's
// parity in another RAM. In the ASAP7 layout flow (SYNTHESIS and
// LTH_RAM_MACROS defined) an array over FLOP_MAX_BITS is tiled onto the
// platform one-port macro with the smallest total footprint, and every other
// build keeps it in flops.
module lth_sram_1p #(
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

  // Largest array the layout flow accepts as flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

`ifdef SYNTHESIS
`ifdef LTH_RAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;

  // Platform one-port macros
  typedef enum int unsigned {
    FAKERAM7_256X256,
    FAKERAM7_64X256,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_128X64,
    FAKERAM7_2048X39,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X28,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM_32X46,
    FAKERAM_512X8,
    FAKERAM_64X20,
    FAKERAM_64X22
  } macro_kind_e;

  localparam int unsigned MACRO_KINDS = 15;

  // Words, bits and outline in units of 10 nm from the macro LEF
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_shape_t;

  localparam macro_shape_t MACRO_SHAPE[MACRO_KINDS] = '{
      '{256, 256, 3325, 8400},  // fakeram7_256x256
      '{64, 256, 3325, 4680},  // fakeram7_64x256
      '{256, 32, 836, 4200},  // fakeram7_256x32
      '{256, 34, 893, 4200},  // fakeram7_256x34
      '{128, 64, 1672, 2160},  // fakeram7_128x64
      '{2048, 39, 2033, 16660},  // fakeram7_2048x39
      '{64, 21, 551, 1120},  // fakeram7_64x21
      '{64, 25, 1311, 600},  // fakeram7_64x25
      '{64, 28, 1463, 600},  // fakeram7_64x28
      '{256, 128, 1672, 8400},  // fakeram_256x128
      '{256, 64, 1672, 4200},  // fakeram_256x64
      '{32, 46, 608, 1120},  // fakeram_32x46
      '{512, 8, 418, 4200},  // fakeram_512x8
      '{64, 20, 532, 1120},  // fakeram_64x20
      '{64, 22, 589, 1120}  // fakeram_64x22
  };

  // Placement halo on each side, as given to the macro placer
  localparam int unsigned MACRO_HALO = 200;

  // Cheapest tiling, counting each macro with its halo
  function automatic macro_kind_e pick_macro();
    macro_kind_e best = FAKERAM7_256X256;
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

  localparam bit USE_MACROS = MACRO_BUILD && (DEPTH * STORED_W > FLOP_MAX_BITS);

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
          write_parity[g] = write_parity[g] ^ wdata[b];
          read_parity[g]  = read_parity[g] ^ read_word[b];
        end
      end
    end
  end

  // Injected flip lands on the next word written
  always_comb begin
    stored_word = STORED_W'({write_parity, wdata});
    if (!STORE_PARITY) begin
      stored_word = STORED_W'(wdata);
    end
    for (int unsigned b = 0; b < STORED_W; b++) begin
      if (inject_arm && (32'(inject_bit) == b)) begin
        stored_word[b] = ~stored_word[b];
      end
    end
  end

  assign inject_done = req && we && inject_arm;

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

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] access_row;
    logic [ROWS-1:0] tile_enable;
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
      assign tile_addr  = addr[TILE_ADDR_W-1:0];
      assign access_row = ROW_W'(addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign tile_addr  = TILE_ADDR_W'(addr);
      assign access_row = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_enable
      assign tile_enable[row] = req && (32'(access_row) == row);
    end

    assign tile_wdata = (COLUMNS * TILE_WIDTH)'(stored_word);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        case (KIND)
          FAKERAM7_256X256: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM7_64X256: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM7_256X32: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM7_256X34: begin : g_tile
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM7_128X64: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM7_2048X39: begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM7_64X21: begin : g_tile
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM7_64X25: begin : g_tile
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM7_64X28: begin : g_tile
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM_256X128: begin : g_tile
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM_256X64: begin : g_tile
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM_32X46: begin : g_tile
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM_512X8: begin : g_tile
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          FAKERAM_64X20: begin : g_tile
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_tile
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable[row]),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[column*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

    // The macro output is only good the cycle after a read. A write or an
    // idle cycle changes it, so we hold the word in flops to keep the
    // wrapper's read data stable until the next read. The pending flag loads
    // every cycle and the row is only used after a read has loaded it, so
    // neither needs a reset.
    always_ff @(posedge clk) begin
      read_pending_q <= req && !we;
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (req && !we) begin
          read_row_q <= access_row;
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
      if (req) begin
        if (we) begin
          mem[addr] <= stored_word;
        end else begin
          read_word <= mem[addr];
        end
      end
    end
  end

  assign rdata = read_word[WIDTH-1:0];
  // Arrays whose parity is kept elsewhere report no error here
  if (STORE_PARITY) begin : g_parity
    assign rdata_parity_error = read_word[STORED_W-1:WIDTH] ^ read_parity;
  end else begin : g_no_parity
    assign rdata_parity_error = '0;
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

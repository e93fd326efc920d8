// Micro-op cache tag register files, data array and error injection
module lth_uop_cache_arrays
  import lth_pkg::*;
  import lth_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tag_read_en,
    input logic [UC_SET_W-1:0] tag_read_set,
    output lth_uc_tag_t tag_word[UC_WAYS],
    output logic [UC_WAYS-1:0] tag_error,

    input logic data_read,
    input logic [UC_SET_W-1:0] data_read_set,
    input logic [UC_WAY_W-1:0] data_read_way,
    output lth_uc_slot_t [UC_SLOTS-1:0] row,
    output logic [UC_SLOTS-1:0] row_error,

    input logic write_fire,
    input logic [UC_SET_W-1:0] write_set,
    input logic [UC_WAY_W-1:0] write_way,
    input lth_uc_tag_t write_tag,
    input lth_uc_slot_t [UC_SLOTS-1:0] write_row,
    output logic write_tag_flipped,

    input lth_inject_t ras_inject,
    output logic ras_inject_done
);

  localparam int unsigned TAG_BIT_W = $clog2(UC_TAG_STORED_W + 1);
  localparam int unsigned ROW_BIT_W = $clog2(UC_ROW_STORED_W + 1);
  localparam logic [TAG_BIT_W-1:0] TAG_BIT_NONE = '1;

  logic inject_request;
  logic inject_seen_q;
  logic inject_pending_q;
  logic inject_live;
  logic inject_data_q;
  logic [9:0] inject_bit_q;
  logic [TAG_BIT_W-1:0] inject_tag_bit;
  logic [UC_WAYS-1:0] tag_inject_done;
  logic data_inject_done;

  assign inject_request = ras_inject.arm &&
      ((ras_inject.array == ARRAY_UC_TAG) || (ras_inject.array == ARRAY_UC_DATA));
  // A cancelled injection is forgotten, even by a write in the cycle arm falls
  assign inject_live = inject_pending_q && ras_inject.arm;
  assign inject_tag_bit = (32'(inject_bit_q) < UC_TAG_STORED_W) ?
      TAG_BIT_W'(inject_bit_q) : TAG_BIT_NONE;

  for (genvar w = 0; w < UC_WAYS; w++) begin : g_way
    logic [UC_TAG_W-1:0] stored_tag;

    // Each way's tags fill one 64x64 register-file macro, which is smaller
    // than the same bits in flops, so the macro is asked for below the
    // wrapper's flop limit
    lth_regfile_1r1w #(
        .DEPTH       (UC_SETS),
        .WIDTH       (UC_TAG_W),
        .PREFER_MACRO(1'b1)
    ) u_tag (
        .clk            (clk),
        .rd_en          (tag_read_en),
        .rd_addr        (tag_read_set),
        .rd_data        (stored_tag),
        .rd_parity_error(tag_error[w]),
        .wr_en          (write_fire && (write_way == UC_WAY_W'(w))),
        .wr_addr        (write_set),
        .wr_data        (write_tag),
        .inject_arm     (inject_live && !inject_data_q && (write_way == UC_WAY_W'(w))),
        .inject_bit     (inject_tag_bit),
        .inject_done    (tag_inject_done[w])
    );

    assign tag_word[w] = lth_uc_tag_t'(stored_tag);
  end

  lth_sram_1p #(
      .DEPTH       (UC_ROWS),
      .WIDTH       (UC_ROW_W),
      .PARITY_GRAIN(UC_SLOT_W)
  ) u_data (
      .clk               (clk),
      .req               (data_read || write_fire),
      .we                (write_fire),
      .addr              (data_read ? {data_read_set, data_read_way} : {write_set, write_way}),
      .wdata             (write_row),
      .rdata             (row),
      .rdata_parity_error(row_error),
      .inject_arm        (inject_live && inject_data_q),
      .inject_bit        (ROW_BIT_W'(inject_bit_q)),
      .inject_done       (data_inject_done)
  );

  // Injection flips a bit of the next tag or row written after arming
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_seen_q <= 1'b0;
      inject_pending_q <= 1'b0;
    end else begin
      inject_seen_q <= inject_request;
      if (inject_request && !inject_seen_q) begin
        inject_pending_q <= 1'b1;
      end else if (write_fire || !ras_inject.arm) begin
        inject_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inject_request && !inject_seen_q) begin
      inject_data_q <= ras_inject.array == ARRAY_UC_DATA;
      inject_bit_q  <= ras_inject.bit_index;
    end
  end

  // Done goes out from a flop, a cycle after the write that took the flip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ras_inject_done <= 1'b0;
    end else begin
      ras_inject_done <= (tag_inject_done != '0) || data_inject_done;
    end
  end

  // The tag written in this cycle carries an injected flip
  assign write_tag_flipped = (tag_inject_done != '0) && (inject_tag_bit != TAG_BIT_NONE);

`ifndef SYNTHESIS
  // Testbench backdoor
  function automatic logic [UC_TAG_STORED_W-1:0] backdoor_tag_word(input int unsigned set,
                                                                   input int unsigned way);
    case (way)
      0: return g_way[0].u_tag.backdoor_read(set);
      1: return g_way[1].u_tag.backdoor_read(set);
      2: return g_way[2].u_tag.backdoor_read(set);
      3: return g_way[3].u_tag.backdoor_read(set);
      4: return g_way[4].u_tag.backdoor_read(set);
      5: return g_way[5].u_tag.backdoor_read(set);
      6: return g_way[6].u_tag.backdoor_read(set);
      7: return g_way[7].u_tag.backdoor_read(set);
      default: return '0;
    endcase
  endfunction

  function automatic logic [UC_ROW_STORED_W-1:0] backdoor_row_word(input int unsigned set,
                                                                   input int unsigned way);
    return u_data.backdoor_read(set * UC_WAYS + way);
  endfunction

  function automatic void backdoor_flip_tag(input int unsigned set, input int unsigned way,
                                            input int unsigned bit_index);
    case (way)
      0: g_way[0].u_tag.backdoor_flip(set, bit_index);
      1: g_way[1].u_tag.backdoor_flip(set, bit_index);
      2: g_way[2].u_tag.backdoor_flip(set, bit_index);
      3: g_way[3].u_tag.backdoor_flip(set, bit_index);
      4: g_way[4].u_tag.backdoor_flip(set, bit_index);
      5: g_way[5].u_tag.backdoor_flip(set, bit_index);
      6: g_way[6].u_tag.backdoor_flip(set, bit_index);
      7: g_way[7].u_tag.backdoor_flip(set, bit_index);
      default: ;
    endcase
  endfunction

  function automatic void backdoor_flip_data(input int unsigned set, input int unsigned way,
                                             input int unsigned bit_index);
    if ((set < UC_SETS) && (way < UC_WAYS)) begin
      u_data.backdoor_flip(set * UC_WAYS + way, bit_index);
    end
  endfunction
`endif

endmodule

// Write side of the micro-op queue: the path choice, the write lanes with
// their end marks, the write order, the bank write lanes and injection
module lth_uop_queue_write
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH        = UQ_DEPTH,
    localparam int unsigned BANKS        = UQ_WRITE_WIDTH,
    localparam int unsigned ROWS         = DEPTH / BANKS,
    localparam int unsigned ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned IDX_W        = $clog2(DEPTH),
    localparam int unsigned WORD_W       = $bits(lth_uq_entry_t) + 1,
    localparam int unsigned INJECT_BIT_W = $clog2(WORD_W + 1),
    localparam int unsigned LANE_COUNT_W = $clog2(UQ_WRITE_WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic recovery_uq_squash_valid,
    // Only the squash point is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_uq_squash,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic recovery_uq_continue,

    input  logic          [DECODE_WIDTH-1:0] decode_uq_valid_d1,
    input  lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1,
    output logic                             uq_decode_ready_d1,
    input  logic          [    UC_WIDTH-1:0] uc_uq_valid_u2,
    input  lth_uq_entry_t [    UC_WIDTH-1:0] uc_uq_entry_u2,
    output logic                             uq_uc_ready_u2,

    input logic ready_q,
    input logic write_drop,
    input logic [IDX_W-1:0] tail_slot,

    output logic [LANE_COUNT_W-1:0] write_count,
    output logic write_in_order,
    output logic [BANKS-1:0] bank_write,
    output logic [ROW_W-1:0] bank_write_row[BANKS],
    output lth_uq_entry_t bank_write_entry[BANKS],
    output logic [WORD_W-1:0] bank_write_word[BANKS],
    output logic uc_pick,
    output logic [FTQ_IDX_W-1:0] bank_uc_idx[BANKS],
    output logic [FTQ_IDX_W-1:0] bank_decode_idx[BANKS],

    input lth_inject_t ras_uq_inject,
    output logic [BANKS-1:0] bank_inject,
    output logic [INJECT_BIT_W-1:0] inject_bit_q,
    output logic inject_pending_q,
    output logic uq_ras_inject_done
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ENTRY_W = $bits(lth_uq_entry_t);
  localparam int unsigned DECODE_LANE_W = $clog2(DECODE_WIDTH);

  logic decode_accept;
  logic uc_accept;
  logic uc_in_order;
  logic uc_first;
  logic [UQ_WRITE_WIDTH-1:0] write_valid;
  lth_uq_entry_t [UQ_WRITE_WIDTH-1:0] write_entry;
  lth_ftq_ptr_t last_written_ptr;
  logic last_written_end;
  logic [BLOCK_OFFSET_W:0] last_written_next;

  // Last squash point
  logic mark_valid_q;
  logic mark_continue_q;
  lth_fetch_pos_t mark_pos_q;
  logic mark_valid;
  logic mark_continue;
  lth_fetch_pos_t mark_pos;

  // Error injection
  logic inject_request;
  logic inject_seen_q;
  logic inject_in_range_q;
  logic inject_done_q;
  logic [WORD_W-1:0] inject_mask;
  // Only the index field of the flip is needed by the fast index
  /* verilator lint_off UNUSEDSIGNAL */
  lth_uq_entry_t inject_entry_flip;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_W-1:0] row_of(logic [IDX_W-1:0] slot);
    return ROW_W'(slot >> BANK_W);
  endfunction

  // Enqueue. In a squash cycle only the lanes before the squash point are
  // written, and then nothing stored is squashed, so writes always start at
  // the tail.

  // The micro-op cache block goes first when it is the next one in FTQ order.
  // We leave this cycle's squash out, so it never reaches either ready. A
  // block the squash removes is taken and its lanes are dropped, and the
  // decode path waits one cycle more.
  assign uc_first = uc_uq_valid_u2[0] && uc_in_order;
  assign uc_pick = uc_first;
  assign uq_uc_ready_u2 = ready_q && uc_first;
  assign uq_decode_ready_d1 = ready_q && !uc_first;

  assign decode_accept = uq_decode_ready_d1 && decode_uq_valid_d1[0];
  assign uc_accept = uq_uc_ready_u2 && uc_uq_valid_u2[0];

  always_comb begin
    write_valid = '0;
    write_entry = '0;
    if (uc_accept) begin
      write_valid = uc_uq_valid_u2;
      write_entry = uc_uq_entry_u2;
    end else if (decode_accept) begin
      write_valid[DECODE_WIDTH-1:0] = decode_uq_valid_d1;
      write_entry[DECODE_WIDTH-1:0] = decode_uq_entry_d1;
    end
    for (int lane = 0; lane < UQ_WRITE_WIDTH; lane++) begin
      logic [BLOCK_OFFSET_W:0] lane_end;
      lane_end = {1'b0, write_entry[lane].pos.offset} +
          (write_entry[lane].rvc ? (BLOCK_OFFSET_W + 1)'(2) : (BLOCK_OFFSET_W + 1)'(4));
      if (recovery_uq_squash_valid && pos_squashed(
              write_entry[lane].pos, recovery_uq_squash.pos
          )) begin
        write_valid[lane] = 1'b0;
      end
      // A path that delivered before the squash still marks the entry's
      // old end. A lane that ends at or before a continuation point drops
      // the mark. The lane that ends at a cut point, or runs across it,
      // takes it, because a point inside an instruction ends the block
      // after that instruction.
      if (mark_valid && (write_entry[lane].pos.ptr == mark_pos.ptr)) begin
        if (mark_continue) begin
          if (lane_end <= {1'b0, mark_pos.offset}) begin
            write_entry[lane].end_of_block = 1'b0;
          end
        end else if ((write_entry[lane].pos.offset < mark_pos.offset) &&
                     (lane_end >= {1'b0, mark_pos.offset})) begin
          write_entry[lane].end_of_block = 1'b1;
        end
      end
    end

    // What arrives from a discard until its restart squash is younger than
    // the restart point, so it is dropped. The write order check only learns
    // the new order from that squash.
    if (write_drop) begin
      write_valid = '0;
    end
  end

  // Point of the last squash, kept until a younger block is written
  assign mark_valid = recovery_uq_squash_valid || mark_valid_q;
  assign mark_continue = recovery_uq_squash_valid ? recovery_uq_continue : mark_continue_q;
  assign mark_pos = recovery_uq_squash_valid ? recovery_uq_squash.pos : mark_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
    end else if (recovery_uq_squash_valid) begin
      mark_valid_q <= 1'b1;
    end else if ((write_count != '0) && ftq_younger(last_written_ptr, mark_pos_q.ptr)) begin
      mark_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (recovery_uq_squash_valid) begin
      mark_pos_q <= recovery_uq_squash.pos;
      mark_continue_q <= recovery_uq_continue;
    end
  end

  // Lanes are packed from lane 0
  always_comb begin
    write_count = '0;
    last_written_ptr = write_entry[0].pos.ptr;
    last_written_end = write_entry[0].end_of_block;
    last_written_next = '0;
    for (int lane = 0; lane < UQ_WRITE_WIDTH; lane++) begin
      if (write_valid[lane]) begin
        write_count = LANE_COUNT_W'(lane + 1);
        last_written_ptr = write_entry[lane].pos.ptr;
        last_written_end = write_entry[lane].end_of_block;
        last_written_next = {1'b0, write_entry[lane].pos.offset} +
            (write_entry[lane].rvc ? (BLOCK_OFFSET_W + 1)'(2) : (BLOCK_OFFSET_W + 1)'(4));
      end
    end
  end

  lth_uop_queue_order u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .squash_valid    (recovery_uq_squash_valid),
      .squash_ptr      (recovery_uq_squash.pos.ptr),
      .squash_continue (recovery_uq_continue),
      .squash_offset   (recovery_uq_squash.pos.offset),
      .write_valid     (write_count != '0),
      .first_ptr       (write_entry[0].pos.ptr),
      .last_ptr        (last_written_ptr),
      .last_end        (last_written_end),
      .last_next_offset(last_written_next),
      .in_order        (write_in_order),
      .probe_ptr       (uc_uq_entry_u2[0].pos.ptr),
      .probe_in_order  (uc_in_order)
  );

  // Write lane j goes to bank (tail + j) mod 8
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] write_lane;
      logic [ IDX_W-1:0] write_slot;
      write_lane = BANK_W'(b) - tail_slot[BANK_W-1:0];
      write_slot = tail_slot + IDX_W'(write_lane);
      bank_write[b] = (LANE_COUNT_W'(write_lane) < write_count);
      bank_write_row[b] = row_of(write_slot);
      bank_write_entry[b] = write_entry[write_lane];
    end
  end

  // FTQ index of each bank's write lane for either path, with the injected
  // flip. The queue reads the FTQ address table with these and picks the
  // path last, because the full write lanes wait for the accept, whose
  // fanout is too slow for the table read and the PC adds behind it.
  assign inject_entry_flip = inject_mask[ENTRY_W-1:0];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] write_lane;
      logic [FTQ_IDX_W-1:0] flip;
      write_lane = BANK_W'(b) - tail_slot[BANK_W-1:0];
      flip = bank_inject[b] ? inject_entry_flip.pos.ptr.idx : '0;
      bank_uc_idx[b] = uc_uq_entry_u2[write_lane].pos.ptr.idx ^ flip;
      bank_decode_idx[b] = flip;
      if (32'(write_lane) < DECODE_WIDTH) begin
        bank_decode_idx[b] = decode_uq_entry_d1[DECODE_LANE_W'(write_lane)].pos.ptr.idx ^ flip;
      end
    end
  end

  // Error injection goes to the first micro-op written after arming
  assign inject_request = ras_uq_inject.arm && (ras_uq_inject.array == ARRAY_UQ);

  always_comb begin
    inject_mask = '0;
    if (inject_in_range_q) begin
      inject_mask[inject_bit_q] = 1'b1;
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_inject[b] = inject_pending_q && inject_request && inject_in_range_q &&
          (BANK_W'(b) == tail_slot[BANK_W-1:0]);
      bank_write_word[b] = {^bank_write_entry[b], bank_write_entry[b]} ^
          (bank_inject[b] ? inject_mask : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_seen_q <= 1'b0;
      inject_pending_q <= 1'b0;
    end else begin
      inject_seen_q <= inject_request;
      if (inject_request && !inject_seen_q) begin
        inject_pending_q <= 1'b1;
      end else if ((write_count != '0) || !inject_request) begin
        inject_pending_q <= 1'b0;
      end
    end
  end

  // Done once, with the write that took the flip, or a cancel drops it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject_pending_q && inject_request && (write_count != '0);
    end
  end

  assign uq_ras_inject_done = inject_done_q;

  always_ff @(posedge clk) begin
    if (inject_request && !inject_seen_q) begin
      inject_bit_q <= INJECT_BIT_W'(ras_uq_inject.bit_index);
      inject_in_range_q <= (32'(ras_uq_inject.bit_index) < WORD_W);
    end
  end

endmodule

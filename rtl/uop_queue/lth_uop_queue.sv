// Micro-op queue between the delivery paths and rename
//
// Micro-ops are written in FTQ order, up to eight a cycle, into eight 1R1W
// register-file banks where slot i lives in bank i mod 8, so a group of
// consecutive slots never needs two ports of one bank. The read registers of
// the banks form the output stage: every cycle each bank that owns one of the
// next six slots reads it, or captures the write data when that slot is being
// written in the same cycle, so a micro-op written into an empty queue is at
// rename one cycle later. Slot positions are also kept in flops so a squash
// can trim the queue in the cycle it arrives.
module lth_uop_queue
  import lth_pkg::*;
#(
    parameter int unsigned DEPTH = UQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input lth_ctx_t recovery_uq_ctx,
    input logic recovery_uq_squash_valid,
    // A delivery-only squash is handled like any other
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_uq_squash,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          [DECODE_WIDTH-1:0] decode_uq_valid_d1,
    input  lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1,
    output logic                             uq_decode_ready_d1,
    input  logic          [    UC_WIDTH-1:0] uc_uq_valid_u2,
    input  lth_uq_entry_t [    UC_WIDTH-1:0] uc_uq_entry_u2,
    output logic                             uq_uc_ready_u2,

    output logic          [FTQ_IDX_W-1:0] uq_ftq_addr_idx_q[RENAME_WIDTH],
    input  lth_ftq_addr_t                 ftq_uq_addr_q    [RENAME_WIDTH],
    input  logic          [     XLEN-1:0] ftq_uq_fault_pc,

    output logic           uq_recovery_restart_valid,
    output lth_fetch_pos_t uq_recovery_restart_pos,

    output logic     [RENAME_WIDTH-1:0] uq_rename_valid,
    output lth_uop_t [RENAME_WIDTH-1:0] uq_rename_uop,
    input  logic                        rename_uq_ready,

    input lth_inject_t ras_uq_inject
);

  localparam int unsigned BANKS = UQ_WRITE_WIDTH;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned ENTRY_W = $bits(lth_uq_entry_t);
  localparam int unsigned WORD_W = ENTRY_W + 1;
  localparam int unsigned INJECT_BIT_W = $clog2(WORD_W + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(UQ_WRITE_WIDTH + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(RENAME_WIDTH + 1);

  // A block can hold up to eight micro-ops, so eight free slots are kept
  localparam int unsigned ROOM = BLOCK_MAX_INSTS;

  // Pointers and the output stage
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [OUT_COUNT_W-1:0] out_count_q;
  logic ready_q;
  lth_fetch_pos_t slot_pos_q[DEPTH];
  logic [BANKS-1:0] bypass_sel_q;
  logic [WORD_W-1:0] bypass_word_q[BANKS];

  lth_fetch_pos_t restart_pos_q;

  // Squash
  logic [PTR_W-1:0] count;
  logic [DEPTH-1:0] slot_occupied;
  logic [DEPTH-1:0] slot_squashed;
  logic [DEPTH-1:0] squash_boundary;
  logic [IDX_W-1:0] boundary_idx;
  logic [PTR_W-1:0] survivor_count;
  logic [OUT_COUNT_W-1:0] out_survivors;

  // Dequeue
  logic [OUT_COUNT_W-1:0] take_count;
  logic [OUT_COUNT_W-1:0] keep_count;
  logic [PTR_W-1:0] head_next;
  logic [PTR_W-1:0] stored_end;
  logic [PTR_W-1:0] stored_available;

  // Enqueue
  logic decode_accept;
  logic uc_accept;
  logic [UQ_WRITE_WIDTH-1:0] write_valid;
  lth_uq_entry_t [UQ_WRITE_WIDTH-1:0] write_entry;
  logic [LANE_COUNT_W-1:0] write_count;
  logic [PTR_W-1:0] tail_next;
  logic [PTR_W-1:0] count_next;
  logic [OUT_COUNT_W-1:0] out_count_next;
  lth_ftq_ptr_t last_written_ptr;
  logic last_written_end;
  // Only the bound checker reads this
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_in_order;
  /* verilator lint_on UNUSEDSIGNAL */
  logic uc_in_order;
  logic uc_first;

  // Banks
  logic [BANKS-1:0] bank_write;
  logic [ROW_W-1:0] bank_write_row[BANKS];
  lth_uq_entry_t bank_write_entry[BANKS];
  logic [WORD_W-1:0] bank_write_word[BANKS];
  logic [BANKS-1:0] bank_load;
  logic [BANKS-1:0] bank_bypass;
  logic [BANKS-1:0] bank_read;
  logic [ROW_W-1:0] bank_read_row[BANKS];
  lth_uq_entry_t bank_read_entry[BANKS];
  logic [BANKS-1:0] bank_read_parity_error;
  lth_uq_entry_t bank_out_entry[BANKS];
  logic [BANKS-1:0] bank_out_parity_error;

  // Output lanes
  lth_satp_mode_e fetch_mode;
  lth_uq_entry_t out_entry[RENAME_WIDTH];
  lth_fetch_pos_t restart_candidate;

  // Error injection
  logic inject_request;
  logic inject_seen_q;
  logic inject_pending_q;
  logic [INJECT_BIT_W-1:0] inject_bit_q;
  logic inject_in_range_q;
  logic [BANKS-1:0] bank_inject;
  // The pending flag clears on any write, so the banks' own report is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0] bank_inject_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] inject_mask;

  // Parity is stored now and acted on when the queue parity restart lands
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RENAME_WIDTH-1:0] uq_parity_error_q;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_W-1:0] row_of(logic [IDX_W-1:0] slot);
    return ROW_W'(slot >> BANK_W);
  endfunction

  // Squash trims the young end of the queue
  assign count = tail_q - head_q;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] distance;
      distance = IDX_W'(i) - head_q[IDX_W-1:0];
      slot_occupied[i] = (PTR_W'(distance) < count);
      slot_squashed[i] = recovery_uq_squash_valid && slot_occupied[i] &&
          pos_squashed(slot_pos_q[i], recovery_uq_squash.pos);
    end
  end

  always_comb begin
    boundary_idx = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] previous;
      previous = IDX_W'(i) - 1'b1;
      squash_boundary[i] = slot_squashed[i] &&
          !(slot_squashed[previous] && (IDX_W'(i) != head_q[IDX_W-1:0]));
      if (squash_boundary[i]) begin
        boundary_idx = boundary_idx | IDX_W'(i);
      end
    end
  end

  assign survivor_count = (|slot_squashed) ?
      PTR_W'(IDX_W'(boundary_idx - head_q[IDX_W-1:0])) : count;
  assign out_survivors = (survivor_count < PTR_W'(out_count_q)) ?
      OUT_COUNT_W'(survivor_count) : out_count_q;

  // Dequeue
  assign take_count = rename_uq_ready ? out_survivors : '0;
  assign keep_count = rename_uq_ready ? '0 : out_survivors;
  assign head_next = head_q + PTR_W'(take_count);

  // Enqueue. In a squash cycle only the lanes before the squash point are
  // written, behind the micro-ops the squash leaves.

  // The micro-op cache block goes first when it is the next one in FTQ order
  // and this cycle's squash leaves it something to write
  assign uc_first = uc_uq_valid_u2[0] && uc_in_order &&
      !(recovery_uq_squash_valid && pos_squashed(uc_uq_entry_u2[0].pos, recovery_uq_squash.pos));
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
      if (recovery_uq_squash_valid && pos_squashed(
              write_entry[lane].pos, recovery_uq_squash.pos
          )) begin
        write_valid[lane] = 1'b0;
      end
    end
  end

  // Lanes are packed from lane 0
  always_comb begin
    write_count = '0;
    last_written_ptr = write_entry[0].pos.ptr;
    last_written_end = write_entry[0].end_of_block;
    for (int lane = 0; lane < UQ_WRITE_WIDTH; lane++) begin
      if (write_valid[lane]) begin
        write_count = LANE_COUNT_W'(lane + 1);
        last_written_ptr = write_entry[lane].pos.ptr;
        last_written_end = write_entry[lane].end_of_block;
      end
    end
  end

  lth_uop_queue_order u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .squash_valid  (recovery_uq_squash_valid),
      .squash_ptr    (recovery_uq_squash.pos.ptr),
      .write_valid   (write_count != '0),
      .first_ptr     (write_entry[0].pos.ptr),
      .last_ptr      (last_written_ptr),
      .last_end      (last_written_end),
      .in_order      (write_in_order),
      .probe_ptr     (uc_uq_entry_u2[0].pos.ptr),
      .probe_in_order(uc_in_order)
  );

  assign stored_end = recovery_uq_squash_valid ? (head_q + survivor_count) : tail_q;
  assign tail_next = stored_end + PTR_W'(write_count);
  assign count_next = tail_next - head_next;
  assign out_count_next = (count_next > PTR_W'(RENAME_WIDTH)) ?
      OUT_COUNT_W'(RENAME_WIDTH) : OUT_COUNT_W'(count_next);
  assign stored_available = stored_end - head_next;

  // Bank ports. Write lane j goes to bank (tail + j) mod 8 and output lane k
  // comes from bank (head + k) mod 8.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] write_lane;
      logic [BANK_W-1:0] out_lane;
      logic [ IDX_W-1:0] write_slot;
      logic [ IDX_W-1:0] read_slot;

      write_lane = BANK_W'(b) - stored_end[BANK_W-1:0];
      write_slot = stored_end[IDX_W-1:0] + IDX_W'(write_lane);
      bank_write[b] = (LANE_COUNT_W'(write_lane) < write_count);
      bank_write_row[b] = row_of(write_slot);
      bank_write_entry[b] = write_entry[write_lane];

      out_lane = BANK_W'(b) - head_next[BANK_W-1:0];
      read_slot = head_next[IDX_W-1:0] + IDX_W'(out_lane);
      bank_load[b] = (OUT_COUNT_W'(out_lane) < out_count_next) &&
          (OUT_COUNT_W'(out_lane) >= keep_count);
      bank_bypass[b] = (PTR_W'(out_lane) >= stored_available);
      bank_read[b] = bank_load[b] && !bank_bypass[b];
      bank_read_row[b] = row_of(read_slot);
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
      bank_inject[b] = inject_pending_q && inject_in_range_q && (BANK_W'(b) == stored_end[BANK_W-1:0]);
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
      end else if (write_count != '0) begin
        inject_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inject_request && !inject_seen_q) begin
      inject_bit_q <= INJECT_BIT_W'(ras_uq_inject.bit_index);
      inject_in_range_q <= (32'(ras_uq_inject.bit_index) < WORD_W);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    lth_regfile_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(ENTRY_W)
    ) u_bank (
        .clk            (clk),
        .rd_en          (bank_read[b]),
        .rd_addr        (bank_read_row[b]),
        .rd_data        (bank_read_entry[b]),
        .rd_parity_error(bank_read_parity_error[b]),
        .wr_en          (bank_write[b]),
        .wr_addr        (bank_write_row[b]),
        .wr_data        (bank_write_entry[b]),
        .inject_arm     (bank_inject[b]),
        .inject_bit     (inject_bit_q),
        .inject_done    (bank_inject_done[b])
    );

    // Write data captured for a slot read in the cycle it is written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass_sel_q[b] <= 1'b0;
      end else if (bank_load[b]) begin
        bypass_sel_q[b] <= bank_bypass[b];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_load[b] && bank_bypass[b]) begin
        bypass_word_q[b] <= bank_write_word[b];
      end
    end

    assign bank_out_entry[b] = bypass_sel_q[b] ? bypass_word_q[b][ENTRY_W-1:0] : bank_read_entry[b];
    assign bank_out_parity_error[b] = bypass_sel_q[b] ? (^bypass_word_q[b]) :
        bank_read_parity_error[b];
  end

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      out_count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      head_q <= head_next;
      tail_q <= tail_next;
      out_count_q <= out_count_next;
      ready_q <= (PTR_W'(DEPTH) - count_next) >= PTR_W'(ROOM);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (bank_write[i%BANKS] && (bank_write_row[i%BANKS] == ROW_W'(i / BANKS))) begin
        slot_pos_q[i] <= bank_write_entry[i%BANKS].pos;
      end
    end
  end

  // Output lanes
  assign fetch_mode = ctx_mode(recovery_uq_ctx);

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_lane
    logic [BANK_W-1:0] bank;
    assign bank = head_q[BANK_W-1:0] + BANK_W'(k);
    assign out_entry[k] = bank_out_entry[bank];
    assign uq_parity_error_q[k] = (OUT_COUNT_W'(k) < out_count_q) && bank_out_parity_error[bank];
    // A squash withdraws its lanes in the squash cycle, so rename never sees
    // a micro-op after the squash point once the redirect has been taken
    assign uq_rename_valid[k] = (OUT_COUNT_W'(k) < out_count_q) &&
        !(recovery_uq_squash_valid && pos_squashed(
        out_entry[k].pos, recovery_uq_squash.pos
    ));
    assign uq_ftq_addr_idx_q[k] = out_entry[k].pos.ptr.idx;

    lth_uop_queue_lane u_lane (
        .entry   (out_entry[k]),
        .addr    (ftq_uq_addr_q[k]),
        .fault_pc(ftq_uq_fault_pc),
        .mode    (fetch_mode),
        .uop     (uq_rename_uop[k])
    );
  end

  // Restart point: the first micro-op rename has not taken
  always_comb begin
    lth_fetch_pos_t last_pos;
    logic last_end;
    logic last_rvc;
    last_pos = out_entry[0].pos;
    last_end = out_entry[0].end_of_block;
    last_rvc = out_entry[0].rvc;
    for (int k = 1; k < RENAME_WIDTH; k++) begin
      if (OUT_COUNT_W'(k) < take_count) begin
        last_pos = out_entry[k].pos;
        last_end = out_entry[k].end_of_block;
        last_rvc = out_entry[k].rvc;
      end
    end
    restart_candidate = restart_pos_q;
    if (take_count != '0) begin
      if (last_end) begin
        restart_candidate.ptr = last_pos.ptr + 1'b1;
        restart_candidate.offset = '0;
      end else begin
        restart_candidate.ptr = last_pos.ptr;
        restart_candidate.offset = last_pos.offset +
            (last_rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
      end
    end
    if (recovery_uq_squash_valid && pos_squashed(restart_candidate, recovery_uq_squash.pos)) begin
      restart_candidate = recovery_uq_squash.pos;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pos_q <= '0;
    end else begin
      restart_pos_q <= restart_candidate;
    end
  end

  // Held low until queue parity errors raise a restart
  assign uq_recovery_restart_valid = 1'b0;
  assign uq_recovery_restart_pos   = restart_pos_q;

endmodule

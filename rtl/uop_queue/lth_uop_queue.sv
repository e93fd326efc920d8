// Micro-op queue between the delivery paths and rename
//
// Micro-ops are written in FTQ order, up to eight a cycle, into eight 1R1W
// register-file banks where slot i lives in bank i mod 8. The output lanes
// are flops that hold whole micro-ops with their PCs. Behind them the bank
// read registers hold the next eight slots, and every cycle we pick the next
// six micro-ops from those registers or from the write lanes, read the FTQ
// address table and form the PCs, so a micro-op written into an empty queue
// is at rename one cycle later. A micro-op in the output lanes that fails
// its parity check, or whose FTQ fields were read with an error, is never
// offered. The queue drops it and everything younger, keeps the lanes in
// front of it, and the next cycle asks recovery to deliver again from there.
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
    input logic recovery_uq_continue,
    input logic recovery_uq_cut_pred_valid,
    input logic recovery_uq_cut_taken,
    input logic [VA_W-1:0] recovery_uq_cut_next_va,

    input  logic          [DECODE_WIDTH-1:0] decode_uq_valid_d1,
    input  lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1,
    output logic                             uq_decode_ready_d1,
    input  logic          [    UC_WIDTH-1:0] uc_uq_valid_u2,
    input  lth_uq_entry_t [    UC_WIDTH-1:0] uc_uq_entry_u2,
    output logic                             uq_uc_ready_u2,

    output logic          [FTQ_IDX_W-1:0] uq_ftq_addr_idx_q[RENAME_WIDTH],
    input  lth_ftq_addr_t                 ftq_uq_addr_q    [RENAME_WIDTH],
    input  logic          [     XLEN-1:0] ftq_uq_fault_pc,

    input logic recovery_uq_restart_valid,
    input logic [XLEN-1:0] recovery_uq_restart_va,
    input logic recovery_uq_cut_end,

    output logic                        uq_recovery_restart_valid,
    output lth_fetch_pos_t              uq_recovery_restart_pos,
    output lth_block_prior_t            uq_recovery_restart_prior,
    output logic             [VA_W-1:0] uq_recovery_restart_va,
    output logic                        uq_recovery_ftq_error_valid,
    output logic             [XLEN-1:0] uq_recovery_ftq_error_pc,

    output logic     [RENAME_WIDTH-1:0] uq_rename_valid,
    output lth_uop_t [RENAME_WIDTH-1:0] uq_rename_uop,
    input  logic                        rename_uq_ready,

    input lth_inject_t ras_uq_inject,
    output logic uq_ras_err_valid,
    output lth_err_report_t uq_ras_err,
    output logic uq_ras_inject_done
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

  // Pointers. Slots from head to fill sit in the output lanes, and the eight
  // slots from fill on in the bank read registers.
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] fill_q;
  logic [PTR_W-1:0] tail_q;
  logic [OUT_COUNT_W-1:0] out_count_q;
  logic ready_q;
  lth_fetch_pos_t slot_pos_q[DEPTH];
  logic [BANKS-1:0] bypass_sel_q;
  logic [WORD_W-1:0] bypass_word_q[BANKS];

  logic restart_raise_q;
  logic ftq_error_raise_q;

  // Output lanes
  lth_uop_t out_uop_q[RENAME_WIDTH];
  logic [RENAME_WIDTH-1:0] out_wrap_q;
  logic [RENAME_WIDTH-1:0] uq_parity_error_q;
  logic [RENAME_WIDTH-1:0] out_addr_error_q;
  lth_uq_entry_t out_entry_q[RENAME_WIDTH];
  logic [RENAME_WIDTH-1:0] out_gains_end;
  logic [RENAME_WIDTH-1:0] out_fetch_fault;
  logic [RENAME_WIDTH-1:0] out_mark;
  logic [RENAME_WIDTH-1:0] out_across;
  logic [RENAME_WIDTH-1:0] out_holds;
  // Read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RENAME_WIDTH-1:0] out_shown_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  lth_uop_t out_uop_shown[RENAME_WIDTH];
  lth_uq_entry_t out_entry_shown[RENAME_WIDTH];
  logic [RENAME_WIDTH-1:0] out_visible;
  logic [RENAME_WIDTH-1:0] out_reform;
  logic [OUT_COUNT_W-1:0] visible_count;

  // Dequeue checks
  logic [RENAME_WIDTH-1:0] out_occupied;
  logic [RENAME_WIDTH-1:0] out_bad;
  logic [RENAME_WIDTH-1:0] out_clean;
  logic discard;
  logic discard_ftq;
  logic write_drop;
  logic [OUT_COUNT_W-1:0] counted_count_q;
  logic [RENAME_WIDTH-1:0] out_counted;
  logic [OUT_COUNT_W-1:0] squash_keep_count;
  logic [OUT_COUNT_W-1:0] counted_base;
  logic [OUT_COUNT_W-1:0] counted_next;

  // Squash
  logic [PTR_W-1:0] count;
  logic [DEPTH-1:0] slot_occupied;
  logic [DEPTH-1:0] slot_squashed;
  logic [DEPTH-1:0] squash_boundary;
  logic [IDX_W-1:0] boundary_idx;
  logic [PTR_W-1:0] survivor_count;

  // Dequeue
  logic [OUT_COUNT_W-1:0] take_count;
  logic [OUT_COUNT_W-1:0] keep_count;
  logic [PTR_W-1:0] head_next;
  logic [PTR_W-1:0] stored_end;

  // Enqueue
  logic [LANE_COUNT_W-1:0] write_count;
  logic [PTR_W-1:0] tail_next;
  logic [PTR_W-1:0] count_next;
  // Only the bound checker reads this
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_in_order;
  /* verilator lint_on UNUSEDSIGNAL */

  // Banks
  logic [BANKS-1:0] bank_write;
  logic [ROW_W-1:0] bank_write_row[BANKS];
  lth_uq_entry_t bank_write_entry[BANKS];
  logic [WORD_W-1:0] bank_write_word[BANKS];
  logic uc_pick;
  logic [FTQ_IDX_W-1:0] bank_uc_idx[BANKS];
  logic [FTQ_IDX_W-1:0] bank_decode_idx[BANKS];
  logic [BANKS-1:0] bank_capture;
  logic [BANKS-1:0] bank_read;
  logic [ROW_W-1:0] bank_read_row[BANKS];
  lth_uq_entry_t bank_read_entry[BANKS];
  logic [BANKS-1:0] bank_read_parity_error;
  lth_uq_entry_t bank_out_entry[BANKS];
  logic [BANKS-1:0] bank_out_parity_error;

  // Next micro-ops: the window of eight slots from fill, then the six
  // oldest of them in order
  logic [PTR_W-1:0] stored_count;
  logic [BANKS-1:0] window_stored;
  logic [BANKS-1:0] window_valid;
  lth_uq_entry_t window_entry[BANKS];
  logic [BANKS-1:0] window_parity_error;
  lth_satp_mode_e fetch_mode;
  lth_uq_entry_t stream_entry[RENAME_WIDTH];
  lth_uop_t stream_uop[RENAME_WIDTH];
  logic [RENAME_WIDTH-1:0] stream_valid;
  logic [RENAME_WIDTH-1:0] stream_parity_error;
  logic [RENAME_WIDTH-1:0] stream_addr_error;

  // Output lanes of the next cycle
  logic [RENAME_WIDTH-1:0] out_load;
  lth_uop_t out_uop_next[RENAME_WIDTH];
  logic [RENAME_WIDTH-1:0] out_wrap_next;
  logic [RENAME_WIDTH-1:0] out_parity_error_next;
  logic [RENAME_WIDTH-1:0] out_addr_error_next;
  logic [RENAME_WIDTH-1:0] out_valid_next;
  logic [OUT_COUNT_W-1:0] out_count_next;
  logic [PTR_W-1:0] fill_next;

  // Error injection. Only the proof harness reads the pending flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic inject_pending_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [INJECT_BIT_W-1:0] inject_bit_q;
  logic [BANKS-1:0] bank_inject;
  // The pending flag clears on any write, so the banks' own report is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0] bank_inject_done;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_W-1:0] row_of(logic [IDX_W-1:0] slot);
    return ROW_W'(slot >> BANK_W);
  endfunction

  // Output lanes as queue entries
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      out_entry_q[k].pos.ptr.wrap = out_wrap_q[k];
      out_entry_q[k].pos.ptr.idx = out_uop_q[k].ftq_idx;
      out_entry_q[k].pos.offset = out_uop_q[k].offset;
      out_entry_q[k].rvc = out_uop_q[k].rvc;
      out_entry_q[k].raw = out_uop_q[k].raw;
      out_entry_q[k].end_of_block = out_uop_q[k].end_of_block;
      out_entry_q[k].dec = out_uop_q[k].dec;
      out_entry_q[k].exc = out_uop_q[k].exc;
      out_entry_q[k].exc_second_half = out_uop_q[k].exc_second_half;
    end
  end

  // Dequeue checks. A failing lane is taken as live whatever its position
  // says, because the position may be the bit that flipped.
  always_comb begin
    logic seen;
    seen = 1'b0;
    discard_ftq = 1'b0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      out_occupied[k] = OUT_COUNT_W'(k) < out_count_q;
      out_bad[k] = out_occupied[k] && (uq_parity_error_q[k] || out_addr_error_q[k]);
      if (out_bad[k] && !seen) begin
        discard_ftq = out_addr_error_q[k];
      end
      seen = seen || out_bad[k];
      out_clean[k] = !seen;
    end
  end

  assign discard = |out_bad;
  assign write_drop = discard || restart_raise_q || ftq_error_raise_q;

  // A squash in the entry of a lane in front of the point can move that
  // entry's end, and the lane was formed from the old prediction. A lane
  // that ends where a cut now ends the entry (a p2 or p3 override of a block
  // loaded in the override cycle) was formed as a fall-through, so we mark
  // it in place from the cut's direction and target. A lane that runs
  // across the cut is marked as a fall-through, as the lane former shows
  // such a lane. A lane already shown as the last one, falling through to
  // the point of a cut that is not taken, stays as it is, because rename
  // may hold it (the correction that ends an entry after an instruction an
  // override cut). Any other lane whose
  // mark may be wrong is withdrawn but keeps its slot, so fill steps back,
  // the bank reads the slot again and the lane reaches rename two cycles
  // later with a PC formed from the new prediction. Everything behind it is
  // younger than the squash point. A counted lane stays counted when it is
  // loaded again, because the count follows its slot.
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      logic [BLOCK_OFFSET_W:0] lane_end;
      logic in_entry;
      lane_end = {1'b0, out_entry_q[k].pos.offset} +
          (out_entry_q[k].rvc ? (BLOCK_OFFSET_W + 1)'(2) : (BLOCK_OFFSET_W + 1)'(4));
      in_entry = recovery_uq_squash_valid && out_occupied[k] &&
          (out_entry_q[k].pos.ptr == recovery_uq_squash.pos.ptr) &&
          !pos_squashed(out_entry_q[k].pos, recovery_uq_squash.pos);
      out_gains_end[k] = in_entry && !recovery_uq_continue && !out_entry_q[k].end_of_block &&
          (lane_end >= {1'b0, recovery_uq_squash.pos.offset});
      out_fetch_fault[k] = (out_entry_q[k].exc == EXC_PAGE_FAULT) ||
          (out_entry_q[k].exc == EXC_ACCESS_FAULT);
      out_across[k] = lane_end > {1'b0, recovery_uq_squash.pos.offset};
      out_mark[k] = out_gains_end[k] && recovery_uq_cut_pred_valid &&
          !out_fetch_fault[k];
      out_holds[k] = in_entry && !recovery_uq_continue && recovery_uq_cut_pred_valid &&
          !recovery_uq_cut_taken && out_entry_q[k].end_of_block && !out_uop_q[k].pred_taken &&
          !out_fetch_fault[k] && (lane_end == {1'b0, recovery_uq_squash.pos.offset});
      out_reform[k] = in_entry && (out_entry_q[k].end_of_block || out_gains_end[k]) &&
          !out_mark[k] && !out_holds[k];
    end
  end

  // Output lanes as rename sees them
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      out_uop_shown[k] = out_uop_q[k];
      out_entry_shown[k] = out_entry_q[k];
      if (out_mark[k]) begin
        out_uop_shown[k].end_of_block = 1'b1;
        out_uop_shown[k].pred_taken = recovery_uq_cut_taken && !out_across[k];
        out_entry_shown[k].end_of_block = 1'b1;
        if (recovery_uq_cut_taken && !out_across[k]) begin
          out_uop_shown[k].pred_next_pc = va_extend(recovery_uq_cut_next_va, fetch_mode);
        end
      end
    end
  end

  // A squash withdraws its lanes in the squash cycle, so rename never sees
  // a micro-op after the squash point once the redirect has been taken
  always_comb begin
    logic stop;
    stop = 1'b0;
    visible_count = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      stop = stop || out_reform[k];
      out_visible[k] = out_occupied[k] && out_clean[k] && !stop &&
          !(recovery_uq_squash_valid && pos_squashed(out_entry_q[k].pos, recovery_uq_squash.pos));
      if (out_visible[k]) begin
        visible_count = OUT_COUNT_W'(k + 1);
      end
    end
  end

  assign uq_rename_valid = out_visible;

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_rename
    assign uq_rename_uop[k]   = out_uop_shown[k];
    assign out_shown_taken[k] = out_uop_shown[k].pred_taken;
  end

  // Dequeue
  assign take_count = rename_uq_ready ? visible_count : '0;
  assign keep_count = rename_uq_ready ? '0 : visible_count;
  assign head_next = head_q + PTR_W'(take_count);

  // Squash trims the young end of the queue. Only the tail pointer waits for
  // this search, so the output lanes and the bank reads check the squash
  // point on their own few lanes instead.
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

  // Enqueue
  lth_uop_queue_write #(
      .DEPTH(DEPTH)
  ) u_write (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .recovery_uq_squash_valid(recovery_uq_squash_valid),
      .recovery_uq_squash      (recovery_uq_squash),
      .recovery_uq_continue    (recovery_uq_continue),
      .decode_uq_valid_d1      (decode_uq_valid_d1),
      .decode_uq_entry_d1      (decode_uq_entry_d1),
      .uq_decode_ready_d1      (uq_decode_ready_d1),
      .uc_uq_valid_u2          (uc_uq_valid_u2),
      .uc_uq_entry_u2          (uc_uq_entry_u2),
      .uq_uc_ready_u2          (uq_uc_ready_u2),
      .ready_q                 (ready_q),
      .write_drop              (write_drop),
      .tail_slot               (tail_q[IDX_W-1:0]),
      .write_count             (write_count),
      .write_in_order          (write_in_order),
      .bank_write              (bank_write),
      .bank_write_row          (bank_write_row),
      .bank_write_entry        (bank_write_entry),
      .bank_write_word         (bank_write_word),
      .uc_pick                 (uc_pick),
      .bank_uc_idx             (bank_uc_idx),
      .bank_decode_idx         (bank_decode_idx),
      .ras_uq_inject           (ras_uq_inject),
      .bank_inject             (bank_inject),
      .inject_bit_q            (inject_bit_q),
      .inject_pending_q        (inject_pending_q),
      .uq_ras_inject_done      (uq_ras_inject_done)
  );

  assign stored_end = discard ? (head_next + PTR_W'(keep_count)) :
      recovery_uq_squash_valid ? (head_q + survivor_count) : tail_q;
  assign tail_next = stored_end + PTR_W'(write_count);
  assign count_next = tail_next - head_next;


  // Bank b reads its slot among the eight from the next fill pointer. A slot
  // written in this cycle is captured from the write data instead, because
  // the bank would return the old word.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] read_lane;
      logic [ IDX_W-1:0] read_slot;
      logic [ PTR_W-1:0] write_distance;
      read_lane = BANK_W'(b) - fill_next[BANK_W-1:0];
      read_slot = fill_next[IDX_W-1:0] + IDX_W'(read_lane);
      bank_read_row[b] = row_of(read_slot);
      write_distance = tail_q + PTR_W'(BANK_W'(BANK_W'(b) - tail_q[BANK_W-1:0])) - fill_next;
      bank_capture[b] = bank_write[b] && (write_distance < PTR_W'(BANKS));
      bank_read[b] = !bank_capture[b];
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

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass_sel_q[b] <= 1'b0;
      end else begin
        bypass_sel_q[b] <= bank_capture[b];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_capture[b]) begin
        bypass_word_q[b] <= bank_write_word[b];
      end
    end

    assign bank_out_entry[b] = bypass_sel_q[b] ? bypass_word_q[b][ENTRY_W-1:0] : bank_read_entry[b];
    assign bank_out_parity_error[b] = bypass_sel_q[b] ? (^bypass_word_q[b]) :
        bank_read_parity_error[b];
  end

  // Window: a slot already stored comes from its read register, the next
  // ones from the write lanes of this cycle
  assign stored_count = tail_q - fill_q;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] window_lane;
      window_lane = BANK_W'(b) - fill_q[BANK_W-1:0];
      window_stored[b] = (PTR_W'(window_lane) < stored_count);
      window_valid[b] = window_stored[b] || bank_write[b];
      window_entry[b] = window_stored[b] ? bank_out_entry[b] : bank_write_word[b][ENTRY_W-1:0];
      window_parity_error[b] = window_stored[b] ? bank_out_parity_error[b] : ^bank_write_word[b];
    end
  end

  // The next six micro-ops and their PCs
  assign fetch_mode = ctx_mode(recovery_uq_ctx);

  for (genvar i = 0; i < RENAME_WIDTH; i++) begin : g_stream
    logic [BANK_W-1:0] bank;
    assign bank = fill_q[BANK_W-1:0] + BANK_W'(i);
    assign stream_entry[i] = window_entry[bank];
    assign stream_parity_error[i] = window_parity_error[bank];
    assign stream_valid[i] = window_valid[bank] && !(recovery_uq_squash_valid && pos_squashed(
        stream_entry[i].pos, recovery_uq_squash.pos
    ));
    // The index of a slot still being written comes from the write lanes of
    // both paths, so the table read does not wait for the accept
    assign uq_ftq_addr_idx_q[i] = window_stored[bank] ? bank_out_entry[bank].pos.ptr.idx :
        (uc_pick ? bank_uc_idx[bank] : bank_decode_idx[bank]);

    lth_uop_queue_lane u_lane (
        .entry   (stream_entry[i]),
        .addr    (ftq_uq_addr_q[i]),
        .fault_pc(ftq_uq_fault_pc),
        .mode    (fetch_mode),
        .uop     (stream_uop[i]),
        .error   (stream_addr_error[i])
    );
  end

  // Output lanes: lanes rename keeps stay, the others take the next
  // micro-ops in order. Lanes behind a squash point are never valid, since
  // everything younger is squashed too.
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      int unsigned source;
      // While rename holds its lanes, the next micro-ops fill in behind them
      source = rename_uq_ready ? k : (k - int'(out_count_q));
      out_load[k] = (OUT_COUNT_W'(k) >= keep_count);
      out_uop_next[k] = stream_uop[0];
      out_wrap_next[k] = stream_entry[0].pos.ptr.wrap;
      out_parity_error_next[k] = stream_parity_error[0];
      out_addr_error_next[k] = stream_addr_error[0];
      out_valid_next[k] = 1'b0;
      for (int i = 0; i < RENAME_WIDTH; i++) begin
        if (source == i) begin
          out_uop_next[k] = stream_uop[i];
          out_wrap_next[k] = stream_entry[i].pos.ptr.wrap;
          out_parity_error_next[k] = stream_parity_error[i];
          out_addr_error_next[k] = stream_addr_error[i];
          out_valid_next[k] = stream_valid[i];
        end
      end
      if (!out_load[k]) begin
        out_valid_next[k] = 1'b1;
      end
      if (discard && out_load[k]) begin
        out_valid_next[k] = 1'b0;
      end
    end
  end

  always_comb begin
    out_count_next = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (out_valid_next[k] && (out_count_next == OUT_COUNT_W'(k))) begin
        out_count_next = OUT_COUNT_W'(k + 1);
      end
    end
  end

  assign fill_next = head_next + PTR_W'(out_count_next);

  // Lanes kept through a discard have already moved the restart point. We
  // count them as slots from the head, so a counted lane that is withdrawn
  // and loaded again, or moves up when rename takes the lanes in front of
  // it, is still counted.
  always_comb begin
    squash_keep_count = OUT_COUNT_W'(RENAME_WIDTH);
    for (int k = RENAME_WIDTH - 1; k >= 0; k--) begin
      if (recovery_uq_squash_valid && out_occupied[k] &&
          pos_squashed(out_entry_q[k].pos, recovery_uq_squash.pos)) begin
        squash_keep_count = OUT_COUNT_W'(k);
      end
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      out_counted[k] = OUT_COUNT_W'(k) < counted_count_q;
    end
  end

  assign counted_base = discard ? visible_count :
      ((squash_keep_count < counted_count_q) ? squash_keep_count : counted_count_q);
  assign counted_next = (counted_base > take_count) ? (counted_base - take_count) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_count_q <= '0;
    end else begin
      counted_count_q <= counted_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (out_load[k]) begin
        out_uop_q[k] <= out_uop_next[k];
      end else if (out_mark[k]) begin
        out_uop_q[k] <= out_uop_shown[k];
      end
      if (out_load[k]) begin
        out_wrap_q[k] <= out_wrap_next[k];
        uq_parity_error_q[k] <= out_parity_error_next[k];
        out_addr_error_q[k] <= out_addr_error_next[k];
      end
    end
  end

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      fill_q <= '0;
      tail_q <= '0;
      out_count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      head_q <= head_next;
      fill_q <= fill_next;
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

  // Restart point and error report
  lth_uop_queue_restart #(
      .DEPTH(DEPTH)
  ) u_restart (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .recovery_uq_squash_valid   (recovery_uq_squash_valid),
      .recovery_uq_squash         (recovery_uq_squash),
      .recovery_uq_continue       (recovery_uq_continue),
      .recovery_uq_restart_valid  (recovery_uq_restart_valid),
      .recovery_uq_restart_va     (recovery_uq_restart_va),
      .recovery_uq_cut_end        (recovery_uq_cut_end),
      .out_entry                  (out_entry_shown),
      .out_uop                    (out_uop_shown),
      .out_occupied               (out_occupied),
      .out_counted                (out_counted),
      .uq_parity_error_q          (uq_parity_error_q),
      .take_count                 (take_count),
      .visible_count              (visible_count),
      .discard                    (discard),
      .discard_ftq                (discard_ftq),
      .head_slot                  (head_q[IDX_W-1:0]),
      .restart_raise_q            (restart_raise_q),
      .ftq_error_raise_q          (ftq_error_raise_q),
      .uq_recovery_restart_valid  (uq_recovery_restart_valid),
      .uq_recovery_restart_pos    (uq_recovery_restart_pos),
      .uq_recovery_restart_prior  (uq_recovery_restart_prior),
      .uq_recovery_restart_va     (uq_recovery_restart_va),
      .uq_recovery_ftq_error_valid(uq_recovery_ftq_error_valid),
      .uq_recovery_ftq_error_pc   (uq_recovery_ftq_error_pc),
      .uq_ras_err_valid           (uq_ras_err_valid),
      .uq_ras_err                 (uq_ras_err)
  );

endmodule

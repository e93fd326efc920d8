// Proof harness of the micro-op queue, bound into it for SymbiYosys
module lth_uop_queue_proof
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH       = UQ_DEPTH,
    localparam int unsigned IDX_W       = $clog2(DEPTH),
    localparam int unsigned PTR_W       = IDX_W + 1,
    localparam int unsigned ROWS        = DEPTH / UQ_WRITE_WIDTH,
    localparam int unsigned OUT_COUNT_W = $clog2(RENAME_WIDTH + 1),
    localparam int unsigned WORD_W      = $bits(lth_uq_entry_t) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic recovery_uq_squash_valid,
    input lth_squash_t recovery_uq_squash,
    input logic [DECODE_WIDTH-1:0] decode_uq_valid_d1,
    input lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1,
    input logic uq_decode_ready_d1,
    input logic [UC_WIDTH-1:0] uc_uq_valid_u2,
    input lth_uq_entry_t [UC_WIDTH-1:0] uc_uq_entry_u2,
    input logic uq_uc_ready_u2,
    input logic [RENAME_WIDTH-1:0] uq_rename_valid,
    input lth_uop_t [RENAME_WIDTH-1:0] uq_rename_uop,
    input logic rename_uq_ready,
    input lth_inject_t ras_uq_inject,
    input logic [PTR_W-1:0] head_q,
    input logic [PTR_W-1:0] tail_q,
    input logic [PTR_W-1:0] fill_q,
    input logic [UQ_WRITE_WIDTH-1:0] bank_write,
    input lth_uq_entry_t bank_out_entry[UQ_WRITE_WIDTH],
    input logic [OUT_COUNT_W-1:0] out_count_q,
    input logic inject_pending_q,
    input lth_fetch_pos_t slot_pos_q[DEPTH],
    input lth_uq_entry_t out_entry[RENAME_WIDTH],
    input logic [WORD_W-1:0] bank_mem_0[ROWS],
    input logic [WORD_W-1:0] bank_mem_1[ROWS],
    input logic [WORD_W-1:0] bank_mem_2[ROWS],
    input logic [WORD_W-1:0] bank_mem_3[ROWS],
    input logic [WORD_W-1:0] bank_mem_4[ROWS],
    input logic [WORD_W-1:0] bank_mem_5[ROWS],
    input logic [WORD_W-1:0] bank_mem_6[ROWS],
    input logic [WORD_W-1:0] bank_mem_7[ROWS],
    input lth_ftq_addr_t ftq_uq_addr_q[RENAME_WIDTH],
    input logic [RENAME_WIDTH-1:0] uq_parity_error_q,
    input logic [RENAME_WIDTH-1:0] out_addr_error_q,
    input logic [UQ_WRITE_WIDTH-1:0] bank_out_parity_error,
    input logic restart_raise_q,
    input logic ftq_error_raise_q,
    input logic [RENAME_WIDTH-1:0] out_reform
);

  localparam int unsigned LANES = UQ_WRITE_WIDTH;
  localparam int unsigned ROOM = BLOCK_MAX_INSTS;
  localparam int unsigned DRAIN_W = 4;
  localparam int unsigned REACH_W = DRAIN_W + IDX_W;
  // Ready cycles a live micro-op can wait: the queue ahead of it drains six a cycle
  localparam int unsigned DRAIN_LIMIT = (DEPTH - 1) / RENAME_WIDTH;
  // Raw bits that mark the two watched micro-ops, each on at most one
  // micro-op written
  localparam int unsigned EARLY_TAG = 0;
  localparam int unsigned LATE_TAG = 1;

  // Free choices of the solver
  (* anyseq *) lth_ftq_ptr_t window_start;
  (* anyseq *) logic window_jump;

  // Reset in the first cycle only. The proof needs a known first state, so
  // this flop alone relies on its initial value.
  logic started_q = 1'b0;

  // Write side
  logic decode_write;
  logic uc_write;
  logic write;
  logic [LANES-1:0] write_valid;
  logic [LANES-1:0] write_kept;
  lth_uq_entry_t [LANES-1:0] write_entry;
  lth_fetch_pos_t [LANES-1:0] write_pos;
  logic [LANES-1:0] write_early;
  logic [LANES-1:0] write_late;
  logic group_in_order;
  logic group_in_window;
  logic bound_valid;
  logic bound_inclusive;
  lth_fetch_pos_t bound_pos;
  logic first_after_bound;
  logic squash_in_window;

  // FTQ window. Its base is an FTQ head that only passes blocks rename has
  // taken, because the age compare of FTQ pointers means nothing across a
  // wider span.
  lth_ftq_ptr_t window_base_q;
  lth_fetch_pos_t [RENAME_WIDTH-1:0] out_pos;
  logic [RENAME_WIDTH-1:0] out_taken;
  lth_ftq_ptr_t taken_ptr;

  // Watched micro-ops
  logic [RENAME_WIDTH-1:0] out_early;
  logic [RENAME_WIDTH-1:0] out_late;
  logic early_idle;
  logic early_live;
  lth_fetch_pos_t early_pos;
  logic [RENAME_WIDTH-1:0] early_take;
  logic [DRAIN_W-1:0] early_drain;
  logic late_idle;
  logic late_live;
  lth_fetch_pos_t late_pos;
  logic [RENAME_WIDTH-1:0] late_take;
  logic [DRAIN_W-1:0] late_drain;
  logic late_after_early;
  logic late_squashed;
  logic late_survives;
  logic live_in_order;

  // Queue contents seen by the inductive invariants
  logic [PTR_W-1:0] occupancy;
  lth_uq_entry_t stored[DEPTH];
  logic [DEPTH-1:0] stored_odd;
  logic [LANES-1:0] window_parity_clear;
  logic [RENAME_WIDTH-1:0] out_flags_clear;
  logic [DEPTH-1:0] occupied;
  logic [IDX_W-1:0] distance[DEPTH];
  logic [IDX_W-1:0] newest_slot;
  logic [DEPTH-1:0] early_slots;
  logic [DEPTH-1:0] late_slots;
  logic [OUT_COUNT_W-1:0] out_expected;
  logic bound_in_window;
  logic bound_is_newest;
  logic [RENAME_WIDTH-1:0] out_matches;
  logic [PTR_W-1:0] window_stored;
  logic [LANES-1:0] window_matches;
  logic [DEPTH-1:0] slot_in_window;
  logic [DEPTH-1:0] slot_sorted;
  logic [DEPTH-1:0] slot_early_fits;
  logic [DEPTH-1:0] slot_late_fits;

  function automatic logic pos_after(lth_fetch_pos_t a, lth_fetch_pos_t b);
    return ftq_younger(a.ptr, b.ptr) || ((a.ptr == b.ptr) && (a.offset > b.offset));
  endfunction

  function automatic logic in_window(lth_ftq_ptr_t ptr, lth_ftq_ptr_t base);
    lth_ftq_ptr_t span;
    span = ptr - base;
    return !span.wrap;
  endfunction

  // A micro-op with this many ready cycles behind it and this many slots
  // ahead of it still leaves within the drain limit
  function automatic logic drain_fits(logic [DRAIN_W-1:0] drain, logic [IDX_W-1:0] ahead);
    return (REACH_W'(drain) * REACH_W'(RENAME_WIDTH) + REACH_W'(ahead)) <= REACH_W'(DEPTH - 1);
  endfunction

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Accepted write group and write bound
  lth_uop_queue_ref u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .squash_valid     (recovery_uq_squash_valid),
      .squash_pos       (recovery_uq_squash.pos),
      .decode_valid     (decode_uq_valid_d1),
      .decode_entry     (decode_uq_entry_d1),
      .decode_ready     (uq_decode_ready_d1),
      .uc_valid         (uc_uq_valid_u2),
      .uc_entry         (uc_uq_entry_u2),
      .uc_ready         (uq_uc_ready_u2),
      .decode_write     (decode_write),
      .uc_write         (uc_write),
      .write_valid      (write_valid),
      .write_kept       (write_kept),
      .write_entry      (write_entry),
      .group_in_order   (group_in_order),
      .bound_valid      (bound_valid),
      .bound_inclusive  (bound_inclusive),
      .bound_pos        (bound_pos),
      .first_after_bound(first_after_bound)
  );

  assign write = decode_write || uc_write;

  always_comb begin
    group_in_window = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      write_pos[lane]   = write_entry[lane].pos;
      write_early[lane] = write_kept[lane] && write_entry[lane].raw[EARLY_TAG];
      write_late[lane]  = write_kept[lane] && write_entry[lane].raw[LATE_TAG];
      if (write_valid[lane] && !in_window(write_entry[lane].pos.ptr, window_base_q)) begin
        group_in_window = 1'b0;
      end
    end
  end

  assign squash_in_window = in_window(recovery_uq_squash.pos.ptr, window_base_q);

  // Rename lanes with their full FTQ pointer, rebuilt inside the window
  always_comb begin
    taken_ptr = window_base_q;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      out_pos[k].ptr = window_base_q + lth_ftq_ptr_t'({1'b0, uq_rename_uop[k].ftq_idx -
                                                       window_base_q.idx});
      out_pos[k].offset = uq_rename_uop[k].offset;
      out_taken[k] = rename_uq_ready && uq_rename_valid[k] && !(recovery_uq_squash_valid &&
          pos_squashed(out_pos[k], recovery_uq_squash.pos));
      out_early[k] = uq_rename_valid[k] && uq_rename_uop[k].raw[EARLY_TAG];
      out_late[k] = uq_rename_valid[k] && uq_rename_uop[k].raw[LATE_TAG];
      if (out_taken[k]) begin
        taken_ptr = out_pos[k].ptr;
      end
    end
  end

  // The FTQ head may move up to the block of any micro-op rename took
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_base_q <= window_start;
    end else if (window_jump) begin
      window_base_q <= taken_ptr;
    end
  end

  // Watched micro-ops
  lth_uop_queue_token #(
      .DRAIN_W(DRAIN_W)
  ) u_early (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (1'b0),
      .write_hit   (write_early),
      .write_pos   (write_pos),
      .squash_valid(recovery_uq_squash_valid),
      .squash_pos  (recovery_uq_squash.pos),
      .out_hit     (out_early),
      .rename_ready(rename_uq_ready),
      .idle        (early_idle),
      .live        (early_live),
      .pos         (early_pos),
      .take        (early_take),
      .drain       (early_drain)
  );

  lth_uop_queue_token #(
      .DRAIN_W(DRAIN_W)
  ) u_late (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (1'b0),
      .write_hit   (write_late),
      .write_pos   (write_pos),
      .squash_valid(recovery_uq_squash_valid),
      .squash_pos  (recovery_uq_squash.pos),
      .out_hit     (out_late),
      .rename_ready(rename_uq_ready),
      .idle        (late_idle),
      .live        (late_live),
      .pos         (late_pos),
      .take        (late_take),
      .drain       (late_drain)
  );

  assign late_after_early = (early_take & (late_take - 1'b1)) != '0;
  assign late_squashed = late_live && recovery_uq_squash_valid && pos_squashed(
      late_pos, recovery_uq_squash.pos
  );
  assign late_survives = late_live && recovery_uq_squash_valid && !late_squashed &&
      (occupancy != '0) && bound_valid && pos_squashed(
      bound_pos, recovery_uq_squash.pos
  );
  assign live_in_order = !(early_live && late_live) || pos_after(late_pos, early_pos);

  // Slot i lives in row i / 8 of bank i mod 8
  assign occupancy = tail_q - head_q;
  assign newest_slot = tail_q[IDX_W-1:0] - 1'b1;
  assign out_expected = (occupancy > PTR_W'(RENAME_WIDTH)) ?
      OUT_COUNT_W'(RENAME_WIDTH) : OUT_COUNT_W'(occupancy);

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      stored_odd[row*LANES+0] = ^bank_mem_0[row];
      stored_odd[row*LANES+1] = ^bank_mem_1[row];
      stored_odd[row*LANES+2] = ^bank_mem_2[row];
      stored_odd[row*LANES+3] = ^bank_mem_3[row];
      stored_odd[row*LANES+4] = ^bank_mem_4[row];
      stored_odd[row*LANES+5] = ^bank_mem_5[row];
      stored_odd[row*LANES+6] = ^bank_mem_6[row];
      stored_odd[row*LANES+7] = ^bank_mem_7[row];
    end
  end

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      stored[row*LANES+0] = bank_mem_0[row][WORD_W-2:0];
      stored[row*LANES+1] = bank_mem_1[row][WORD_W-2:0];
      stored[row*LANES+2] = bank_mem_2[row][WORD_W-2:0];
      stored[row*LANES+3] = bank_mem_3[row][WORD_W-2:0];
      stored[row*LANES+4] = bank_mem_4[row][WORD_W-2:0];
      stored[row*LANES+5] = bank_mem_5[row][WORD_W-2:0];
      stored[row*LANES+6] = bank_mem_6[row][WORD_W-2:0];
      stored[row*LANES+7] = bank_mem_7[row][WORD_W-2:0];
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] next;
      next = IDX_W'(i + 1);
      distance[i] = IDX_W'(i) - head_q[IDX_W-1:0];
      occupied[i] = PTR_W'(distance[i]) < occupancy;
      early_slots[i] = stored[i].raw[EARLY_TAG];
      late_slots[i] = stored[i].raw[LATE_TAG];
      slot_in_window[i] = in_window(slot_pos_q[i].ptr, window_base_q);
      slot_sorted[i] = !occupied[IDX_W'(next)] || (next == head_q[IDX_W-1:0]) ||
          pos_after(slot_pos_q[IDX_W'(next)], slot_pos_q[i]);
      slot_early_fits[i] = early_live && (slot_pos_q[i] == early_pos) &&
          drain_fits(early_drain, distance[i]);
      slot_late_fits[i] = late_live && (slot_pos_q[i] == late_pos) &&
          drain_fits(late_drain, distance[i]);
    end
  end

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      lth_uq_entry_t expected;
      expected = stored[IDX_W'(head_q[IDX_W-1:0]+IDX_W'(k))];
      out_matches[k] = (out_entry[k].pos == expected.pos) &&
          (out_entry[k].raw[EARLY_TAG] == expected.raw[EARLY_TAG]) &&
          (out_entry[k].raw[LATE_TAG] == expected.raw[LATE_TAG]);
    end
  end

  // Without injection every stored word, read word and output lane passes
  // its check
  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      logic [PTR_W-1:0] lane;
      lane = PTR_W'(IDX_W'(b) - IDX_W'(fill_q[IDX_W-1:0])) & PTR_W'(LANES - 1);
      window_parity_clear[b] = (lane >= tail_q - fill_q) || !bank_out_parity_error[b];
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      out_flags_clear[k] = (OUT_COUNT_W'(k) >= out_count_q) ||
          (!uq_parity_error_q[k] && !out_addr_error_q[k]);
    end
  end

  // Bank read registers hold the stored slots among the eight from fill
  assign window_stored = tail_q - fill_q;

  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      logic [PTR_W-1:0] lane;
      lth_uq_entry_t expected;
      lane = PTR_W'(IDX_W'(b) - IDX_W'(fill_q[IDX_W-1:0])) & PTR_W'(LANES - 1);
      expected = stored[IDX_W'(fill_q[IDX_W-1:0]+IDX_W'(lane))];
      window_matches[b] = (lane >= window_stored) ||
          ((bank_out_entry[b].pos == expected.pos) &&
           (bank_out_entry[b].raw[EARLY_TAG] == expected.raw[EARLY_TAG]) &&
           (bank_out_entry[b].raw[LATE_TAG] == expected.raw[LATE_TAG]));
    end
  end

  assign bound_in_window = in_window(bound_pos.ptr, window_base_q);
  assign bound_is_newest = bound_inclusive ? pos_after(
      bound_pos, slot_pos_q[newest_slot]
  ) : (slot_pos_q[newest_slot] == bound_pos);

  // Input rules
  always_comb begin
    assume (rst_n == started_q);
  end

  m_decode_packed :
  assume property (@(posedge clk) (decode_uq_valid_d1 & (decode_uq_valid_d1 + 1'b1)) == '0);

  m_uc_packed :
  assume property (@(posedge clk) (uc_uq_valid_u2 & (uc_uq_valid_u2 + 1'b1)) == '0);

  m_one_path :
  assume property (@(posedge clk) !(decode_write && uc_write));

  m_no_inject :
  assume property (@(posedge clk) !ras_uq_inject.arm);

  // Errors are left to simulation: the FTQ fields always pass their check
  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_no_ftq_error
    m_no_ftq_error :
    assume property (@(posedge clk) !ftq_uq_addr_q[k].error);
  end

  m_group_in_order :
  assume property (@(posedge clk) !write || group_in_order);

  m_group_in_window :
  assume property (@(posedge clk) !write || group_in_window);

  m_ftq_order :
  assume property (@(posedge clk) !write || first_after_bound);

  m_squash_in_window :
  assume property (@(posedge clk) !recovery_uq_squash_valid || squash_in_window);

  // A lane that the queue forms again after a squash is left to the unit
  // testbench
  m_no_reform :
  assume property (@(posedge clk) out_reform == '0);

  m_early_once :
  assume property (@(posedge clk)
    (write_early == '0) || (early_idle && late_idle && ((write_early & (write_early - 1'b1)) == '0)));

  m_late_once :
  assume property (@(posedge clk)
    (write_late == '0) || (late_idle && ((write_late & (write_late - 1'b1)) == '0)));

  m_early_before_late :
  assume property (@(posedge clk) (write_early & ~(write_late - 1'b1)) == '0);

  // Order, loss and duplication of the watched micro-ops
  a_early_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (early_take == '0) || (early_live && ((early_take & (early_take - 1'b1)) == '0)));

  a_late_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (late_take == '0) || (late_live && ((late_take & (late_take - 1'b1)) == '0)));

  a_late_after_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    (late_take == '0) || !early_live || late_after_early);

  a_early_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
    !early_live || (early_drain <= DRAIN_W'(DRAIN_LIMIT)));

  a_late_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
    !late_live || (late_drain <= DRAIN_W'(DRAIN_LIMIT)));

  // Queue invariants
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= PTR_W'(DEPTH));

  a_ready_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(uq_decode_ready_d1 || uq_uc_ready_u2) || ((PTR_W'(DEPTH) - occupancy) >= PTR_W'(ROOM)));

  a_write_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write == '0) || write);

  a_rename_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (uq_rename_valid & (uq_rename_valid + 1'b1)) == '0);

  a_quiet_in_reset :
  assert property (@(posedge clk)
    rst_n || (!uq_decode_ready_d1 && !uq_uc_ready_u2 && (uq_rename_valid == '0)));

  // Inductive invariants: the output register, the stored slots and the
  // watched micro-ops agree
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_count_q == out_expected);

  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q == head_q + PTR_W'(out_count_q));

  a_window_matches :
  assert property (@(posedge clk) disable iff (!rst_n) window_matches == '1);

  a_window_parity :
  assert property (@(posedge clk) disable iff (!rst_n) window_parity_clear == '1);

  a_out_flags_clear :
  assert property (@(posedge clk) disable iff (!rst_n) out_flags_clear == '1);

  a_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) !restart_raise_q && !ftq_error_raise_q);

  a_no_inject_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !inject_pending_q);

  a_bound_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !bound_valid || bound_in_window);

  a_bound_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (occupancy == '0) || (bound_valid && bound_is_newest));

  a_early_before_late_live :
  assert property (@(posedge clk) disable iff (!rst_n) live_in_order);

  a_early_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    !early_live || ((occupied & early_slots) != '0));

  a_late_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    !late_live || ((occupied & late_slots) != '0));

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_out
    a_out_matches_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      (OUT_COUNT_W'(k) >= out_count_q) || out_matches[k]);
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    a_slot_pos :
    assert property (@(posedge clk) disable iff (!rst_n)
      !occupied[i] || (stored[i].pos == slot_pos_q[i]));

    a_slot_parity :
    assert property (@(posedge clk) disable iff (!rst_n) !occupied[i] || !stored_odd[i]);

    a_slot_in_window :
    assert property (@(posedge clk) disable iff (!rst_n) !occupied[i] || slot_in_window[i]);

    a_slot_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) !occupied[i] || slot_sorted[i]);

    a_slot_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(occupied[i] && early_slots[i]) || slot_early_fits[i]);

    a_slot_late :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(occupied[i] && late_slots[i]) || slot_late_fits[i]);
  end

  // Reachability of the interesting cases
  c_late_after_early_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) (late_take != '0) && late_after_early);

  c_late_after_early_earlier_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    (late_take != '0) && !early_live && !early_idle);

  c_late_survives_squash :
  cover property (@(posedge clk) disable iff (!rst_n) late_survives);

  c_write_in_squash :
  cover property (@(posedge clk) disable iff (!rst_n)
    recovery_uq_squash_valid && (write_kept != '0) && (write_kept != write_valid));

  c_late_squashed :
  cover property (@(posedge clk) disable iff (!rst_n) late_squashed);

  // A small queue takes a single decode group, which rename takes at once
  if (DEPTH - ROOM + DECODE_WIDTH > RENAME_WIDTH) begin : g_wait_cover
    c_late_waits :
    cover property (@(posedge clk) disable iff (!rst_n)
      late_live && (late_drain == DRAIN_W'(DRAIN_LIMIT)));
  end

  c_window_wraps :
  cover property (@(posedge clk) disable iff (!rst_n)
    late_live && (late_pos.ptr.wrap != window_base_q.wrap) &&
      (early_pos.ptr.wrap == window_base_q.wrap));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    occupancy == PTR_W'(DEPTH - ROOM + DECODE_WIDTH));

endmodule

bind lth_uop_queue lth_uop_queue_proof #(
    .DEPTH(DEPTH)
) u_lth_uop_queue_proof (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .recovery_uq_squash_valid(recovery_uq_squash_valid),
    .recovery_uq_squash      (recovery_uq_squash),
    .decode_uq_valid_d1      (decode_uq_valid_d1),
    .decode_uq_entry_d1      (decode_uq_entry_d1),
    .uq_decode_ready_d1      (uq_decode_ready_d1),
    .uc_uq_valid_u2          (uc_uq_valid_u2),
    .uc_uq_entry_u2          (uc_uq_entry_u2),
    .uq_uc_ready_u2          (uq_uc_ready_u2),
    .uq_rename_valid         (uq_rename_valid),
    .uq_rename_uop           (uq_rename_uop),
    .rename_uq_ready         (rename_uq_ready),
    .ras_uq_inject           (ras_uq_inject),
    .head_q                  (head_q),
    .tail_q                  (tail_q),
    .fill_q                  (fill_q),
    .bank_write              (bank_write),
    .bank_out_entry          (bank_out_entry),
    .out_count_q             (out_count_q),
    .inject_pending_q        (inject_pending_q),
    .slot_pos_q              (slot_pos_q),
    .out_entry               (out_entry_q),
    .bank_mem_0              (g_bank[0].u_bank.mem),
    .bank_mem_1              (g_bank[1].u_bank.mem),
    .bank_mem_2              (g_bank[2].u_bank.mem),
    .bank_mem_3              (g_bank[3].u_bank.mem),
    .bank_mem_4              (g_bank[4].u_bank.mem),
    .bank_mem_5              (g_bank[5].u_bank.mem),
    .bank_mem_6              (g_bank[6].u_bank.mem),
    .bank_mem_7              (g_bank[7].u_bank.mem),
    .ftq_uq_addr_q           (ftq_uq_addr_q),
    .uq_parity_error_q       (uq_parity_error_q),
    .out_addr_error_q        (out_addr_error_q),
    .bank_out_parity_error   (bank_out_parity_error),
    .restart_raise_q         (restart_raise_q),
    .ftq_error_raise_q       (ftq_error_raise_q),
    .out_reform              (out_reform)
);

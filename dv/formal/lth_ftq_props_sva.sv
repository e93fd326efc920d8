// FTQ order, progress and pointer checks for simulation, the concurrent form
// of the formal proof's properties
module lth_ftq_props_sva
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH = FTQ_DEPTH,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input lth_ftq_ptr_t ftq_recovery_head,
    input logic recovery_ftq_commit_valid,
    input logic recovery_ftq_restore_valid,
    input logic recovery_ftq_cut_valid,
    input lth_fetch_pos_t recovery_ftq_cut_pos,
    input logic recovery_ftq_cut_pred_valid,
    input logic [BLOCK_OFFSET_W-1:0] recovery_ftq_cut_end,
    input logic recovery_ftq_rewind_valid,
    input lth_fetch_pos_t recovery_ftq_rewind_pos,

    input logic ftq_fag_alloc_ready,
    input lth_ftq_ptr_t ftq_fag_alloc_ptr,
    input logic fag_ftq_alloc_valid_p0,

    input logic ftq_icache_req_valid_f0,
    input lth_ftq_ptr_t ftq_icache_req_ptr_f0,
    input logic [BLOCK_OFFSET_W-1:0] ftq_icache_req_begin_f0,
    input logic icache_ftq_req_ready_f0,
    input logic ftq_icache_prefetch_valid,

    input logic ftq_pred_update_valid,
    input lth_ftq_ptr_t ftq_pred_update_ptr,

    input logic [IDX_W:0] tail_q,
    input logic [IDX_W:0] fetch_q,
    input logic [IDX_W:0] prefetch_q,
    input logic [IDX_W:0] head_q,
    input logic [IDX_W:0] head_seen_q,
    input logic [IDX_W:0] release_q
);

  localparam int unsigned WAIT_W = 8;
  localparam int unsigned FETCH_LIMIT = DEPTH - 1;
  localparam int unsigned UPDATE_LIMIT = DEPTH;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned FIRST_SKIP = 2;
  localparam int unsigned GAP_MAX = 8;

  typedef logic [IDX_W:0] ptr_t;

  ptr_t head_ref;
  ptr_t head_before;
  ptr_t tail_ref;
  ptr_t update_ref;
  ptr_t frontier_ptr;
  logic [BLOCK_OFFSET_W-1:0] frontier_offset;
  ptr_t cut_ptr;
  ptr_t rewind_ptr;
  ptr_t tail_after_cut;
  ptr_t expected_fetch_ptr;
  logic [BLOCK_OFFSET_W-1:0] expected_fetch_offset;
  logic cut_held;
  logic cut_extend;

  ptr_t fetch_ptr;
  ptr_t update_ptr;
  lth_ftq_ptr_t alloc_ptr_port;
  lth_ftq_ptr_t head_port;
  logic alloc;
  logic fetch_fire;
  logic squash_cycle;
  ptr_t cut_age;
  ptr_t frontier_age;
  ptr_t rewind_age;

  // Allocation count and the picks
  logic [COUNT_W-1:0] allocated_q;
  logic [COUNT_W-1:0] early_pick_q;
  logic [COUNT_W-1:0] late_pick_q;
  logic [COUNT_W-1:0] gap_q;
  logic restart;

  logic early_alloc;
  logic late_alloc;
  logic early_update;
  logic late_update;
  logic early_handed;
  logic late_handed;
  logic early_fetch_step;
  logic late_fetch_step;

  logic early_held;
  logic early_committed;
  ptr_t early_ptr;
  logic [WAIT_W-1:0] early_fetch_wait;
  logic [WAIT_W-1:0] early_update_wait;
  logic late_idle;
  logic late_held;
  logic late_committed;
  ptr_t late_ptr;
  logic [WAIT_W-1:0] late_fetch_wait;
  logic [WAIT_W-1:0] late_update_wait;
  // Only the formal harness needs these token outputs
  /* verilator lint_off UNUSEDSIGNAL */
  logic early_idle;
  logic early_removed;
  logic late_removed;
  /* verilator lint_on UNUSEDSIGNAL */

  ptr_t head_age;
  ptr_t head_seen_age;
  ptr_t fetch_age;
  ptr_t prefetch_age;
  ptr_t tail_age;

  function automatic ptr_t to_ptr(lth_ftq_ptr_t ptr);
    return {ptr.wrap, ptr.idx[IDX_W-1:0]};
  endfunction

  function automatic lth_ftq_ptr_t from_ptr(ptr_t ptr);
    lth_ftq_ptr_t result;
    result.wrap = ptr[IDX_W];
    result.idx  = FTQ_IDX_W'(ptr[IDX_W-1:0]);
    return result;
  endfunction

  assign alloc = fag_ftq_alloc_valid_p0;
  assign fetch_fire = ftq_icache_req_valid_f0 && icache_ftq_req_ready_f0;
  assign fetch_ptr = to_ptr(ftq_icache_req_ptr_f0);
  assign update_ptr = to_ptr(ftq_pred_update_ptr);
  assign squash_cycle = recovery_ftq_cut_valid || recovery_ftq_rewind_valid;

  lth_ftq_ref #(
      .DEPTH(DEPTH)
  ) u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit         (recovery_ftq_commit_valid),
      .cut_valid      (recovery_ftq_cut_valid),
      .cut_pos        (recovery_ftq_cut_pos),
      .cut_pred_valid (recovery_ftq_cut_pred_valid),
      .cut_pred_end   (recovery_ftq_cut_end),
      .rewind_valid   (recovery_ftq_rewind_valid),
      .rewind_pos     (recovery_ftq_rewind_pos),
      .alloc          (alloc),
      .fetch_fire     (fetch_fire),
      .update_valid   (ftq_pred_update_valid),
      .head           (head_ref),
      .head_before    (head_before),
      .tail           (tail_ref),
      .update_ptr     (update_ref),
      .frontier_ptr   (frontier_ptr),
      .frontier_offset(frontier_offset),
      .cut_held       (cut_held),
      .cut_extend     (cut_extend),
      .cut_ptr        (cut_ptr),
      .rewind_ptr     (rewind_ptr),
      .tail_after_cut (tail_after_cut),
      .fetch_ptr      (expected_fetch_ptr),
      .fetch_offset   (expected_fetch_offset)
  );

  assign alloc_ptr_port = from_ptr(tail_after_cut);
  assign head_port = from_ptr(head_ref);
  assign cut_age = cut_ptr - head_before;
  assign frontier_age = frontier_ptr - head_ref;
  assign rewind_age = rewind_ptr - head_ref;

  // Without a solver, the watched entries are picked by allocation count:
  // once a pair has left, the next pair starts two blocks later, its members
  // 1 .. 8 blocks apart. They are recognized by pointer.
  assign early_alloc = alloc && (allocated_q == early_pick_q);
  assign late_alloc = alloc && (allocated_q == late_pick_q);
  assign restart = !late_idle && !late_held && !late_committed && !early_held && !early_committed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      early_pick_q <= COUNT_W'(FIRST_SKIP);
      late_pick_q <= COUNT_W'(FIRST_SKIP + 1);
      gap_q <= 2;
    end else begin
      if (alloc) begin
        allocated_q <= allocated_q + 1'b1;
      end
      if (restart) begin
        early_pick_q <= allocated_q + COUNT_W'(alloc) + COUNT_W'(FIRST_SKIP);
        late_pick_q <= allocated_q + COUNT_W'(alloc) + COUNT_W'(FIRST_SKIP) + gap_q;
        gap_q <= (gap_q >= COUNT_W'(GAP_MAX)) ? 1 : gap_q + 1'b1;
      end
    end
  end

  // Watched entries, by pointer
  assign early_update = ftq_pred_update_valid && early_committed && (update_ptr == early_ptr);
  assign late_update = ftq_pred_update_valid && late_committed && (update_ptr == late_ptr);
  assign early_handed = frontier_age > (early_ptr - head_ref);
  assign late_handed = frontier_age > (late_ptr - head_ref);
  assign early_fetch_step = !early_handed && icache_ftq_req_ready_f0 &&
      !(fetch_fire && (fetch_ptr == early_ptr));
  assign late_fetch_step = !late_handed && icache_ftq_req_ready_f0 &&
      !(fetch_fire && (fetch_ptr == late_ptr));

  lth_ftq_token #(
      .DEPTH (DEPTH),
      .WAIT_W(WAIT_W)
  ) u_early (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (restart),
      .head          (head_ref),
      .alloc_hit     (early_alloc),
      .alloc_ptr     (tail_after_cut),
      .cut_held      (cut_held),
      .tail_after_cut(tail_after_cut),
      .commit        (recovery_ftq_commit_valid),
      .squash_cycle  (squash_cycle),
      .fetch_step    (early_fetch_step),
      .update_hit    (early_update),
      .update_stall  (recovery_ftq_restore_valid),
      .idle          (early_idle),
      .held          (early_held),
      .committed     (early_committed),
      .removed       (early_removed),
      .ptr           (early_ptr),
      .fetch_wait    (early_fetch_wait),
      .update_wait   (early_update_wait)
  );

  lth_ftq_token #(
      .DEPTH (DEPTH),
      .WAIT_W(WAIT_W)
  ) u_late (
      .clk           (clk),
      .rst_n         (rst_n),
      .restart       (restart),
      .head          (head_ref),
      .alloc_hit     (late_alloc),
      .alloc_ptr     (tail_after_cut),
      .cut_held      (cut_held),
      .tail_after_cut(tail_after_cut),
      .commit        (recovery_ftq_commit_valid),
      .squash_cycle  (squash_cycle),
      .fetch_step    (late_fetch_step),
      .update_hit    (late_update),
      .update_stall  (recovery_ftq_restore_valid),
      .idle          (late_idle),
      .held          (late_held),
      .committed     (late_committed),
      .removed       (late_removed),
      .ptr           (late_ptr),
      .fetch_wait    (late_fetch_wait),
      .update_wait   (late_update_wait)
  );

  // Design pointer ages from the oldest entry still held
  assign head_age = head_q - release_q;
  assign head_seen_age = head_seen_q - release_q;
  assign fetch_age = fetch_q - release_q;
  assign prefetch_age = prefetch_q - release_q;
  assign tail_age = tail_q - release_q;

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Input rules
  m_quiet_in_reset :
  assume property (@(posedge clk)
    !rst_n |-> !fag_ftq_alloc_valid_p0 && !recovery_ftq_commit_valid &&
      !recovery_ftq_restore_valid && !recovery_ftq_cut_valid && !recovery_ftq_rewind_valid &&
      !icache_ftq_req_ready_f0);

  m_alloc_needs_ready :
  assume property (@(posedge clk) disable iff (!rst_n)
    fag_ftq_alloc_valid_p0 |-> ftq_fag_alloc_ready);

  m_cut_in_queue :
  assume property (@(posedge clk) disable iff (!rst_n)
    recovery_ftq_cut_valid |-> (cut_age <= (tail_ref - head_before)) ||
      ((head_ref == tail_ref) && (update_ref == tail_ref)));

  m_cut_committed :
  assume property (@(posedge clk) disable iff (!rst_n)
    recovery_ftq_cut_valid && (cut_ptr == head_before) && (head_before != head_ref) |->
      (recovery_ftq_cut_pos.offset != '0) && !cut_extend);

  m_rewind_fetched :
  assume property (@(posedge clk) disable iff (!rst_n)
    recovery_ftq_rewind_valid |-> (rewind_age < frontier_age) ||
      ((rewind_age == frontier_age) && (recovery_ftq_rewind_pos.offset <= frontier_offset)));

  m_commit_fetched :
  assume property (@(posedge clk) disable iff (!rst_n)
    recovery_ftq_commit_valid |-> (expected_fetch_ptr != head_ref) &&
      ((expected_fetch_ptr - head_ref) <= (tail_after_cut - head_ref)));

  m_commit_before_rewind :
  assume property (@(posedge clk) disable iff (!rst_n)
    recovery_ftq_commit_valid && recovery_ftq_rewind_valid |-> rewind_age != '0);

  m_commit_keeps_head :
  assume property (@(posedge clk) disable iff (!rst_n)
    recovery_ftq_commit_valid && cut_held && (cut_ptr == head_ref) |->
      (recovery_ftq_cut_pos.offset != '0) && !cut_extend);

  // Allocation, commit, fetch and update order against the reference pointers
  a_alloc_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_fag_alloc_ready |-> ftq_fag_alloc_ptr == alloc_ptr_port);

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_recovery_head == head_port);

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_fag_alloc_ready |-> (tail_after_cut - head_ref) < (IDX_W + 1)'(DEPTH));

  a_fetch_frontier :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_fire |-> (fetch_ptr == expected_fetch_ptr) &&
      (ftq_icache_req_begin_f0 == expected_fetch_offset));

  a_fetch_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_icache_req_valid_f0 |-> ((fetch_ptr - head_ref) < (tail_after_cut - head_ref)) ||
      (alloc && (fetch_ptr == tail_after_cut)));

  a_update_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_pred_update_valid |-> (update_ptr == update_ref) && (update_ref != head_ref));

  // Watched entries: order and progress
  a_late_update_after_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_update |-> !(early_held || early_committed));

  a_early_fetch_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    early_held && !early_handed |-> early_fetch_wait <= WAIT_W'(FETCH_LIMIT));

  a_late_fetch_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_held && !late_handed |-> late_fetch_wait <= WAIT_W'(FETCH_LIMIT));

  a_early_update_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    early_committed |-> early_update_wait <= WAIT_W'(UPDATE_LIMIT));

  a_late_update_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_committed |-> late_update_wait <= WAIT_W'(UPDATE_LIMIT));

  // Pointers never cross: release <= head seen <= head <= fetch <= prefetch <= tail
  a_head_seen_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_seen_age <= head_age);

  a_head_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_age <= fetch_age);

  a_fetch_prefetch_order :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_age <= prefetch_age);

  a_prefetch_tail_order :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_age <= tail_age);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tail_age <= (IDX_W + 1)'(DEPTH));

  a_empty_no_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prefetch_age == tail_age) |-> !ftq_icache_prefetch_valid);

  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !ftq_fag_alloc_ready && !ftq_icache_req_valid_f0 && !ftq_icache_prefetch_valid &&
      !ftq_pred_update_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_ftq lth_ftq_props_sva #(
    .DEPTH(DEPTH)
) u_lth_ftq_props_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ftq_recovery_head          (ftq_recovery_head),
    .recovery_ftq_commit_valid  (recovery_ftq_commit_valid),
    .recovery_ftq_restore_valid (recovery_ftq_restore_valid),
    .recovery_ftq_cut_valid     (recovery_ftq_cut_valid),
    .recovery_ftq_cut_pos       (recovery_ftq_cut_pos),
    .recovery_ftq_cut_pred_valid(recovery_ftq_cut_pred_valid),
    .recovery_ftq_cut_end       (recovery_ftq_cut_pred.end_offset),
    .recovery_ftq_rewind_valid  (recovery_ftq_rewind_valid),
    .recovery_ftq_rewind_pos    (recovery_ftq_rewind_pos),
    .ftq_fag_alloc_ready        (ftq_fag_alloc_ready),
    .ftq_fag_alloc_ptr          (ftq_fag_alloc_ptr),
    .fag_ftq_alloc_valid_p0     (fag_ftq_alloc_valid_p0),
    .ftq_icache_req_valid_f0    (ftq_icache_req_valid_f0),
    .ftq_icache_req_ptr_f0      (ftq_icache_req_f0.ptr),
    .ftq_icache_req_begin_f0    (ftq_icache_req_f0.begin_offset),
    .icache_ftq_req_ready_f0    (icache_ftq_req_ready_f0),
    .ftq_icache_prefetch_valid  (ftq_icache_prefetch_valid),
    .ftq_pred_update_valid      (ftq_pred_update_valid),
    .ftq_pred_update_ptr        (ftq_pred_update.info.ptr),
    .tail_q                     (tail_q),
    .fetch_q                    (fetch_q),
    .prefetch_q                 (prefetch_q),
    .head_q                     (head_q),
    .head_seen_q                (head_seen_q),
    .release_q                  (release_q)
);

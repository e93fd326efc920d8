// Proof harness of the FTQ, bound into it for SymbiYosys
module lth_ftq_proof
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
    input lth_block_pred_t recovery_ftq_cut_pred,
    input logic recovery_ftq_cut_next_valid,
    input lth_fetch_pos_t recovery_ftq_cut_next_pos,
    input logic recovery_ftq_rewind_valid,
    input lth_fetch_pos_t recovery_ftq_rewind_pos,

    input logic ftq_fag_alloc_ready,
    input lth_ftq_ptr_t ftq_fag_alloc_ptr,
    input logic fag_ftq_alloc_valid_p0,
    input lth_ftq_alloc_t fag_ftq_alloc_p0,

    input logic ftq_icache_req_valid_f0,
    input lth_fetch_req_t ftq_icache_req_f0,
    input logic icache_ftq_req_ready_f0,
    input logic ftq_icache_prefetch_valid,

    input logic ftq_pred_update_valid,
    input lth_pred_update_t ftq_pred_update,

    input lth_inject_t ras_ftq_inject,

    input logic [IDX_W:0] tail_q,
    input logic [IDX_W:0] fetch_q,
    input logic [IDX_W:0] prefetch_q,
    input logic [IDX_W:0] head_q,
    input logic [IDX_W:0] head_seen_q,
    input logic [IDX_W:0] release_q,

    input logic fetch_held,
    input logic fetch_read_fail,
    input logic update_valid_q,
    input logic update_skip,
    input logic move_scrub
);

  localparam int unsigned WAIT_W = 4;
  // Start address bits that mark the two watched blocks, each on at most one
  // allocation, so the data read out can be traced to its entry
  localparam int unsigned EARLY_TAG = 0;
  localparam int unsigned LATE_TAG = 1;
  // Entries ahead of a watched one are handed to fetch one a cycle
  localparam int unsigned FETCH_LIMIT = DEPTH - 1;
  // The update leaves three cycles after the commit, two after the token
  // marks the entry committed, whatever restores there are
  localparam int unsigned UPDATE_LIMIT = 2;

  typedef logic [IDX_W:0] ptr_t;

  // Reset in the first cycle only. The proof needs a known first state, so
  // this flop alone relies on its initial value.
  logic started_q = 1'b0;

  // Cut that recovery announced for this cycle
  logic announced_valid_q;
  lth_fetch_pos_t announced_pos_q;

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
  ptr_t alloc_ptr;
  lth_ftq_ptr_t alloc_ptr_port;
  lth_ftq_ptr_t head_port;
  logic alloc;
  logic fetch_fire;
  logic squash_cycle;
  ptr_t cut_age;
  ptr_t frontier_age;
  ptr_t rewind_age;

  logic early_alloc;
  logic late_alloc;
  logic early_fetch;
  logic late_fetch;
  logic early_update;
  logic late_update;
  logic early_handed;
  logic late_handed;
  logic early_fetch_step;
  logic late_fetch_step;

  logic early_idle;
  logic early_held;
  logic early_committed;
  logic early_removed;
  ptr_t early_ptr;
  logic [WAIT_W-1:0] early_fetch_wait;
  logic [WAIT_W-1:0] early_update_wait;
  logic late_idle;
  logic late_held;
  logic late_committed;
  logic late_removed;
  ptr_t late_ptr;
  logic [WAIT_W-1:0] late_fetch_wait;
  logic [WAIT_W-1:0] late_update_wait;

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

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign alloc = fag_ftq_alloc_valid_p0;
  assign fetch_fire = ftq_icache_req_valid_f0 && icache_ftq_req_ready_f0;
  assign fetch_ptr = to_ptr(ftq_icache_req_f0.ptr);
  assign update_ptr = to_ptr(ftq_pred_update.info.ptr);

  lth_ftq_ref #(
      .DEPTH(DEPTH)
  ) u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit         (recovery_ftq_commit_valid),
      .cut_valid      (recovery_ftq_cut_valid),
      .cut_pos        (recovery_ftq_cut_pos),
      .cut_pred_valid (recovery_ftq_cut_pred_valid),
      .cut_pred_end   (recovery_ftq_cut_pred.end_offset),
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

  assign alloc_ptr = tail_after_cut;
  assign alloc_ptr_port = from_ptr(alloc_ptr);
  assign head_port = from_ptr(head_ref);
  assign cut_age = cut_ptr - head_before;
  assign frontier_age = frontier_ptr - head_ref;
  assign rewind_age = rewind_ptr - head_ref;

  // Watched entries
  assign early_alloc = alloc && fag_ftq_alloc_p0.start_va[EARLY_TAG];
  assign late_alloc = alloc && fag_ftq_alloc_p0.start_va[LATE_TAG];
  assign early_fetch = fetch_fire && ftq_icache_req_f0.start_va[EARLY_TAG];
  assign late_fetch = fetch_fire && ftq_icache_req_f0.start_va[LATE_TAG];
  assign early_update = ftq_pred_update_valid && ftq_pred_update.start_va[EARLY_TAG];
  assign late_update = ftq_pred_update_valid && ftq_pred_update.start_va[LATE_TAG];
  assign squash_cycle = recovery_ftq_cut_valid || recovery_ftq_rewind_valid;

  // An entry is handed over in full once the frontier has passed it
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
      .restart       (1'b0),
      .head          (head_ref),
      .alloc_hit     (early_alloc),
      .alloc_ptr     (alloc_ptr),
      .cut_held      (cut_held),
      .tail_after_cut(tail_after_cut),
      .commit        (recovery_ftq_commit_valid),
      .squash_cycle  (squash_cycle),
      .fetch_step    (early_fetch_step),
      .update_hit    (early_update),
      .update_stall  (1'b0),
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
      .restart       (1'b0),
      .head          (head_ref),
      .alloc_hit     (late_alloc),
      .alloc_ptr     (alloc_ptr),
      .cut_held      (cut_held),
      .tail_after_cut(tail_after_cut),
      .commit        (recovery_ftq_commit_valid),
      .squash_cycle  (squash_cycle),
      .fetch_step    (late_fetch_step),
      .update_hit    (late_update),
      .update_stall  (1'b0),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced_valid_q <= 1'b0;
    end else begin
      announced_valid_q <= recovery_ftq_cut_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    announced_pos_q <= recovery_ftq_cut_next_pos;
  end

  // Input rules
  always_comb begin
    assume (rst_n == started_q);
  end

  // A cut that recovery named a cycle ahead takes place there. Other cuts
  // come unannounced.
  m_cut_announced :
  assume property (@(posedge clk)
    !announced_valid_q || (recovery_ftq_cut_valid && (recovery_ftq_cut_pos == announced_pos_q)));

  m_quiet_in_reset :
  assume property (@(posedge clk)
    rst_n || (!fag_ftq_alloc_valid_p0 && !recovery_ftq_commit_valid && !recovery_ftq_restore_valid &&
              !recovery_ftq_cut_valid && !recovery_ftq_rewind_valid && !icache_ftq_req_ready_f0));

  m_alloc_needs_ready :
  assume property (@(posedge clk) !fag_ftq_alloc_valid_p0 || ftq_fag_alloc_ready);

  // A cut names a held entry, or anything once every entry has left
  m_cut_in_queue :
  assume property (@(posedge clk)
    !recovery_ftq_cut_valid || (cut_age <= (tail_ref - head_before)) ||
      ((head_ref == tail_ref) && (update_ref == tail_ref)));

  // A cut of the entry committed in the cycle before keeps it whole
  m_cut_committed :
  assume property (@(posedge clk)
    !(recovery_ftq_cut_valid && (cut_ptr == head_before) && (head_before != head_ref)) ||
      ((recovery_ftq_cut_pos.offset != '0) && !cut_extend));

  // Delivery restarts at a micro-op of a block that fetch was handed
  m_rewind_fetched :
  assume property (@(posedge clk)
    !recovery_ftq_rewind_valid || (rewind_age < frontier_age) ||
      ((rewind_age == frontier_age) && (recovery_ftq_rewind_pos.offset <= frontier_offset)));

  // The back end commits only blocks it has received in full
  m_commit_fetched :
  assume property (@(posedge clk)
    !recovery_ftq_commit_valid || ((expected_fetch_ptr != head_ref) &&
      ((expected_fetch_ptr - head_ref) <= (tail_after_cut - head_ref))));

  m_commit_before_rewind :
  assume property (@(posedge clk)
    !(recovery_ftq_commit_valid && recovery_ftq_rewind_valid) || (rewind_age != '0));

  m_commit_keeps_head :
  assume property (@(posedge clk)
    !(recovery_ftq_commit_valid && cut_held && (cut_ptr == head_ref)) ||
      ((recovery_ftq_cut_pos.offset != '0) && !cut_extend));

  m_no_inject :
  assume property (@(posedge clk) !ras_ftq_inject.arm);

  // With no injection every stored word read passes its parity check. The
  // solver would otherwise have to learn the parity of every held entry.
  m_parity_passes :
  assume property (@(posedge clk)
    !(fetch_held && fetch_read_fail) && !(update_valid_q && update_skip) && !move_scrub);

  m_early_once :
  assume property (@(posedge clk) !early_alloc || (early_idle && late_idle && !late_alloc));

  m_late_once :
  assume property (@(posedge clk) !late_alloc || late_idle);

  // Allocation, commit, fetch and update order against the reference pointers
  a_alloc_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ftq_fag_alloc_ready || (ftq_fag_alloc_ptr == alloc_ptr_port));

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_recovery_head == head_port);

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ftq_fag_alloc_ready || ((tail_after_cut - head_ref) < (IDX_W + 1)'(DEPTH)));

  a_fetch_frontier :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fetch_fire || ((fetch_ptr == expected_fetch_ptr) &&
                    (ftq_icache_req_f0.begin_offset == expected_fetch_offset)));

  a_fetch_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ftq_icache_req_valid_f0 ||
      ((fetch_ptr - head_ref) < (tail_after_cut - head_ref)) ||
      (alloc && (fetch_ptr == tail_after_cut)));

  a_update_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ftq_pred_update_valid || ((update_ptr == update_ref) && (update_ref != head_ref)));

  // Watched entries: data stays with its entry, leaves once, and in order
  a_early_fetch_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fetch_fire && (early_held && !early_removed) && (fetch_ptr == early_ptr)) == early_fetch ||
      (early_idle && early_alloc && early_fetch && (fetch_ptr == alloc_ptr)));

  a_late_fetch_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fetch_fire && (late_held && !late_removed) && (fetch_ptr == late_ptr)) == late_fetch ||
      (late_idle && late_alloc && late_fetch && (fetch_ptr == alloc_ptr)));

  a_early_update_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ftq_pred_update_valid && early_committed && (update_ptr == early_ptr)) == early_update);

  a_late_update_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ftq_pred_update_valid && late_committed && (update_ptr == late_ptr)) == late_update);

  a_late_update_after_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    !late_update || !(early_held || early_committed));

  a_early_fetch_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    !early_held || early_handed || (early_fetch_wait <= WAIT_W'(FETCH_LIMIT)));

  a_late_fetch_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    !late_held || late_handed || (late_fetch_wait <= WAIT_W'(FETCH_LIMIT)));

  a_early_update_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    !early_committed || (early_update_wait <= WAIT_W'(UPDATE_LIMIT)));

  a_late_update_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    !late_committed || (late_update_wait <= WAIT_W'(UPDATE_LIMIT)));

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
    (prefetch_age != tail_age) || !ftq_icache_prefetch_valid);

  a_quiet_in_reset :
  assert property (@(posedge clk)
    rst_n || (!ftq_fag_alloc_ready && !ftq_icache_req_valid_f0 && !ftq_icache_prefetch_valid &&
              !ftq_pred_update_valid));

  // Reachability of the interesting cases
  c_late_update_after_early :
  cover property (@(posedge clk) disable iff (!rst_n)
    late_update && !early_idle && !early_held && !early_committed);

  c_late_refetch_after_extend :
  cover property (@(posedge clk) disable iff (!rst_n)
    late_fetch && (ftq_icache_req_f0.begin_offset != '0));

  c_late_fetch_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    late_held && !late_handed && (late_fetch_wait == WAIT_W'(FETCH_LIMIT)));

  c_late_update_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    late_committed && (late_update_wait == WAIT_W'(UPDATE_LIMIT)));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) tail_age == (IDX_W + 1)'(DEPTH));

  c_cut_committed :
  cover property (@(posedge clk) disable iff (!rst_n)
    cut_held && (cut_ptr == head_before) && (head_before != head_ref) && late_committed);

  c_cut_with_rewind :
  cover property (@(posedge clk) disable iff (!rst_n)
    cut_held && recovery_ftq_rewind_valid && late_held);

  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    late_update && (late_ptr[IDX_W] != early_ptr[IDX_W]) && !early_idle);

endmodule

bind lth_ftq lth_ftq_proof #(
    .DEPTH(DEPTH)
) u_lth_ftq_proof (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ftq_recovery_head          (ftq_recovery_head),
    .recovery_ftq_commit_valid  (recovery_ftq_commit_valid),
    .recovery_ftq_restore_valid (recovery_ftq_restore_valid),
    .recovery_ftq_cut_valid     (recovery_ftq_cut_valid),
    .recovery_ftq_cut_pos       (recovery_ftq_cut_pos),
    .recovery_ftq_cut_pred_valid(recovery_ftq_cut_pred_valid),
    .recovery_ftq_cut_pred      (recovery_ftq_cut_pred),
    .recovery_ftq_cut_next_valid(recovery_ftq_cut_next_valid),
    .recovery_ftq_cut_next_pos  (recovery_ftq_cut_next_pos),
    .recovery_ftq_rewind_valid  (recovery_ftq_rewind_valid),
    .recovery_ftq_rewind_pos    (recovery_ftq_rewind_pos),
    .ftq_fag_alloc_ready        (ftq_fag_alloc_ready),
    .ftq_fag_alloc_ptr          (ftq_fag_alloc_ptr),
    .fag_ftq_alloc_valid_p0     (fag_ftq_alloc_valid_p0),
    .fag_ftq_alloc_p0           (fag_ftq_alloc_p0),
    .ftq_icache_req_valid_f0    (ftq_icache_req_valid_f0),
    .ftq_icache_req_f0          (ftq_icache_req_f0),
    .icache_ftq_req_ready_f0    (icache_ftq_req_ready_f0),
    .ftq_icache_prefetch_valid  (ftq_icache_prefetch_valid),
    .ftq_pred_update_valid      (ftq_pred_update_valid),
    .ftq_pred_update            (ftq_pred_update),
    .ras_ftq_inject             (ras_ftq_inject),
    .tail_q                     (tail_q),
    .fetch_q                    (fetch_q),
    .prefetch_q                 (prefetch_q),
    .head_q                     (head_q),
    .head_seen_q                (head_seen_q),
    .release_q                  (release_q),
    .fetch_held                 (fetch_held),
    .fetch_read_fail            (fetch_read_fail),
    .update_valid_q             (update_valid_q),
    .update_skip                (update_skip),
    .move_scrub                 (move_scrub)
);

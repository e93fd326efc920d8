// Assertions on the FTQ pointers, commit order, fetch handshake and parity
//
// Every property is written as a clocked assertion of one expression, which
// the proof flow takes at DEPTH = 4; the step properties are repeated in
// implication form for simulation.
module lth_ftq_checker
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH = FTQ_DEPTH,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic [IDX_W:0] tail_q,
    input logic [IDX_W:0] tail_cut,
    input logic [IDX_W:0] fetch_q,
    input logic [IDX_W:0] prefetch_q,
    input logic [IDX_W:0] head_q,
    input logic [IDX_W:0] head_seen_q,
    input logic [IDX_W:0] release_q,
    input logic [BLOCK_OFFSET_W-1:0] begin_q,
    input logic [BLOCK_OFFSET_W-1:0] fetch_end,
    input logic alloc,
    input logic ftq_fag_alloc_ready,
    input logic recovery_ftq_cut_valid,
    input lth_fetch_pos_t recovery_ftq_cut_pos,
    input logic recovery_ftq_cut_next_valid,
    input lth_fetch_pos_t recovery_ftq_cut_next_pos,
    input logic cut_live,
    input logic recovery_ftq_commit_valid,
    input logic update_issue,
    input logic fetch_bypass,
    input logic squash_now,
    input logic ftq_icache_req_valid_f0,
    input lth_fetch_req_t ftq_icache_req_f0,
    input logic icache_ftq_req_ready_f0,
    input logic icache_ftq_oldest_valid,
    input lth_ftq_ptr_t icache_ftq_oldest_ptr,
    input logic ftq_icache_prefetch_valid,
    input logic ftq_pred_update_valid,
    input lth_ftq_ptr_t ftq_pred_update_ptr,
    input logic update_valid_q,
    input logic update_skip,
    input logic fetch_held,
    input logic fetch_read_fail,
    input logic continue_known_q,
    input logic ftq_recovery_read_error_valid,
    input logic ftq_fag_restore_valid,
    input logic ftq_fag_restore_error,
    input logic ckpt_parity_error,
    input logic ftq_ras_inject_done
);

  logic announced_valid_q;
  lth_fetch_pos_t announced_pos_q;
  logic [IDX_W:0] head_age;
  logic [IDX_W:0] head_seen_age;
  logic [IDX_W:0] fetch_age;
  logic [IDX_W:0] prefetch_age;
  logic [IDX_W:0] tail_age;
  logic [IDX_W:0] tail_cut_age;

  // History for the one-expression step properties
  logic [IDX_W:0] head_prev_q;
  logic commit_prev_q;
  logic [IDX_W:0] release_prev_q;
  logic update_issue_prev_q;
  logic [IDX_W:0] update_expected_q;

  assign head_age = head_q - release_q;
  assign head_seen_age = head_seen_q - release_q;
  assign fetch_age = fetch_q - release_q;
  assign prefetch_age = prefetch_q - release_q;
  assign tail_age = tail_q - release_q;
  assign tail_cut_age = tail_cut - release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_prev_q <= '0;
      commit_prev_q <= 1'b0;
      release_prev_q <= '0;
      update_issue_prev_q <= 1'b0;
      update_expected_q <= '0;
    end else begin
      head_prev_q <= head_q;
      commit_prev_q <= recovery_ftq_commit_valid && (head_age < tail_age);
      release_prev_q <= release_q;
      update_issue_prev_q <= update_issue;
      if (update_valid_q) begin
        update_expected_q <= update_expected_q + 1'b1;
      end
    end
  end

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Pointer order: release <= head seen <= head <= fetch <= prefetch <= tail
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

  // Full and empty
  a_alloc_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !alloc || (tail_cut_age < (IDX_W + 1)'(DEPTH)));

  a_alloc_not_held_by_icache :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(alloc && icache_ftq_oldest_valid && ((tail_cut - {
      icache_ftq_oldest_ptr.wrap, icache_ftq_oldest_ptr.idx[IDX_W-1:0]
    }) == (IDX_W + 1)'(DEPTH))));

  // The allocation ready was registered from the cut announced a cycle ahead.
  // Recovery announces only the back-end redirect's cut, and a cut it did not
  // announce can only lower the tail, so the ready stays safe.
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

  a_cut_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
    !announced_valid_q || (recovery_ftq_cut_valid && (recovery_ftq_cut_pos == announced_pos_q)));

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((tail_age == (IDX_W + 1)'(DEPTH)) && !cut_live) || !ftq_fag_alloc_ready);

  a_empty_presents_only_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fetch_age != tail_age) || !ftq_icache_req_valid_f0 || fetch_bypass);

  a_empty_no_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prefetch_age != tail_age) || !ftq_icache_prefetch_valid);

  // Fetch presents the entry at the fetch pointer, with bytes left in it
  a_fetch_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ftq_icache_req_valid_f0 || fetch_bypass ||
      (ftq_icache_req_f0.ptr == lth_ftq_ptr_t'({fetch_q[IDX_W], FTQ_IDX_W'(fetch_q[IDX_W-1:0])})));

  a_begin_inside_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fetch_age == tail_age) || fetch_read_fail || (begin_q < fetch_end));

  // A block offered and not taken stays, unchanged, until a cut or rewind.
  // A block offered from p0 is withdrawn if its stored copy then fails.
  a_fetch_held_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ftq_icache_req_valid_f0 && !icache_ftq_req_ready_f0) |=>
      (squash_now || fetch_read_fail || (ftq_icache_req_valid_f0 && (ftq_icache_req_f0 == $past(
      ftq_icache_req_f0
  )))));

  // A cut names a held entry, except the first one into an empty queue
  a_cut_names_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recovery_ftq_cut_valid || cut_live || (tail_age == '0));

  // Commit: only a held entry, the head moves by exactly one
  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recovery_ftq_commit_valid || (head_age < tail_age));

  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_q == (head_prev_q + (IDX_W + 1)'(commit_prev_q)));

  a_head_step_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    recovery_ftq_commit_valid && (head_age < tail_age) |=> (head_q == $past(
      head_q
  ) + 1'b1));

  a_head_hold_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recovery_ftq_commit_valid |=> (head_q == $past(
      head_q
  )));

  // Entries leave for the update in allocation order, each exactly once
  a_release_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_q == (release_prev_q + (IDX_W + 1)'(update_issue_prev_q)));

  a_release_step_sva :
  assert property (@(posedge clk) disable iff (!rst_n) update_issue |=> (release_q == $past(
      release_q
  ) + 1'b1));

  a_update_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !update_valid_q ||
      (ftq_pred_update_ptr ==
       lth_ftq_ptr_t'({update_expected_q[IDX_W], FTQ_IDX_W'(update_expected_q[IDX_W-1:0])})));

  a_update_valid_sva :
  assert property (@(posedge clk) disable iff (!rst_n) update_issue |=> update_valid_q);

  // An entry that failed parity is never fetched, never gives a restart
  // address and never sends its update
  a_failing_entry_not_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ftq_icache_req_valid_f0 && !fetch_bypass && fetch_read_fail));

  a_read_error_only_when_presented :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ftq_recovery_read_error_valid || (fetch_held && fetch_read_fail));

  a_restart_address_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ftq_recovery_read_error_valid || continue_known_q);

  a_failing_update_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ftq_pred_update_valid || (update_valid_q && !update_skip));

  a_failing_checkpoint_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(ftq_fag_restore_valid && ckpt_parity_error) || ftq_fag_restore_error);

  // One completion per injection
  a_inject_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    ftq_ras_inject_done |=> !ftq_ras_inject_done);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_ftq lth_ftq_checker #(
    .DEPTH(DEPTH)
) u_lth_ftq_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .tail_q                       (tail_q),
    .tail_cut                     (tail_cut),
    .fetch_q                      (fetch_q),
    .prefetch_q                   (prefetch_q),
    .head_q                       (head_q),
    .head_seen_q                  (head_seen_q),
    .release_q                    (release_q),
    .begin_q                      (begin_q),
    .fetch_end                    (pred_q[fetch_idx].end_offset),
    .alloc                        (alloc),
    .ftq_fag_alloc_ready          (ftq_fag_alloc_ready),
    .recovery_ftq_cut_valid       (recovery_ftq_cut_valid),
    .recovery_ftq_cut_pos         (recovery_ftq_cut_pos),
    .recovery_ftq_cut_next_valid  (recovery_ftq_cut_next_valid),
    .recovery_ftq_cut_next_pos    (recovery_ftq_cut_next_pos),
    .cut_live                     (cut_live),
    .recovery_ftq_commit_valid    (recovery_ftq_commit_valid),
    .update_issue                 (update_issue),
    .fetch_bypass                 (fetch_bypass),
    .ftq_icache_req_valid_f0      (ftq_icache_req_valid_f0),
    .squash_now                   (squash_now),
    .ftq_icache_req_f0            (ftq_icache_req_f0),
    .icache_ftq_req_ready_f0      (icache_ftq_req_ready_f0),
    .icache_ftq_oldest_valid      (icache_ftq_oldest_valid),
    .icache_ftq_oldest_ptr        (icache_ftq_oldest_ptr),
    .ftq_icache_prefetch_valid    (ftq_icache_prefetch_valid),
    .ftq_pred_update_valid        (ftq_pred_update_valid),
    .ftq_pred_update_ptr          (ftq_pred_update.info.ptr),
    .update_valid_q               (update_valid_q),
    .update_skip                  (update_skip),
    .fetch_held                   (fetch_held),
    .fetch_read_fail              (fetch_read_fail),
    .continue_known_q             (continue_known_q),
    .ftq_recovery_read_error_valid(ftq_recovery_read_error_valid),
    .ftq_fag_restore_valid        (ftq_fag_restore_valid),
    .ftq_fag_restore_error        (ftq_fag_restore_error),
    .ckpt_parity_error            (|u_update.ckpt_parity_error),
    .ftq_ras_inject_done          (ftq_ras_inject_done)
);

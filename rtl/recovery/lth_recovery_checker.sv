// Assertions on recovery arbitration and the back-end handshakes
module lth_recovery_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready_q,
    input logic be_ifu_redirect_valid,
    input lth_cause_e be_ifu_redirect_cause,
    input logic [BLOCK_OFFSET_W-1:0] be_ifu_redirect_offset,
    input logic be_ifu_commit_valid,
    input logic [FTQ_IDX_W-1:0] be_ifu_commit_ftq_idx,
    input logic [FTQ_IDX_W-1:0] ftq_recovery_head_idx,
    input lth_fetch_pos_t uq_recovery_restart_pos,
    input logic fag_recovery_override_valid,
    input logic fix_yield,
    input logic take_be,
    input logic take_uq,
    input logic take_fix,
    input logic uq_alive,
    input logic fix_alive,
    input logic take_uq_ftq_error,
    input logic uq_ftq_error_alive,
    input lth_fetch_pos_t be_point,
    input lth_fetch_pos_t fix_pos,
    input lth_fetch_pos_t override_pos,
    input logic recovery_all_squash_valid,
    input lth_squash_t recovery_all_squash,
    input logic recovery_icache_fencei_valid,
    input logic recovery_itlb_sfence_valid,
    input logic recovery_fag_restart_valid,
    input logic recovery_ftq_cut_valid,
    input logic recovery_ftq_rewind_valid,
    input logic take_ftq,
    input lth_fetch_pos_t ftq_pos
);

  localparam logic [BLOCK_OFFSET_W-1:0] MAX_END = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES + 2);

  // The flag is set by the falling edge of reset, so the quiet checks start at
  // the first clock edge of reset. When random initial state leaves the
  // synchronized reset low from time zero there is no falling edge, the first
  // clock edge resets the unit, and the checks start at the second edge.
  // verilator lint_off PROCASSINIT
  // Testbench-only flag: the declaration gives its start value
  logic reset_applied_q = 1'b0;
  // verilator lint_on PROCASSINIT
  // The flag samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_applied_q <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Ready is low for as long as reset is held
  always_ff @(posedge clk) begin
    if (!rst_n && reset_applied_q) begin
      a_ready_low_in_reset : assert (!ready_q);
    end
  end

  // Back-end interface
  a_commit_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    !be_ifu_commit_valid || (be_ifu_commit_ftq_idx == ftq_recovery_head_idx));

  a_redirect_cause_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !be_ifu_redirect_valid || (be_ifu_redirect_cause <= CAUSE_SFENCE_VMA));

  a_redirect_offset_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    !be_ifu_redirect_valid || (!be_ifu_redirect_offset[0] && (be_ifu_redirect_offset <= MAX_END)));

  // A source that loses is always squashed by the winner, so dropping it
  // loses nothing
  a_uq_loses_to_be :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_be && uq_alive) || pos_squashed(
      uq_recovery_restart_pos, be_point
  ));

  a_fix_loses_to_be :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_be && fix_alive) || pos_squashed(
      fix_pos, be_point
  ));

  a_fix_loses_to_uq :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_uq && fix_alive) || pos_squashed(
      fix_pos, uq_recovery_restart_pos
  ));

  a_uq_ftq_error_loses_to_be :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_be && uq_ftq_error_alive) || pos_squashed(
      uq_recovery_restart_pos, be_point
  ));

  a_fix_loses_to_uq_ftq_error :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_uq_ftq_error && fix_alive) || pos_squashed(
      fix_pos, uq_recovery_restart_pos
  ));

  a_override_loses_to_uq_ftq_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_uq_ftq_error && fag_recovery_override_valid) || pos_squashed(
      override_pos, uq_recovery_restart_pos
  ));

  a_queue_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(uq_alive && uq_ftq_error_alive));

  a_override_loses_to_be :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_be && fag_recovery_override_valid) || pos_squashed(
      override_pos, be_point
  ));

  a_override_loses_to_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_fix && fag_recovery_override_valid) || pos_squashed(
      override_pos, fix_pos
  ));

  // A correction that the squash in effect covers is never taken
  a_covered_fix_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_fix && recovery_all_squash_valid && pos_squashed(
      fix_pos, recovery_all_squash.pos
  )));

  a_yielding_fix_loses_tie :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_fix && fag_recovery_override_valid && fix_yield) ||
      (override_pos != fix_pos));

  a_override_loses_to_ftq :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_ftq && fag_recovery_override_valid) || pos_squashed(
      override_pos, ftq_pos
  ));

  // Broadcast consistency
  a_squash_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recovery_all_squash_valid || (recovery_all_squash.pos.offset <= MAX_END));

  a_fencei_with_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recovery_icache_fencei_valid || recovery_all_squash_valid);

  a_sfence_with_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recovery_itlb_sfence_valid || recovery_all_squash_valid);

  a_restart_with_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    recovery_fag_restart_valid == recovery_ftq_cut_valid);

  a_squash_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    recovery_all_squash_valid == (recovery_ftq_cut_valid || recovery_ftq_rewind_valid));

  a_delivery_only_is_rewind :
  assert property (@(posedge clk) disable iff (!rst_n)
    !recovery_all_squash_valid ||
      (recovery_all_squash.delivery_only == recovery_ftq_rewind_valid));

  // A redirect is squashed in the next cycle
  a_redirect_latency_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (be_ifu_redirect_valid && ready_q) |=> (recovery_all_squash_valid &&
        !recovery_all_squash.delivery_only && recovery_fag_restart_valid));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_recovery lth_recovery_checker u_lth_recovery_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .ready_q                     (ready_q),
    .be_ifu_redirect_valid       (be_ifu_redirect_valid),
    .be_ifu_redirect_cause       (be_ifu_redirect.cause),
    .be_ifu_redirect_offset      (be_ifu_redirect.offset),
    .be_ifu_commit_valid         (be_ifu_commit_valid),
    .be_ifu_commit_ftq_idx       (be_ifu_commit_ftq_idx),
    .ftq_recovery_head_idx       (ftq_recovery_head.idx),
    .uq_recovery_restart_pos     (uq_recovery_restart_pos),
    .fag_recovery_override_valid (fag_recovery_override_valid),
    .fix_yield                   (predecode_recovery_fix_yield_f4),
    .take_be                     (take_be),
    .take_uq                     (take_uq),
    .take_fix                    (take_fix),
    .uq_alive                    (uq_alive),
    .fix_alive                   (fix_alive),
    .take_uq_ftq_error           (take_uq_ftq_error),
    .uq_ftq_error_alive          (uq_ftq_error_alive),
    .be_point                    (be_point),
    .fix_pos                     (fix_pos),
    .override_pos                (override_pos),
    .recovery_all_squash_valid   (recovery_all_squash_valid),
    .recovery_all_squash         (recovery_all_squash),
    .recovery_icache_fencei_valid(recovery_icache_fencei_valid),
    .recovery_itlb_sfence_valid  (recovery_itlb_sfence_valid),
    .recovery_fag_restart_valid  (recovery_fag_restart_valid),
    .recovery_ftq_cut_valid      (recovery_ftq_cut_valid),
    .recovery_ftq_rewind_valid   (recovery_ftq_rewind_valid),
    .take_ftq                    (take_ftq),
    .ftq_pos                     (ftq_recovery_read_error_pos)
);

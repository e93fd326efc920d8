// Recovery control
//
// Every redirect source is arbitrated in the cycle it is presented, and the
// winner is registered. In the next cycle its squash point goes to every
// stage, the FTQ cuts or rewinds, and prediction restarts. The sources, oldest
// first, are the back-end redirect, the micro-op queue restart, the predecode
// fix, the FTQ read parity restart and the predictor override. The queue's
// FTQ error request ranks with the queue restart and is handled like a
// refetch from the back end. A source whose own position is already squashed,
// by the squash in effect or by an older source, is dropped.
module lth_recovery
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Back end
    input logic be_ifu_redirect_valid,
    input lth_redirect_t be_ifu_redirect,
    output logic ifu_be_redirect_ready,
    input logic be_ifu_commit_valid,
    // The commit index is always the head and is only checked by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FTQ_IDX_W-1:0] be_ifu_commit_ftq_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ifu_be_commit_ready,

    // Other sources
    input logic uq_recovery_restart_valid,
    input lth_fetch_pos_t uq_recovery_restart_pos,
    input lth_block_prior_t uq_recovery_restart_prior,
    input logic uq_recovery_ftq_error_valid,
    input logic [XLEN-1:0] uq_recovery_ftq_error_pc,
    input logic uq_recovery_restart_va_valid,
    input logic [VA_W-1:0] uq_recovery_restart_va,
    input logic predecode_recovery_fix_valid_f4,
    input lth_fetch_fix_t predecode_recovery_fix_f4,
    input logic predecode_recovery_fix_yield_f4,
    input logic fag_recovery_override_valid,
    input lth_fetch_fix_t fag_recovery_override,
    input logic fag_recovery_override_repeat,
    input logic uc_recovery_fixed_valid,
    input lth_ftq_ptr_t uc_recovery_fixed_ptr,
    input lth_block_pred_t uc_recovery_fixed_pred,
    input logic ftq_recovery_read_error_valid,
    input lth_fetch_pos_t ftq_recovery_read_error_pos,
    input lth_block_pred_t ftq_recovery_read_error_pred,

    // Broadcasts
    output lth_ctx_t recovery_all_ctx,
    output logic recovery_all_squash_valid,
    output lth_squash_t recovery_all_squash,
    output logic recovery_icache_fencei_valid,
    output logic recovery_itlb_sfence_valid,
    output lth_sfence_t recovery_itlb_sfence,
    output logic recovery_uq_continue,

    // FTQ
    input lth_ftq_ptr_t ftq_recovery_head,
    output logic recovery_ftq_commit_valid,
    output logic recovery_ftq_restore_valid,
    output logic [FTQ_IDX_W-1:0] recovery_ftq_restore_idx,
    output logic recovery_ftq_cut_valid,
    output lth_fetch_pos_t recovery_ftq_cut_pos,
    output logic recovery_ftq_cut_next_valid,
    output lth_fetch_pos_t recovery_ftq_cut_next_pos,
    output logic recovery_ftq_cut_pred_valid,
    output lth_block_pred_t recovery_ftq_cut_pred,
    output logic recovery_ftq_mispredict_valid,
    output logic [BLOCK_OFFSET_W-1:0] recovery_ftq_mispredict_offset,
    output logic recovery_ftq_rewind_valid,
    output lth_fetch_pos_t recovery_ftq_rewind_pos,
    output logic recovery_ftq_queue_start_valid,
    output logic [VA_W-1:0] recovery_ftq_queue_start,
    output lth_block_prior_t recovery_predecode_rewind_prior,

    // Fetch address generation
    output logic recovery_fag_restart_valid,
    output logic [XLEN-1:0] recovery_fag_restart_va,
    output logic recovery_fag_cut_valid,
    output lth_fetch_pos_t recovery_fag_cut_pos
);

  localparam logic [BLOCK_OFFSET_W-1:0] RVC_BYTES = BLOCK_OFFSET_W'(2);
  localparam logic [BLOCK_OFFSET_W-1:0] INST_BYTES = BLOCK_OFFSET_W'(4);

  // Squash point of a fetch-side correction
  function automatic lth_fetch_pos_t fix_point(lth_fetch_fix_t fix);
    lth_fetch_pos_t pos;
    pos.ptr = fix.ptr;
    pos.offset = fix.extend ? fix.old_end_offset : fix.pred.end_offset;
    return pos;
  endfunction

  logic ready_q;

  lth_ctx_t ctx_q;
  logic squash_valid_q;
  lth_squash_t squash_q;
  logic continue_q;
  logic cut_valid_q;
  lth_fetch_pos_t cut_pos_q;
  logic cut_pred_valid_q;
  lth_block_pred_t cut_pred_q;
  logic mispredict_valid_q;
  logic [BLOCK_OFFSET_W-1:0] mispredict_offset_q;
  logic rewind_valid_q;
  lth_fetch_pos_t rewind_pos_q;
  lth_block_prior_t rewind_prior_q;
  logic rewind_start_valid_q;
  logic [VA_W-1:0] rewind_start_q;
  logic restart_valid_q;
  logic [XLEN-1:0] restart_va_q;
  logic fencei_valid_q;
  logic sfence_valid_q;
  lth_sfence_t sfence_q;

  logic be_valid;
  logic be_after;
  lth_ftq_ptr_t be_ptr;
  lth_fetch_pos_t be_point;
  lth_block_pred_t be_pred;
  lth_fetch_pos_t fix_pos;
  lth_fetch_pos_t override_pos;
  lth_block_pred_t override_pred;
  logic fixed_prev_valid_q;
  lth_ftq_ptr_t fixed_prev_ptr_q;
  lth_block_pred_t fixed_prev_pred_q;
  logic override_past_fixed;
  logic override_past_fixed_prev;

  logic uq_covered;
  logic fix_covered;
  logic uq_alive;
  logic fix_alive;
  logic fix_beaten;
  logic fix_yields;
  logic fix_cut_q;
  logic override_after_fix;
  logic override_valid;
  logic fix_before_uq;
  logic take_be;
  logic take_uq;
  logic take_fix;
  logic take_override;
  logic uq_ftq_error_alive;
  logic take_uq_ftq_error;
  lth_block_pred_t correction_pred;
  lth_fetch_pos_t correction_pos;
  logic cut_next_valid;
  lth_fetch_pos_t cut_next_pos;
  logic ftq_covered;
  logic ftq_alive;
  logic take_ftq;

  // Handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign ifu_be_redirect_ready = ready_q;
  assign ifu_be_commit_ready = ready_q;
  assign be_valid = be_ifu_redirect_valid && ready_q;
  assign recovery_ftq_commit_valid = be_ifu_commit_valid && ready_q;

  // Back-end squash point. The 5-bit index is placed in the window of
  // entries at or after the head.
  assign be_after = (be_ifu_redirect.cause == CAUSE_MISPREDICT) ||
      (be_ifu_redirect.cause == CAUSE_FENCE_I) || (be_ifu_redirect.cause == CAUSE_SFENCE_VMA);
  assign be_ptr.idx = be_ifu_redirect.ftq_idx;
  assign be_ptr.wrap = (be_ifu_redirect.ftq_idx < ftq_recovery_head.idx) ?
      !ftq_recovery_head.wrap : ftq_recovery_head.wrap;

  always_comb begin
    be_point.ptr = be_ptr;
    be_point.offset = be_ifu_redirect.offset;
    if (be_after) begin
      be_point.offset = be_ifu_redirect.offset + (be_ifu_redirect.rvc ? RVC_BYTES : INST_BYTES);
    end
  end

  assign be_pred.end_offset = be_point.offset;
  assign be_pred.taken = be_ifu_redirect.br_taken;
  assign be_pred.br_type = be_ifu_redirect.br_type;
  assign be_pred.next_va = be_ifu_redirect.target[VA_W-1:0];

  assign fix_pos = fix_point(predecode_recovery_fix_f4);

  // An override that moves the end of a micro-op cache block past the end
  // that no prediction can move (eight micro-ops, or a direct jump) comes
  // from an aliased BTB entry. It is held to that end with the block's own
  // prediction, because the block's micro-ops may already be on their way
  // to rename. Its p3 answer can come a cycle after the block left u2, so
  // the record of the cycle before counts too, unless a squash has reached
  // that block since.
  assign override_past_fixed = uc_recovery_fixed_valid &&
      (uc_recovery_fixed_ptr == fag_recovery_override.ptr) &&
      (fag_recovery_override.pred.end_offset > uc_recovery_fixed_pred.end_offset);
  assign override_past_fixed_prev = fixed_prev_valid_q &&
      (fixed_prev_ptr_q == fag_recovery_override.ptr) &&
      (fag_recovery_override.pred.end_offset > fixed_prev_pred_q.end_offset);

  always_comb begin
    override_pred = fag_recovery_override.pred;
    override_pos  = fix_point(fag_recovery_override);
    if (override_past_fixed) begin
      override_pred = uc_recovery_fixed_pred;
    end else if (override_past_fixed_prev) begin
      override_pred = fixed_prev_pred_q;
    end
    if (override_past_fixed || override_past_fixed_prev) begin
      override_pos.offset = override_pred.end_offset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_prev_valid_q <= 1'b0;
    end else begin
      fixed_prev_valid_q <= uc_recovery_fixed_valid &&
          !(squash_valid_q && !ftq_younger(squash_q.pos.ptr, uc_recovery_fixed_ptr));
    end
  end

  always_ff @(posedge clk) begin
    fixed_prev_ptr_q  <= uc_recovery_fixed_ptr;
    fixed_prev_pred_q <= uc_recovery_fixed_pred;
  end

  // A p3 answer is compared with what p2 left, not with a fetch-side
  // correction that cut the same entry in the cycle before (only a micro-op
  // cache guess hit comes that early). We drop such an override when its end
  // lies past the corrected end, because the bytes in between were never
  // fetched and the line's own instructions end the block there. One that
  // repeats the correction is dropped too, so that the queue does not form
  // the block's lanes again for it. The predictor top makes that compare
  // against the cut prediction beside its own select.
  assign override_after_fix = fix_cut_q && (fag_recovery_override.ptr == cut_pos_q.ptr) &&
      ((fag_recovery_override.pred.end_offset > cut_pos_q.offset) ||
       fag_recovery_override_repeat);
  assign override_valid = fag_recovery_override_valid && !override_after_fix;

  // Sources already squashed by the squash in effect are dropped. Overrides
  // arrive filtered by the prediction stages.
  always_comb begin
    uq_covered  = 1'b0;
    fix_covered = 1'b0;
    if (squash_valid_q) begin
      uq_covered  = pos_squashed(uq_recovery_restart_pos, squash_q.pos);
      fix_covered = pos_squashed(fix_pos, squash_q.pos);
    end
    if (cut_valid_q) begin
      uq_covered  = uq_covered || pos_squashed(uq_recovery_restart_pos, cut_pos_q);
      fix_covered = fix_covered || pos_squashed(fix_pos, cut_pos_q);
    end
  end

  assign uq_alive = uq_recovery_restart_valid && !uq_covered;
  assign fix_alive = predecode_recovery_fix_valid_f4 && !fix_covered;
  assign uq_ftq_error_alive = uq_recovery_ftq_error_valid && !uq_covered;

  // An FTQ read error that an override in the same cycle squashes too is
  // left to the override, which then loses nothing
  always_comb begin
    ftq_covered = override_valid && pos_squashed(ftq_recovery_read_error_pos, override_pos);
    if (squash_valid_q) begin
      ftq_covered = ftq_covered || pos_squashed(ftq_recovery_read_error_pos, squash_q.pos);
    end
    if (cut_valid_q) begin
      ftq_covered = ftq_covered || pos_squashed(ftq_recovery_read_error_pos, cut_pos_q);
    end
  end

  assign ftq_alive = ftq_recovery_read_error_valid && !ftq_covered;

  // Arbitration by position between the fetch-side sources. A queue restart
  // never predicts again, so an override in the same cycle still takes effect
  // alongside it.
  assign take_be = be_valid;
  // A fix older than the restart point squashes the restart's block too
  assign fix_before_uq = fix_alive && !pos_squashed(fix_pos, uq_recovery_restart_pos);
  assign take_uq = !take_be && uq_alive && !fix_before_uq;
  assign take_uq_ftq_error = !take_be && uq_ftq_error_alive;
  // An override older than the fix squashes the fix's block as well, so the
  // older of the two points wins. A fix that yields loses a tie too.
  assign fix_yields = predecode_recovery_fix_yield_f4 && (override_pos == fix_pos);
  assign fix_beaten = override_valid && (!pos_squashed(override_pos, fix_pos) || fix_yields);
  assign take_fix = !take_be && !take_uq && !take_uq_ftq_error && fix_alive && !fix_beaten;
  // The read error waits while a fix is alive, also when an override beats
  // that fix, so that the restore index below never depends on the override.
  // The FTQ raises the error again in the next cycle.
  assign take_ftq = !take_be && !take_uq && !take_uq_ftq_error && !fix_alive && ftq_alive;
  assign take_override = !take_be && !take_fix && !take_uq_ftq_error && !take_ftq && override_valid;

  assign correction_pred = take_fix ? predecode_recovery_fix_f4.pred : override_pred;
  assign correction_pos = take_fix ? fix_pos : override_pos;

  // Cut of the next cycle
  assign cut_next_valid = take_be || take_fix || take_override || take_uq_ftq_error || take_ftq;
  assign cut_next_pos = take_be ? be_point :
      take_uq_ftq_error ? uq_recovery_restart_pos :
      take_ftq ? ftq_recovery_read_error_pos : correction_pos;

  // Only the back-end redirect's cut is announced to the FTQ, which registers
  // its allocation ready from it. The fetch-side cuts are settled too late in
  // the cycle, so after one of them a full FTQ offers the freed entries a
  // cycle later.
  assign recovery_ftq_cut_next_valid = take_be;
  assign recovery_ftq_cut_next_pos = be_point;

  // Checkpoint read for the winner that restarts prediction from an entry.
  // The index is chosen without the override, which only decides the valid.
  assign recovery_ftq_restore_valid = take_be || take_fix || take_uq_ftq_error || take_ftq;
  assign recovery_ftq_restore_idx = take_be ? be_ptr.idx :
      take_uq_ftq_error ? uq_recovery_restart_pos.ptr.idx :
      fix_alive ? predecode_recovery_fix_f4.ptr.idx : ftq_recovery_read_error_pos.ptr.idx;

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q.priv <= PRIV_M;
      ctx_q.mode <= SATP_BARE;
      ctx_q.asid <= '0;
      squash_valid_q <= 1'b0;
      cut_valid_q <= 1'b0;
      cut_pred_valid_q <= 1'b0;
      mispredict_valid_q <= 1'b0;
      rewind_valid_q <= 1'b0;
      fix_cut_q <= 1'b0;
      restart_valid_q <= 1'b0;
      fencei_valid_q <= 1'b0;
      sfence_valid_q <= 1'b0;
    end else begin
      if (take_be) begin
        ctx_q <= be_ifu_redirect.ctx;
      end
      squash_valid_q <= take_be || take_uq || take_fix || take_override || take_uq_ftq_error;
      cut_valid_q <= cut_next_valid;
      cut_pred_valid_q <= take_be ? (be_ifu_redirect.cause == CAUSE_MISPREDICT) : 1'b1;
      mispredict_valid_q <= take_be && (be_ifu_redirect.cause == CAUSE_MISPREDICT);
      rewind_valid_q <= take_uq;
      fix_cut_q <= take_fix;
      restart_valid_q <= take_be || take_fix || take_override || take_uq_ftq_error;

      // The FTQ error request cuts its entry before the position, as a
      // refetch does
      if (take_uq_ftq_error) begin
        cut_pred_valid_q <= 1'b0;
      end
      fencei_valid_q <= take_be && (be_ifu_redirect.cause == CAUSE_FENCE_I);
      sfence_valid_q <= take_be && (be_ifu_redirect.cause == CAUSE_SFENCE_VMA);
      if (take_ftq) begin
        squash_valid_q  <= 1'b1;
        restart_valid_q <= 1'b1;
      end
    end
  end

  // Squash, cut and restart payloads
  always_ff @(posedge clk) begin
    if (take_be) begin
      continue_q <= 1'b0;
      squash_q.pos <= be_point;
      squash_q.delivery_only <= 1'b0;
      cut_pred_q <= be_pred;
      mispredict_offset_q <= be_ifu_redirect.offset;
      restart_va_q <= be_ifu_redirect.target;
      sfence_q.rs1_valid <= be_ifu_redirect.sfence_rs1_valid;
      sfence_q.rs2_valid <= be_ifu_redirect.sfence_rs2_valid;
      sfence_q.vaddr <= be_ifu_redirect.sfence_vaddr[VA_W-1:0];
      sfence_q.asid <= be_ifu_redirect.sfence_asid;
    end else if (take_uq_ftq_error) begin
      continue_q <= 1'b0;
      squash_q.pos <= uq_recovery_restart_pos;
      squash_q.delivery_only <= 1'b0;
      restart_va_q <= uq_recovery_ftq_error_pc;
    end else begin
      if (take_uq) begin
        squash_q.pos <= uq_recovery_restart_pos;
        squash_q.delivery_only <= 1'b1;
      end else if (take_fix || take_override) begin
        squash_q.pos <= correction_pos;
        squash_q.delivery_only <= 1'b0;
      end
      continue_q <= take_uq || ((take_fix || take_override) &&
          (correction_pred.end_offset > correction_pos.offset));
      // No override comes from a block in the last line below the top of
      // the legal range, so only a fix can fall through past the top
      if (take_fix || take_override) begin
        cut_pred_q <= correction_pred;
        restart_va_q <= take_fix ? next_va_extend(
            predecode_recovery_fix_f4.pred, ctx_mode(ctx_q)
        ) : va_extend(
            override_pred.next_va, ctx_mode(ctx_q)
        );
      end
    end
    if (cut_next_valid) begin
      cut_pos_q <= cut_next_pos;
    end
    if (take_uq) begin
      rewind_pos_q   <= uq_recovery_restart_pos;
      rewind_prior_q <= uq_recovery_restart_prior;
    end

    // Start of the rewound entry from the queue's next undelivered PC, so the
    // FTQ can rebuild a start that fails its check
    if (take_uq) begin
      rewind_start_valid_q <= uq_recovery_restart_va_valid;
      rewind_start_q <= uq_recovery_restart_va - VA_W'(uq_recovery_restart_pos.offset);
    end
    if (take_ftq) begin
      continue_q <= ftq_recovery_read_error_pred.end_offset > ftq_recovery_read_error_pos.offset;
      squash_q.pos <= ftq_recovery_read_error_pos;
      squash_q.delivery_only <= 1'b0;
      cut_pred_q <= ftq_recovery_read_error_pred;
      restart_va_q <= next_va_extend(ftq_recovery_read_error_pred, ctx_mode(ctx_q));
    end
  end

  assign recovery_all_ctx = ctx_q;
  assign recovery_all_squash_valid = squash_valid_q;
  assign recovery_all_squash = squash_q;

  // The squashed entry keeps bytes from the squash point on, as after a
  // restart or an extending correction
  assign recovery_uq_continue = continue_q;
  assign recovery_icache_fencei_valid = fencei_valid_q;
  assign recovery_itlb_sfence_valid = sfence_valid_q;
  assign recovery_itlb_sfence = sfence_q;

  assign recovery_ftq_cut_valid = cut_valid_q;
  assign recovery_ftq_cut_pos = cut_pos_q;
  assign recovery_ftq_cut_pred_valid = cut_pred_valid_q;
  assign recovery_ftq_cut_pred = cut_pred_q;
  assign recovery_ftq_mispredict_valid = mispredict_valid_q;
  assign recovery_ftq_mispredict_offset = mispredict_offset_q;
  assign recovery_ftq_rewind_valid = rewind_valid_q;
  assign recovery_ftq_rewind_pos = rewind_pos_q;
  assign recovery_ftq_queue_start_valid = rewind_start_valid_q;
  assign recovery_ftq_queue_start = rewind_start_q;
  assign recovery_predecode_rewind_prior = rewind_prior_q;

  assign recovery_fag_restart_valid = restart_valid_q;
  assign recovery_fag_restart_va = restart_va_q;
  assign recovery_fag_cut_valid = cut_valid_q;
  assign recovery_fag_cut_pos = cut_pos_q;

endmodule

// Predictor top
//
// The BTB, TAGE and the indirect predictor are looked up with each block at
// p0 and answer at p2 (the BTB's level 2 at p3), and the block's prediction
// is formed here from the first taken slot. The same cycle pushes the block's
// direction bits into the global history and does its return-stack
// operation, and the block's checkpoint is the state before that. A redirect
// restores the checkpoint of its entry and applies the cut block's own
// effect, and a p3 override does the same from the copy that p3 still holds.
// The restart lookup already indexes with the repaired history.
module lth_bpu
  import lth_pkg::*;
  import lth_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetch address generation
    input logic fag_pred_req_valid_p0,
    input lth_pred_req_t fag_pred_req_p0,
    output logic pred_fag_hold_p0,
    input logic fag_pred_live_p2,
    input logic fag_pred_override_p3,
    output logic pred_fag_resp_valid_p2,
    output lth_pred_resp_t pred_fag_resp_p2,
    output logic pred_fag_resp_valid_p3,
    output lth_pred_resp_t pred_fag_resp_p3,
    // Each answer's prediction against the one its block holds and against
    // the cut of the squash in effect
    input lth_block_pred_t fag_pred_held_p2,
    input lth_block_pred_t fag_pred_held_p3,
    output logic pred_fag_differ_p2,
    output logic pred_fag_differ_p3,
    output logic pred_fag_repeat_p2,
    output logic pred_fag_repeat_p3,
    output logic pred_fag_init_done,

    // Repair: the entry whose checkpoint is read, the checkpoint a cycle
    // later, and the cut it belongs to
    input logic recovery_pred_restore_valid,
    input logic [FTQ_IDX_W-1:0] recovery_pred_restore_idx,
    input logic ftq_pred_restore_valid,
    input lth_ckpt_t ftq_pred_restore_ckpt,
    input logic ftq_pred_restore_error,
    // The cut's wrap bit plays no part
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_fetch_pos_t recovery_pred_cut_pos,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic recovery_pred_cut_pred_valid,
    input lth_block_pred_t recovery_pred_cut_pred,

    // Commit-time update
    input logic ftq_pred_update_valid,
    input lth_pred_update_t ftq_pred_update,
    output logic bpu_ras_update_drop,

    // Parity events and error injection of the predictor arrays
    output logic btb_ras_err_valid,
    output lth_err_report_t btb_ras_err,
    input lth_inject_t ras_btb_inject,
    output logic btb_ras_inject_done,
    output logic tage_ras_err_valid,
    output lth_err_report_t tage_ras_err,
    input lth_inject_t ras_tage_inject,
    output logic tage_ras_inject_done,
    output logic ittage_ras_err_valid,
    output lth_err_report_t ittage_ras_err,
    input lth_inject_t ras_ittage_inject,
    output logic ittage_ras_inject_done,
    output logic rstack_ras_err_valid,
    output lth_err_report_t rstack_ras_err,
    input lth_inject_t ras_rstack_inject,
    output logic rstack_ras_inject_done
);

  // Unit answers
  logic btb_pred_resp_valid_p2;
  lth_btb_resp_t btb_pred_resp_p2;
  logic btb_pred_resp_valid_p3;
  lth_btb_resp_t btb_pred_resp_p3;
  // Both TAGE answers follow the BTB's, which gives the valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic tage_pred_resp_valid_p2;
  logic ittage_pred_resp_valid_p2;
  /* verilator lint_on UNUSEDSIGNAL */
  lth_tage_resp_t tage_pred_resp_p2;
  lth_ittage_resp_t ittage_pred_resp_p2;
  lth_ghist_state_t tage_pred_hist;
  lth_ghist_state_t tage_pred_lookup_hist_p0;
  logic rstack_pred_top_valid;
  logic [VA_W-1:0] rstack_pred_top_addr;
  lth_rstack_state_t rstack_pred_state;
  logic btb_pred_init_done;
  logic tage_pred_init_done;
  logic ittage_pred_init_done;

  // Unit updates
  logic pred_btb_update_valid;
  lth_btb_update_t pred_btb_update;
  logic btb_pred_update_ready;
  logic pred_tage_update_valid;
  lth_tage_update_t pred_tage_update;
  logic tage_pred_update_ready;
  logic pred_ittage_update_valid;
  lth_ittage_update_t pred_ittage_update;
  logic ittage_pred_update_ready;

  // History and return stack
  logic pred_tage_hist_push_valid_p2;
  lth_hist_push_t pred_tage_hist_push_p2;
  logic pred_tage_repair_valid;
  lth_ghist_repair_t pred_tage_repair;
  logic pred_rstack_op_valid_p2;
  lth_rstack_op_t pred_rstack_op_p2;
  logic pred_rstack_repair_valid;
  lth_rstack_repair_t pred_rstack_repair;

  // Block carried from p0
  logic [VA_W-1:0] start_p1_q;
  logic [VA_W-1:0] start_p2_q;
  logic [VA_W-1:0] start_p3_q;
  logic [VA_W-1:LINE_OFFSET_W] start_hi_next_p2_q;
  logic [VA_W-1:LINE_OFFSET_W] start_hi_next_p3_q;
  logic [FTQ_IDX_W-1:0] idx_p1_q;
  logic [FTQ_IDX_W-1:0] idx_p2_q;
  logic [FTQ_IDX_W-1:0] idx_p3_q;
  lth_ghist_state_t hist_p1_q;
  lth_ghist_state_t hist_p2_q;
  lth_ghist_state_t hist_p3_q;

  // p2 answer
  lth_block_pred_t pred_p2;
  lth_hist_push_t push_p2;
  lth_rstack_op_t op_p2;
  lth_ckpt_t ckpt_p2;
  logic live_p2;

  // p2 facts kept for p3
  logic [BTB_SLOTS-1:0] tage_taken_p3_q;
  logic [TAGE_META_W-1:0] tage_meta_p3_q;
  lth_ittage_resp_t ittage_p3_q;
  logic return_valid_p3_q;
  logic [VA_W-1:0] return_addr_p3_q;
  lth_ckpt_t ckpt_p3_q;

  // p3 answer
  lth_block_pred_t pred_p3;
  lth_hist_push_t push_p3;
  lth_rstack_op_t op_p3;

  // Compares
  logic cut_differ_p2;
  logic cut_differ_p3;

  // Repair
  lth_bpu_repair_note_t repair_note_q[FTQ_DEPTH];
  lth_bpu_repair_note_t restore_note_q;
  lth_hist_push_t repair_push;
  lth_rstack_op_t repair_op;

  // Notes
  logic note_p2_write;
  logic note_write;
  logic [FTQ_IDX_W-1:0] note_idx;
  lth_bpu_note_t note;
  lth_bpu_repair_note_t repair_note_in;

  logic update_hold_p0;
  logic restore_cut_q;
  logic cut_plain_valid;

  //--------------------------------------------------------------------------
  // Units

  lth_btb u_btb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pred_btb_req_valid_p0 (fag_pred_req_valid_p0),
      .pred_btb_req_pc_p0    (fag_pred_req_p0.pc),
      .btb_pred_resp_valid_p2(btb_pred_resp_valid_p2),
      .btb_pred_resp_p2      (btb_pred_resp_p2),
      .btb_pred_resp_valid_p3(btb_pred_resp_valid_p3),
      .btb_pred_resp_p3      (btb_pred_resp_p3),
      .pred_btb_update_valid (pred_btb_update_valid),
      .pred_btb_update       (pred_btb_update),
      .btb_pred_update_ready (btb_pred_update_ready),
      .btb_pred_init_done    (btb_pred_init_done),
      .btb_ras_err_valid     (btb_ras_err_valid),
      .btb_ras_err           (btb_ras_err),
      .ras_btb_inject        (ras_btb_inject),
      .btb_ras_inject_done   (btb_ras_inject_done)
  );

  lth_tage u_tage (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .pred_tage_req_valid_p0      (fag_pred_req_valid_p0),
      .pred_tage_req_pc_p0         (fag_pred_req_p0.pc),
      .tage_pred_resp_valid_p2     (tage_pred_resp_valid_p2),
      .tage_pred_resp_p2           (tage_pred_resp_p2),
      .pred_tage_update_valid      (pred_tage_update_valid),
      .pred_tage_update            (pred_tage_update),
      .tage_pred_update_ready      (tage_pred_update_ready),
      .tage_pred_init_done         (tage_pred_init_done),
      .tage_pred_hist              (tage_pred_hist),
      .tage_pred_lookup_hist_p0    (tage_pred_lookup_hist_p0),
      .pred_tage_hist_push_valid_p2(pred_tage_hist_push_valid_p2),
      .pred_tage_hist_push_p2      (pred_tage_hist_push_p2),
      .pred_tage_repair_valid      (pred_tage_repair_valid),
      .pred_tage_repair            (pred_tage_repair),
      .tage_ras_err_valid          (tage_ras_err_valid),
      .tage_ras_err                (tage_ras_err),
      .ras_tage_inject             (ras_tage_inject),
      .tage_ras_inject_done        (tage_ras_inject_done)
  );

  lth_ittage u_ittage (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pred_ittage_req_valid_p0 (fag_pred_req_valid_p0),
      .pred_ittage_req_pc_p0    (fag_pred_req_p0.pc),
      .pred_ittage_req_hist_p0  (tage_pred_lookup_hist_p0),
      .ittage_pred_resp_valid_p2(ittage_pred_resp_valid_p2),
      .ittage_pred_resp_p2      (ittage_pred_resp_p2),
      .pred_ittage_update_valid (pred_ittage_update_valid),
      .pred_ittage_update       (pred_ittage_update),
      .ittage_pred_update_ready (ittage_pred_update_ready),
      .ittage_pred_init_done    (ittage_pred_init_done),
      .ittage_ras_err_valid     (ittage_ras_err_valid),
      .ittage_ras_err           (ittage_ras_err),
      .ras_ittage_inject        (ras_ittage_inject),
      .ittage_ras_inject_done   (ittage_ras_inject_done)
  );

  lth_rstack u_rstack (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rstack_pred_top_valid   (rstack_pred_top_valid),
      .rstack_pred_top_addr    (rstack_pred_top_addr),
      .rstack_pred_state       (rstack_pred_state),
      .pred_rstack_op_valid_p2 (pred_rstack_op_valid_p2),
      .pred_rstack_op_p2       (pred_rstack_op_p2),
      .pred_rstack_repair_valid(pred_rstack_repair_valid),
      .pred_rstack_repair      (pred_rstack_repair),
      .rstack_ras_err_valid    (rstack_ras_err_valid),
      .rstack_ras_err          (rstack_ras_err),
      .ras_rstack_inject       (ras_rstack_inject),
      .rstack_ras_inject_done  (rstack_ras_inject_done)
  );

  assign pred_fag_init_done = btb_pred_init_done && tage_pred_init_done && ittage_pred_init_done;

  //--------------------------------------------------------------------------
  // Stage registers. The lookup history goes into the metadata, so that the
  // update indexes the tables exactly as the lookup did.

  always_ff @(posedge clk) begin
    start_p1_q <= fag_pred_req_p0.pc;
    idx_p1_q <= fag_pred_req_p0.ptr.idx;
    hist_p1_q <= tage_pred_lookup_hist_p0;
    start_p2_q <= start_p1_q;
    start_hi_next_p2_q <= start_p1_q[VA_W-1:LINE_OFFSET_W] + 1'b1;
    idx_p2_q <= idx_p1_q;
    hist_p2_q <= hist_p1_q;
    start_p3_q <= start_p2_q;
    start_hi_next_p3_q <= start_hi_next_p2_q;
    idx_p3_q <= idx_p2_q;
    hist_p3_q <= hist_p2_q;
    tage_taken_p3_q <= tage_pred_resp_p2.taken;
    tage_meta_p3_q <= tage_pred_resp_p2.meta;
    ittage_p3_q <= ittage_pred_resp_p2;
    return_valid_p3_q <= rstack_pred_top_valid;
    return_addr_p3_q <= rstack_pred_top_addr;
    ckpt_p3_q <= ckpt_p2;
  end

  //--------------------------------------------------------------------------
  // p2 answer from level 1

  lth_bpu_select u_select_p2 (
      .select_entry        (btb_pred_resp_p2.entry),
      .select_tage_taken   (tage_pred_resp_p2.taken),
      .select_ittage_hit   (ittage_pred_resp_p2.hit),
      .select_ittage_target(ittage_pred_resp_p2.target),
      .select_return_valid (rstack_pred_top_valid),
      .select_return_addr  (rstack_pred_top_addr),
      .select_start        (start_p2_q),
      .select_start_hi_next(start_hi_next_p2_q),
      .select_pred         (pred_p2),
      .select_push         (push_p2),
      .select_op           (op_p2)
  );

  assign ckpt_p2.ghist = tage_pred_hist;
  assign ckpt_p2.rstack = rstack_pred_state;

  assign pred_fag_resp_valid_p2 = btb_pred_resp_valid_p2;
  assign pred_fag_resp_p2.hit = btb_pred_resp_p2.hit;
  assign pred_fag_resp_p2.pred = pred_p2;
  assign pred_fag_resp_p2.ckpt = ckpt_p2;
  assign pred_fag_resp_p2.meta = {
    hist_p2_q, ittage_pred_resp_p2.meta, tage_pred_resp_p2.meta, btb_pred_resp_p2.meta
  };

  //--------------------------------------------------------------------------
  // p3 answer from level 2, with the directions and targets read at p2

  lth_bpu_select u_select_p3 (
      .select_entry        (btb_pred_resp_p3.entry),
      .select_tage_taken   (tage_taken_p3_q),
      .select_ittage_hit   (ittage_p3_q.hit),
      .select_ittage_target(ittage_p3_q.target),
      .select_return_valid (return_valid_p3_q),
      .select_return_addr  (return_addr_p3_q),
      .select_start        (start_p3_q),
      .select_start_hi_next(start_hi_next_p3_q),
      .select_pred         (pred_p3),
      .select_push         (push_p3),
      .select_op           (op_p3)
  );

  //--------------------------------------------------------------------------
  // Compares of both answers, formed beside the selects

  lth_bpu_compare u_held_p2 (
      .compare_entry        (btb_pred_resp_p2.entry),
      .compare_tage_taken   (tage_pred_resp_p2.taken),
      .compare_ittage_hit   (ittage_pred_resp_p2.hit),
      .compare_ittage_target(ittage_pred_resp_p2.target),
      .compare_return_valid (rstack_pred_top_valid),
      .compare_return_addr  (rstack_pred_top_addr),
      .compare_start        (start_p2_q),
      .compare_start_hi_next(start_hi_next_p2_q),
      .compare_pred         (fag_pred_held_p2),
      .compare_differ       (pred_fag_differ_p2)
  );

  lth_bpu_compare u_cut_p2 (
      .compare_entry        (btb_pred_resp_p2.entry),
      .compare_tage_taken   (tage_pred_resp_p2.taken),
      .compare_ittage_hit   (ittage_pred_resp_p2.hit),
      .compare_ittage_target(ittage_pred_resp_p2.target),
      .compare_return_valid (rstack_pred_top_valid),
      .compare_return_addr  (rstack_pred_top_addr),
      .compare_start        (start_p2_q),
      .compare_start_hi_next(start_hi_next_p2_q),
      .compare_pred         (recovery_pred_cut_pred),
      .compare_differ       (cut_differ_p2)
  );

  lth_bpu_compare u_held_p3 (
      .compare_entry        (btb_pred_resp_p3.entry),
      .compare_tage_taken   (tage_taken_p3_q),
      .compare_ittage_hit   (ittage_p3_q.hit),
      .compare_ittage_target(ittage_p3_q.target),
      .compare_return_valid (return_valid_p3_q),
      .compare_return_addr  (return_addr_p3_q),
      .compare_start        (start_p3_q),
      .compare_start_hi_next(start_hi_next_p3_q),
      .compare_pred         (fag_pred_held_p3),
      .compare_differ       (pred_fag_differ_p3)
  );

  lth_bpu_compare u_cut_p3 (
      .compare_entry        (btb_pred_resp_p3.entry),
      .compare_tage_taken   (tage_taken_p3_q),
      .compare_ittage_hit   (ittage_p3_q.hit),
      .compare_ittage_target(ittage_p3_q.target),
      .compare_return_valid (return_valid_p3_q),
      .compare_return_addr  (return_addr_p3_q),
      .compare_start        (start_p3_q),
      .compare_start_hi_next(start_hi_next_p3_q),
      .compare_pred         (recovery_pred_cut_pred),
      .compare_differ       (cut_differ_p3)
  );

  assign pred_fag_repeat_p2 = !cut_differ_p2;
  assign pred_fag_repeat_p3 = !cut_differ_p3;

  assign pred_fag_resp_valid_p3 = btb_pred_resp_valid_p3;
  assign pred_fag_resp_p3.hit = btb_pred_resp_p3.hit;
  assign pred_fag_resp_p3.pred = pred_p3;
  assign pred_fag_resp_p3.ckpt = ckpt_p3_q;
  assign pred_fag_resp_p3.meta = {
    hist_p3_q, ittage_p3_q.meta, tage_meta_p3_q, btb_pred_resp_p3.meta
  };

  //--------------------------------------------------------------------------
  // Speculative state at p2. A block that a p3 override is about to cut
  // changes nothing.

  assign live_p2 = fag_pred_live_p2 && btb_pred_resp_valid_p2 && btb_pred_resp_p2.hit &&
      !fag_pred_override_p3;

  assign pred_tage_hist_push_valid_p2 = live_p2 && (push_p2.count != 2'd0);
  assign pred_tage_hist_push_p2 = push_p2;
  assign pred_rstack_op_valid_p2 = live_p2 && (op_p2.push || op_p2.pop);
  assign pred_rstack_op_p2 = op_p2;

  //--------------------------------------------------------------------------
  // Repair from the redirect's slot note and cut

  lth_bpu_repair u_repair (
      .repair_note      (restore_note_q),
      .repair_cut_offset(recovery_pred_cut_pos.offset),
      .repair_pred_valid(recovery_pred_cut_pred_valid),
      .repair_pred      (recovery_pred_cut_pred),
      .repair_push      (repair_push),
      .repair_op        (repair_op)
  );

  // A checkpoint read for a redirect wins over a p3 override, which that
  // redirect has already cut
  always_comb begin
    pred_tage_repair_valid = ftq_pred_restore_valid || fag_pred_override_p3;
    pred_rstack_repair_valid = pred_tage_repair_valid;
    pred_tage_repair.clear = 1'b0;
    pred_tage_repair.state = ckpt_p3_q.ghist;
    pred_tage_repair.push = push_p3;
    pred_rstack_repair.clear = 1'b0;
    pred_rstack_repair.state = ckpt_p3_q.rstack;
    pred_rstack_repair.op = op_p3;
    if (ftq_pred_restore_valid) begin
      pred_tage_repair.clear = ftq_pred_restore_error;
      pred_tage_repair.state = ftq_pred_restore_ckpt.ghist;
      pred_tage_repair.push = repair_push;
      pred_rstack_repair.clear = ftq_pred_restore_error;
      pred_rstack_repair.state = ftq_pred_restore_ckpt.rstack;
      pred_rstack_repair.op = repair_op;
    end
  end

  //--------------------------------------------------------------------------
  // Notes per FTQ entry, from the p2 answer or from a p3 override

  assign note_p2_write = fag_pred_live_p2 && btb_pred_resp_valid_p2;
  assign note_write = note_p2_write || fag_pred_override_p3;

  always_comb begin
    note_idx = idx_p2_q;
    note.end_offset = btb_pred_resp_p2.entry.end_offset;
    note.slot0_target = btb_pred_resp_p2.entry.slot[0].target;
    note.slot1_target = btb_pred_resp_p2.entry.slot[1].target;
    note.slot[0] = slot_of(btb_pred_resp_p2.entry.slot[0]);
    note.slot[1] = slot_of(btb_pred_resp_p2.entry.slot[1]);
    note.taken = tage_pred_resp_p2.taken;
    repair_note_in.start = start_p2_q[VA_W-1:1];
    if (fag_pred_override_p3) begin
      note_idx = idx_p3_q;
      note.end_offset = btb_pred_resp_p3.entry.end_offset;
      note.slot0_target = btb_pred_resp_p3.entry.slot[0].target;
      note.slot1_target = btb_pred_resp_p3.entry.slot[1].target;
      note.slot[0] = slot_of(btb_pred_resp_p3.entry.slot[0]);
      note.slot[1] = slot_of(btb_pred_resp_p3.entry.slot[1]);
      note.taken = tage_taken_p3_q;
      repair_note_in.start = start_p3_q[VA_W-1:1];
    end
    repair_note_in.slot = note.slot;
  end

  always_ff @(posedge clk) begin
    if (note_write) begin
      repair_note_q[note_idx] <= repair_note_in;
    end
  end

  // The redirect's note is read with its checkpoint, a cycle before the
  // repair, to keep the table's read mux off the repair path into p0. It is
  // read in every cycle, because the restore valid settles late (it waits
  // for the override), and only a restore uses the note.
  always_ff @(posedge clk) begin
    restore_note_q <= repair_note_q[recovery_pred_restore_idx];
    if (note_write && (note_idx == recovery_pred_restore_idx)) begin
      restore_note_q <= repair_note_in;
    end
  end

  //--------------------------------------------------------------------------
  // Commit-time update

  // A restore's cut arrives a cycle after its index. One without a
  // prediction (an exception, a refetch, a fence, an FTQ-field error) that
  // keeps part of its entry is marked, so its end is never trained.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_cut_q <= 1'b0;
    end else begin
      restore_cut_q <= recovery_pred_restore_valid;
    end
  end

  assign cut_plain_valid = restore_cut_q && !recovery_pred_cut_pred_valid &&
      (recovery_pred_cut_pos.offset != '0);

  lth_bpu_update u_update (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .note_wr_en              (note_write),
      .note_wr_idx             (note_idx),
      .note_wr                 (note),
      .cut_plain_valid         (cut_plain_valid),
      .cut_plain_idx           (recovery_pred_cut_pos.ptr.idx),
      .ftq_pred_update_valid   (ftq_pred_update_valid),
      .ftq_pred_update         (ftq_pred_update),
      .fag_pred_req_valid_p0   (fag_pred_req_valid_p0),
      .fag_pred_req_pc_p0      (fag_pred_req_p0.pc),
      .update_hold_p0          (update_hold_p0),
      .update_drop             (bpu_ras_update_drop),
      .pred_btb_update_valid   (pred_btb_update_valid),
      .pred_btb_update         (pred_btb_update),
      .btb_pred_update_ready   (btb_pred_update_ready),
      .pred_tage_update_valid  (pred_tage_update_valid),
      .pred_tage_update        (pred_tage_update),
      .tage_pred_update_ready  (tage_pred_update_ready),
      .pred_ittage_update_valid(pred_ittage_update_valid),
      .pred_ittage_update      (pred_ittage_update),
      .ittage_pred_update_ready(ittage_pred_update_ready)
  );

  assign pred_fag_hold_p0 = update_hold_p0;

endmodule

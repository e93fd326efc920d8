// FTQ checkpoint restore and predictor update read-out
//
// Checkpoint and metadata sit in register files written at p2 and p3, with
// the predecode facts in a third one. A released entry is read out in the
// cycle after its commit reached the release pointer, and its update leaves
// in the next cycle with the metadata word. The update reads its own copy of
// the checkpoint, so a restore in every cycle never holds an update back.
module lth_ftq_update
  import lth_pkg::*;
  import lth_ftq_pkg::*;
#(
    parameter  int unsigned DEPTH    = FTQ_DEPTH,
    localparam int unsigned IDX_W    = $clog2(DEPTH),
    localparam int unsigned CKPT_W   = $bits(lth_ckpt_t),
    localparam int unsigned META_W   = CKPT_W + PRED_META_W,
    localparam int unsigned INJECT_W = $bits(lth_inject_t) - $bits(lth_array_e) - 1
) (
    input logic clk,
    input logic rst_n,

    // Final prediction and its injection
    input logic final_valid,
    input logic [IDX_W-1:0] final_idx,
    input lth_ckpt_t final_ckpt,
    input logic [PRED_META_W-1:0] final_meta,
    input logic [DEPTH-1:0] final_written_q,
    input logic inject_final_arm,
    input logic [INJECT_W-1:0] inject_word_bit,
    output logic store_inject_done,

    // Predecode facts
    input logic facts_write,
    input logic [IDX_W-1:0] facts_idx,
    input lth_ftq_facts_t facts_in,

    // Restore
    input logic restore_valid,
    input logic [IDX_W-1:0] restore_idx,
    output logic ftq_fag_restore_valid,
    output lth_ckpt_t ftq_fag_restore_ckpt,
    output logic ftq_fag_restore_error,
    output logic restore_error_valid,
    output logic [IDX_W-1:0] restore_error_idx,

    // Entry at the release pointer
    input logic update_issue,
    input logic [IDX_W:0] release_q,
    input logic [IDX_W-1:0] release_idx,
    input logic [VA_W-1:0] release_start,
    input lth_block_pred_t release_pred,
    input logic release_facts_valid,
    input logic release_mispredict,
    input logic [BLOCK_OFFSET_W-1:0] release_mispredict_offset,
    input logic release_read_fail,
    input lth_ftq_group_e release_read_group,

    // Update
    output logic update_valid_q,
    output logic [IDX_W-1:0] update_idx,
    output logic update_addr_fail_q,
    output lth_ftq_group_e update_addr_group_q,
    output logic update_meta_fail,
    output lth_pred_update_t ftq_pred_update
);

  localparam int unsigned META_SLICES = (META_W + FTQ_META_SLICE_W - 1) / FTQ_META_SLICE_W;
  localparam int unsigned CKPT_SLICES = (CKPT_W + FTQ_META_SLICE_W - 1) / FTQ_META_SLICE_W;

  logic [META_W-1:0] meta_rd_data;
  logic [CKPT_W-1:0] ckpt_rd_data;
  logic [META_SLICES-1:0] meta_parity_error;
  logic [CKPT_SLICES-1:0] ckpt_parity_error;
  logic meta_inject_done;
  logic ckpt_inject_done;
  logic restore_valid_q;
  logic [IDX_W-1:0] restore_idx_q;

  lth_ftq_facts_t update_facts;
  // The facts store keeps no parity and takes no injection
  /* verilator lint_off UNUSEDSIGNAL */
  logic facts_parity_error;
  logic facts_inject_done;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [IDX_W:0] update_ptr_q;
  logic [VA_W-1:0] update_start_q;
  lth_block_pred_t update_pred_q;
  logic update_facts_valid_q;
  logic update_mispredict_q;
  logic [BLOCK_OFFSET_W-1:0] update_mispredict_offset_q;
  logic update_written_q;

  // Checkpoint and metadata stores
  lth_ftq_meta_store #(
      .DEPTH       (DEPTH),
      .WIDTH       (META_W),
      .SLICE_W     (FTQ_META_SLICE_W),
      .PREFER_MACRO(1'b1)
  ) u_meta_store (
      .clk            (clk),
      .rd_en          (update_issue),
      .rd_addr        (release_idx),
      .rd_data        (meta_rd_data),
      .rd_parity_error(meta_parity_error),
      .wr_en          (final_valid),
      .wr_addr        (final_idx),
      .wr_data        ({final_meta, final_ckpt}),
      .inject_arm     (inject_final_arm),
      .inject_bit     (inject_word_bit),
      .inject_done    (meta_inject_done)
  );

  // Both copies take the same injected flip, so they stay equal
  lth_ftq_meta_store #(
      .DEPTH       (DEPTH),
      .WIDTH       (CKPT_W),
      .SLICE_W     (FTQ_META_SLICE_W),
      .PREFER_MACRO(1'b1)
  ) u_ckpt_store (
      .clk            (clk),
      .rd_en          (restore_valid),
      .rd_addr        (restore_idx),
      .rd_data        (ckpt_rd_data),
      .rd_parity_error(ckpt_parity_error),
      .wr_en          (final_valid),
      .wr_addr        (final_idx),
      .wr_data        (final_ckpt),
      .inject_arm     (inject_final_arm),
      .inject_bit     (inject_word_bit),
      .inject_done    (ckpt_inject_done)
  );

  assign store_inject_done = meta_inject_done || ckpt_inject_done;

  // Facts are read with the metadata, so the word arrives in the cycle after
  // the release like the metadata word
  lth_regfile_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       ($bits(lth_ftq_facts_t)),
      .STORE_PARITY(1'b0),
      .PREFER_MACRO(1'b1)
  ) u_facts_store (
      .clk            (clk),
      .rd_en          (update_issue),
      .rd_addr        (release_idx),
      .rd_data        (update_facts),
      .rd_parity_error(facts_parity_error),
      .wr_en          (facts_write),
      .wr_addr        (facts_idx),
      .wr_data        (facts_in),
      .inject_arm     (1'b0),
      .inject_bit     ('0),
      .inject_done    (facts_inject_done)
  );

  // A checkpoint never written (a fault block's) is not restored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_valid_q <= 1'b0;
    end else begin
      restore_valid_q <= restore_valid && final_written_q[restore_idx];
    end
  end

  always_ff @(posedge clk) begin
    if (restore_valid) begin
      restore_idx_q <= restore_idx;
    end
  end

  assign ftq_fag_restore_valid = restore_valid_q;
  assign ftq_fag_restore_ckpt = ckpt_rd_data;
  assign ftq_fag_restore_error = |ckpt_parity_error;
  assign restore_error_valid = restore_valid_q && (ckpt_parity_error != '0);
  assign restore_error_idx = restore_idx_q;

  // Update read-out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= update_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (update_issue) begin
      update_ptr_q <= release_q;
      update_start_q <= release_start;
      update_pred_q <= release_pred;
      update_facts_valid_q <= release_facts_valid;
      update_mispredict_q <= release_mispredict;
      update_mispredict_offset_q <= release_mispredict_offset;
      update_addr_fail_q <= release_read_fail;
      update_addr_group_q <= release_read_group;
      update_written_q <= final_written_q[release_idx];
    end
  end

  assign update_idx = update_ptr_q[IDX_W-1:0];
  assign update_meta_fail = update_written_q && (meta_parity_error != '0);

  always_comb begin
    ftq_pred_update.start_va = update_start_q;
    ftq_pred_update.pred = update_pred_q;
    ftq_pred_update.info = '0;
    ftq_pred_update.info.ptr.wrap = update_ptr_q[IDX_W];
    ftq_pred_update.info.ptr.idx = FTQ_IDX_W'(update_ptr_q[IDX_W-1:0]);
    if (update_facts_valid_q) begin
      ftq_pred_update.info.end_offset = update_facts.end_offset;
      ftq_pred_update.info.cond_mask = update_facts.cond_mask;
      ftq_pred_update.info.last_br_type = update_facts.last_br_type;
      ftq_pred_update.info.last_br_offset = update_facts.last_br_offset;
      ftq_pred_update.info.last_br_target = update_facts.last_br_target;
    end
    ftq_pred_update.mispredict = update_mispredict_q;
    ftq_pred_update.mispredict_offset = update_mispredict_q ? update_mispredict_offset_q : '0;
    ftq_pred_update.actual_taken = update_pred_q.taken;
    ftq_pred_update.actual_target = update_pred_q.next_va;
    ftq_pred_update.ckpt = meta_rd_data[CKPT_W-1:0];
    ftq_pred_update.meta = meta_rd_data[META_W-1:CKPT_W];
  end

endmodule

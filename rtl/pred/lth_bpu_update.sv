// Commit-time predictor update
//
// A committed block's update is joined with the note its prediction left
// (the BTB slots and TAGE directions) and split into BTB, TAGE
// and indirect-predictor writes. Writes that would change nothing are not
// queued. Each queued record waits until p0 is not reading its bank and the
// units are ready. Prediction gives up p0 while the queue is past half full,
// and once it is half full a droppable record that meets a p0 read of its
// bank is dropped and counted. The commit port has no ready, so a full queue
// drops and counts any record.
module lth_bpu_update
  import lth_pkg::*;
  import lth_bpu_pkg::*;
#(
    parameter int unsigned DEPTH = BPU_UPDATE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Notes written at p2 and rewritten by a p3 override
    input logic note_wr_en,
    input logic [FTQ_IDX_W-1:0] note_wr_idx,
    input lth_bpu_note_t note_wr,

    // Cuts that are not a branch outcome (an exception, a refetch, a fence)
    input logic cut_plain_valid,
    input logic [FTQ_IDX_W-1:0] cut_plain_idx,

    // Committed blocks
    input logic ftq_pred_update_valid,
    input lth_pred_update_t ftq_pred_update,

    // p0 read
    input logic fag_pred_req_valid_p0,
    input logic [VA_W-1:0] fag_pred_req_pc_p0,
    output logic update_hold_p0,
    output logic update_drop,

    // Unit writes
    output logic pred_btb_update_valid,
    output lth_btb_update_t pred_btb_update,
    input logic btb_pred_update_ready,
    output logic pred_tage_update_valid,
    output lth_tage_update_t pred_tage_update,
    input logic tage_pred_update_ready,
    output logic pred_ittage_update_valid,
    output lth_ittage_update_t pred_ittage_update,
    input logic ittage_pred_update_ready
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned HALF = DEPTH / 2;
  localparam int unsigned NOTE_W = $bits(lth_bpu_note_t);
  localparam int unsigned NOTE_SLICE_W = 45;
  localparam int unsigned NOTE_SLICES = (NOTE_W + NOTE_SLICE_W - 1) / NOTE_SLICE_W;
  localparam logic [BLOCK_OFFSET_W-1:0] WINDOW_END = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);

  // Fields of the BTB metadata slice: level written (1 or 2 on a hit) and
  // a promotion started by the lookup
  localparam int unsigned BTB_LEVEL_LSB = 0;
  localparam int unsigned BTB_PROMOTE_BIT = 5;

  // Parity bit of the indirect predictor's metadata
  localparam int unsigned ITTAGE_PERR_BIT = 1;

  // Stage u0: note read
  logic note_rd_en;
  logic [NOTE_W-1:0] note_rd_data;
  logic [NOTE_SLICES-1:0] note_rd_error;
  // The notes take no error injection
  /* verilator lint_off UNUSEDSIGNAL */
  logic note_inject_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic valid_u1_q;
  lth_pred_update_t update_u1_q;
  logic [FTQ_DEPTH-1:0] plain_cut_q;
  logic plain_cut_u1_q;

  // Stage u1: split
  lth_bpu_note_t note;
  // The checkpoint and the entry's wrap bit play no part in the update
  /* verilator lint_off UNUSEDSIGNAL */
  lth_pred_update_t update;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BLOCK_OFFSET_W-1:0] block_end;
  logic plain_cut;
  logic [1:0] btb_level;
  logic btb_hit;
  lth_br_type_e last_type;
  logic [BLOCK_OFFSET_W-1:0] last_offset;
  logic [VA_W-1:0] last_target;
  logic [BLOCK_OFFSET_W-1:0] limit;
  logic keep_first;
  logic keep_second;
  lth_btb_slot_t last_slot;
  lth_btb_entry_t entry;
  logic entry_same;
  logic btb_needed;
  logic [BTB_SLOTS-1:0] slot_cond;
  logic [BTB_SLOTS-1:0] br_valid;
  logic [BTB_SLOTS-1:0] br_taken;
  logic [BTB_SLOTS-1:0] br_mispredict;
  lth_tage_update_t tage_candidate;
  logic tage_needed;
  logic indirect;
  logic ittage_mispredict;
  logic ittage_needed;
  lth_bpu_record_t record;
  logic record_needed;
  logic collide_u1;

  // Queue
  // Packed, so that synthesis keeps the records in flops
  lth_bpu_record_t [DEPTH-1:0] queue_q;
  logic [PTR_W:0] head_q;
  logic [PTR_W:0] tail_q;
  logic [PTR_W:0] count;
  logic enqueue;
  logic head_valid;
  // The keep bit only decides whether a record is queued
  /* verilator lint_off UNUSEDSIGNAL */
  lth_bpu_record_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_free;
  logic btb_fire;
  logic tage_fire;
  logic ittage_fire;
  logic head_done;

  //--------------------------------------------------------------------------
  // u0

  assign note_rd_en = ftq_pred_update_valid;

  lth_ftq_meta_store #(
      .DEPTH  (FTQ_DEPTH),
      .WIDTH  (NOTE_W),
      .SLICE_W(NOTE_SLICE_W)
  ) u_note_store (
      .clk            (clk),
      .rd_en          (note_rd_en),
      .rd_addr        (ftq_pred_update.info.ptr.idx),
      .rd_data        (note_rd_data),
      .rd_parity_error(note_rd_error),
      .wr_en          (note_wr_en),
      .wr_addr        (note_wr_idx),
      .wr_data        (note_wr),
      .inject_arm     (1'b0),
      .inject_bit     ('0),
      .inject_done    (note_inject_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_u1_q <= 1'b0;
    end else begin
      valid_u1_q <= ftq_pred_update_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ftq_pred_update_valid) begin
      update_u1_q <= ftq_pred_update;
    end
  end

  // An entry's end moved by a plain cut. The mark is cleared when a new
  // block's note is written into the entry, and a plain cut is the last cut
  // an entry sees, because every instruction before it has committed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_cut_q <= '0;
    end else begin
      for (int e = 0; e < FTQ_DEPTH; e++) begin
        if (cut_plain_valid && (cut_plain_idx == FTQ_IDX_W'(e))) begin
          plain_cut_q[e] <= 1'b1;
        end else if (note_wr_en && (note_wr_idx == FTQ_IDX_W'(e))) begin
          plain_cut_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_cut_u1_q <= 1'b0;
    end else if (ftq_pred_update_valid) begin
      plain_cut_u1_q <= plain_cut_q[ftq_pred_update.info.ptr.idx];
    end
  end

  //--------------------------------------------------------------------------
  // u1

  assign note = lth_bpu_note_t'(note_rd_data);
  assign update = update_u1_q;
  assign block_end = update.pred.end_offset;
  assign btb_level = update.meta[BTB_META_LSB+BTB_LEVEL_LSB+:2];
  assign btb_hit = (btb_level == 2'd1) || (btb_level == 2'd2);
  assign plain_cut = plain_cut_u1_q;

  // Last instruction of the block as committed: the mispredicted one, or
  // the end predecode found when the block still ends there. After a plain
  // cut the predicted transfer never ran.
  always_comb begin
    last_type   = BR_NONE;
    last_offset = '0;
    if (update.mispredict) begin
      last_type   = update.pred.br_type;
      last_offset = update.mispredict_offset;
    end else if (!plain_cut && (update.info.end_offset == block_end)) begin
      last_type   = update.info.last_br_type;
      last_offset = update.info.last_br_offset;
    end
  end

  always_comb begin
    last_target = '0;
    if (update.pred.taken) begin
      last_target = update.pred.next_va;
    end else if ((update.info.last_br_offset == last_offset) &&
                 (update.info.last_br_type == BR_COND)) begin
      last_target = update.info.last_br_target;
    end
  end

  assign last_slot.valid = 1'b1;
  assign last_slot.offset = last_offset;
  assign last_slot.br_type = last_type;
  assign last_slot.rvc = (block_end - last_offset) == BLOCK_OFFSET_W'(2);
  assign last_slot.target = last_target;

  // BTB entry: the conditional branches the prediction knew before the last
  // instruction keep their slots, and the last instruction, when it is a
  // transfer, takes the free slot. With two conditional branches before it,
  // an unconditional transfer gets none.
  assign limit = (last_type != BR_NONE) ? last_offset : block_end;
  assign keep_first = note.slot[0].valid && (note.slot[0].offset < limit);
  assign keep_second = keep_first && note.slot[1].valid && (note.slot[1].br_type == BR_COND) &&
      (note.slot[1].offset < limit) && (last_type != BR_COND);

  always_comb begin
    entry = '0;
    entry.end_offset = block_end;
    if (keep_first) begin
      entry.slot[0].valid = 1'b1;
      entry.slot[0].offset = note.slot[0].offset;
      entry.slot[0].br_type = BR_COND;
      entry.slot[0].rvc = note.slot[0].rvc;
      entry.slot[0].target = note.slot0_target;
    end
    if (keep_second) begin
      entry.slot[1].valid = 1'b1;
      entry.slot[1].offset = note.slot[1].offset;
      entry.slot[1].br_type = BR_COND;
      entry.slot[1].rvc = note.slot[1].rvc;
      entry.slot[1].target = note.slot1_target;
    end else if ((last_type == BR_COND) && !keep_first) begin
      entry.slot[0] = last_slot;
    end else if (last_type != BR_NONE) begin
      entry.slot[1] = last_slot;
    end
  end

  // The entry the prediction read, as far as the note keeps it
  assign entry_same = (entry.end_offset == note.end_offset) &&
      (entry.slot[0].valid == note.slot[0].valid) && (!entry.slot[0].valid ||
      ((entry.slot[0].offset == note.slot[0].offset) && (entry.slot[0].rvc == note.slot[0].rvc) &&
      (entry.slot[0].target == note.slot0_target))) &&
      (entry.slot[1].valid == note.slot[1].valid) && (!entry.slot[1].valid ||
      ((entry.slot[1].offset == note.slot[1].offset) && (entry.slot[1].rvc == note.slot[1].rvc) &&
      (entry.slot[1].br_type == note.slot[1].br_type) &&
      ((entry.slot[1].br_type != BR_COND) || (entry.slot[1].target == note.slot1_target))));

  // A plain cut's end is never trained
  assign btb_needed = !plain_cut && !(btb_hit && !update.mispredict && entry_same) &&
      (btb_hit || entry.slot[0].valid || entry.slot[1].valid || (block_end != WINDOW_END));

  // TAGE: the conditional slots of the entry written back, which the next
  // lookup will see. TAGE answered both slots at p2 even when the BTB
  // missed, so the branch that allocates the entry also trains its counter.
  assign slot_cond[0] = entry.slot[0].valid;
  assign slot_cond[1] = entry.slot[1].valid && (entry.slot[1].br_type == BR_COND);

  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      br_valid[s] = slot_cond[s];
      br_taken[s] = br_valid[s] && update.pred.taken && !plain_cut &&
          (slot_end(slot_of(entry.slot[s])) == block_end);
      br_mispredict[s] = br_valid[s] && (note.taken[s] != br_taken[s]);
    end
  end

  // TAGE's own write rules tell whether the update changes anything
  always_comb begin
    tage_candidate.start_va = update.start_va;
    tage_candidate.hist = update.meta[HIST_META_LSB+:HIST_META_W];
    tage_candidate.br_valid = br_valid;
    tage_candidate.taken = br_taken;
    tage_candidate.mispredict = br_mispredict;
    tage_candidate.meta = update.meta[TAGE_META_LSB+:TAGE_META_W];
    tage_candidate.keep = |br_mispredict;
  end

  assign tage_needed = (|br_valid) && lth_tage_pkg::tage_update_changes(tage_candidate);

  // Indirect predictor: a taken indirect jump or call at the block end
  assign indirect = update.pred.taken && !plain_cut &&
      ((last_type == BR_JALR) || (last_type == BR_CALL_IND));
  assign ittage_mispredict = update.mispredict && (update.mispredict_offset == last_offset);
  assign ittage_needed = indirect &&
      (ittage_mispredict || update.meta[ITTAGE_META_LSB+ITTAGE_PERR_BIT]);

  // Record. A note that fails parity leaves the block without an update.
  always_comb begin
    record.bank = update.start_va[PRED_BANK_BIT];
    record.btb_valid = btb_needed;
    record.btb.start_va = update.start_va;
    record.btb.entry = entry;
    record.btb.meta = update.meta[BTB_META_LSB+:BTB_META_W];
    record.btb.keep = update.mispredict || update.meta[BTB_META_LSB+BTB_PROMOTE_BIT];
    record.tage_valid = tage_needed;
    record.tage = tage_candidate;
    record.ittage_valid = ittage_needed;
    record.ittage.start_va = update.start_va;
    record.ittage.hist = update.meta[HIST_META_LSB+:HIST_META_W];
    record.ittage.target = update.pred.next_va;
    record.ittage.mispredict = ittage_mispredict;
    record.ittage.meta = update.meta[ITTAGE_META_LSB+:ITTAGE_META_W];
    record.ittage.keep = ittage_mispredict;
    record.keep = (btb_needed && record.btb.keep) || (tage_needed && record.tage.keep) ||
        (ittage_needed && record.ittage.keep);
  end

  assign record_needed = valid_u1_q && !(|note_rd_error) &&
      (btb_needed || tage_needed || ittage_needed);
  assign collide_u1 = fag_pred_req_valid_p0 && (fag_pred_req_pc_p0[PRED_BANK_BIT] == record.bank);

  //--------------------------------------------------------------------------
  // Queue

  assign count = tail_q - head_q;
  assign enqueue = record_needed && (count < (PTR_W + 1)'(DEPTH)) &&
      ((count < (PTR_W + 1)'(HALF)) || !collide_u1 || record.keep);
  assign update_drop = record_needed && !enqueue;
  assign update_hold_p0 = count > (PTR_W + 1)'(HALF);

  assign head_valid = count != '0;
  assign head = queue_q[head_q[PTR_W-1:0]];
  assign head_free = !(fag_pred_req_valid_p0 && (fag_pred_req_pc_p0[PRED_BANK_BIT] == head.bank));

  assign pred_btb_update_valid = head_valid && head_free && head.btb_valid;
  assign pred_btb_update = head.btb;
  assign pred_tage_update_valid = head_valid && head_free && head.tage_valid;
  assign pred_tage_update = head.tage;
  assign pred_ittage_update_valid = head_valid && head_free && head.ittage_valid;
  assign pred_ittage_update = head.ittage;

  assign btb_fire = pred_btb_update_valid && btb_pred_update_ready;
  assign tage_fire = pred_tage_update_valid && tage_pred_update_ready;
  assign ittage_fire = pred_ittage_update_valid && ittage_pred_update_ready;
  assign head_done = head_valid && (!head.btb_valid || btb_fire) &&
      (!head.tage_valid || tage_fire) && (!head.ittage_valid || ittage_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (head_done) begin
        head_q <= head_q + 1'b1;
      end
      if (enqueue) begin
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  // A unit that took its part is not presented the record again
  always_ff @(posedge clk) begin
    if (head_valid && !head_done) begin
      if (btb_fire) begin
        queue_q[head_q[PTR_W-1:0]].btb_valid <= 1'b0;
      end
      if (tage_fire) begin
        queue_q[head_q[PTR_W-1:0]].tage_valid <= 1'b0;
      end
      if (ittage_fire) begin
        queue_q[head_q[PTR_W-1:0]].ittage_valid <= 1'b0;
      end
    end
    if (enqueue) begin
      queue_q[tail_q[PTR_W-1:0]] <= record;
    end
  end

endmodule

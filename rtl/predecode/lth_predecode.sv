// Predecode: turns line accesses into the instructions of each fetch block.
// f3 lays every access on its block frame and finds the instruction starts
// from where the block (or the previous access) left off, holding back the
// first half of an instruction cut by the end of the access; f4 takes up to
// four instructions a cycle from the fetch buffer, expands the compressed
// ones and applies the fetch block rule. Corrections go to recovery with the
// instructions that end the block, and the block summary for the FTQ
// follows one cycle later.
module lth_predecode
  import lth_pkg::*;
  import lth_predecode_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic recovery_predecode_squash_valid,
    // A delivery-only squash is handled like any other
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_predecode_squash,
    /* verilator lint_on UNUSEDSIGNAL */
    // The squash needs no cut point: the micro-op cache owns its entry
    input logic uc_predecode_cut_skip,
    // Whole-block take of the micro-op cache, which ends the entry's cut points
    input logic uc_predecode_take_valid,
    input lth_ftq_ptr_t uc_predecode_take_ptr,
    // Oldest line access the I-cache still holds, which bounds the cut points
    input logic icache_predecode_oldest_valid,
    input lth_ftq_ptr_t icache_predecode_oldest_ptr,
    input logic recovery_predecode_cut_fetched,
    input logic recovery_predecode_cut_valid,
    input lth_block_pred_t recovery_predecode_cut_pred,
    input logic recovery_predecode_rewind_valid,
    input lth_fetch_pos_t recovery_predecode_rewind_pos,
    input lth_block_prior_t recovery_predecode_rewind_prior,
    input logic icache_predecode_valid_f2,
    input lth_fetch_line_t icache_predecode_line_f2,
    output logic predecode_icache_ready_f2,
    output logic predecode_recovery_fix_valid_f4,
    output lth_fetch_fix_t predecode_recovery_fix_f4,
    output logic predecode_ftq_info_valid_f4,
    output lth_block_info_t predecode_ftq_info_f4,
    output logic [DECODE_WIDTH-1:0] predecode_decode_valid_f4,
    output lth_fetch_inst_t [DECODE_WIDTH-1:0] predecode_decode_inst_f4,
    input logic decode_predecode_ready_f4
);

  lth_fetch_line_t line_f3;
  lth_fetch_pos_t line_first_f3;
  lth_fetch_pos_t squash_pos;
  logic squash_valid;
  logic cut_valid;
  logic line_patch_f3;
  lth_block_pred_t line_pred_f3;
  logic [BLOCK_OFFSET_W-1:0] line_patch_offset_f3;
  logic cut_pred_valid_f3;
  lth_block_pred_t cut_pred_f3;

  // f3 block state: where the next access of the block must begin, and the
  // first half of an instruction waiting for its second half
  logic block_valid_q;
  lth_ftq_ptr_t block_ptr_q;
  logic [BLOCK_OFFSET_W-1:0] block_next_offset_q;
  logic held_valid_q;
  logic held_at_end_q;
  logic [HALF_W-1:0] held_half_q;
  logic held_installed_q;
  logic [BLOCK_OFFSET_W:0] cut_keep_offset_f3;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic cut_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ready_q;

  logic line_fire_f3;
  logic line_squashed_f3;
  logic line_continue_f3;
  logic line_dropped_f3;
  logic line_take_f3;
  logic [BLOCK_OFFSET_W:0] keep_offset_f3;
  logic [BLOCK_SLOT_W-1:0] prior_count_f3;
  lth_predecode_entry_t bound_bare_entry_f3;
  lth_predecode_entry_t bound_entry_f3;
  logic [FRAME_HALFWORDS-1:0] line_kept_f3;
  logic [BLOCK_HALFWORDS-1:0] prior_cond_mask_f3;
  logic rewind_valid_q;
  lth_fetch_pos_t rewind_pos_q;
  lth_block_prior_t rewind_prior_q;
  logic rewind_match_f3;
  logic [1:0] prior_cond_count_f3;
  logic bound_hold_valid_f3;
  logic [HALF_W-1:0] bound_hold_half_f3;
  logic bound_hold_installed_f3;

  logic block_valid_next;
  lth_ftq_ptr_t block_ptr_next;
  logic [BLOCK_OFFSET_W-1:0] block_next_offset_next;
  logic held_valid_next;
  logic held_at_end_next;
  logic [HALF_W-1:0] held_half_next;
  logic held_installed_next;
  logic held_squashed;

  // Fetch buffer
  logic buffer_valid_f4;
  lth_predecode_entry_t buffer_entry_f4;
  lth_predecode_entry_t head_f4;
  logic [FRAME_HALFWORDS-1:0] head_squashed_f4;
  logic buffer_next_valid_f4;
  lth_ftq_ptr_t buffer_next_ptr_f4;
  logic buffer_next_cond_f4;
  logic buffer_room;

  // f4 block state
  logic [BLOCK_COUNT_W-1:0] count_q;
  logic done_q;
  logic [BLOCK_HALFWORDS-1:0] cond_mask_q;
  logic [1:0] cond_count_q;
  logic [BLOCK_COUNT_W-1:0] count_f4;
  logic [1:0] cond_count_f4;
  logic [1:0] select_cond_count_next_f4;
  logic done_f4;
  logic [BLOCK_HALFWORDS-1:0] cond_mask_f4;
  logic ended_valid_q;
  lth_ftq_ptr_t ended_ptr_q;
  logic [BLOCK_OFFSET_W-1:0] ended_offset_q;
  logic ended_head_f4;
  logic ended_squashed;

  logic output_load_f4;
  logic select_f4;
  logic [DECODE_WIDTH-1:0] select_valid_f4;
  lth_fetch_inst_t [DECODE_WIDTH-1:0] select_inst_f4;
  logic [BLOCK_HALFWORDS-1:0] select_cond_hits_f4;
  logic [BLOCK_COUNT_W-1:0] select_count_next_f4;
  logic [FRAME_HALFWORDS-1:0] select_remaining_f4;
  logic select_pop_f4;
  logic select_end_f4;
  logic select_end_fault_f4;
  lth_predecode_last_t select_last_f4;
  logic select_fix_valid_f4;
  lth_fetch_fix_t select_fix_f4;

  // Output registers
  logic [DECODE_WIDTH-1:0] out_valid_q;
  lth_fetch_inst_t [DECODE_WIDTH-1:0] out_inst_q;
  logic [DECODE_WIDTH-1:0] out_squashed;
  logic out_taken;
  logic fix_valid_q;
  lth_fetch_fix_t fix_q;
  logic last_valid_q;
  lth_predecode_last_t last_q;
  lth_predecode_last_t last_next;
  logic info_valid_q;
  lth_block_info_t info_q;
  lth_block_info_t info_next;

  assign line_first_f3 = '{
          ptr: icache_predecode_line_f2.ptr,
          offset: icache_predecode_line_f2.first_offset
      };
  assign squash_valid = recovery_predecode_squash_valid;
  assign squash_pos = recovery_predecode_squash.pos;
  assign cut_valid = squash_valid && recovery_predecode_cut_valid;

  // An access that a cut kept part of, in this cycle or earlier, still
  // carries the prediction from before the cut. It takes the corrected one,
  // so the last kept instruction ends the block.
  always_comb begin
    line_patch_f3 = cut_pred_valid_f3;
    line_pred_f3 = cut_pred_f3;
    line_patch_offset_f3 = cut_keep_offset_f3[BLOCK_OFFSET_W-1:0];
    if (cut_valid && (line_first_f3.ptr == squash_pos.ptr) &&
        (line_first_f3.offset < squash_pos.offset)) begin
      line_patch_f3 = 1'b1;
      line_pred_f3 = recovery_predecode_cut_pred;
      line_patch_offset_f3 = squash_pos.offset;
    end
  end

  always_comb begin
    line_f3 = icache_predecode_line_f2;
    if (line_patch_f3) begin
      line_f3.pred = line_pred_f3;
      if (line_pred_f3.end_offset > line_patch_offset_f3) begin
        line_f3.last_access = 1'b0;
      end else if (line_f3.last_offset >= line_pred_f3.end_offset) begin
        line_f3.last_access = 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // f3

  // Access classification
  assign line_fire_f3 = icache_predecode_valid_f2 && ready_q;
  assign line_squashed_f3 = squash_valid && pos_squashed(line_first_f3, squash_pos);
  assign line_continue_f3 = block_valid_q && (line_f3.ptr == block_ptr_q) &&
      (line_f3.first_offset == block_next_offset_q);

  // A block whose last access ends inside a 32-bit instruction always ends in
  // a correction or a fetch fault, and either one squashes every younger
  // block. Other accesses are dropped until the second half arrives or the
  // squash clears the held half.
  assign line_dropped_f3 = held_valid_q && held_at_end_q && !line_continue_f3;
  assign line_take_f3 = line_fire_f3 && !line_squashed_f3 && !line_dropped_f3;

  // Instructions at or past an earlier or current squash point are not kept.
  // The boundary logic only sees the earlier points. The buffer clears the
  // starts of a current squash as it takes the access, which keeps the late
  // squash out of the start chain.
  always_comb begin
    keep_offset_f3 = cut_keep_offset_f3;
    if (squash_valid && (line_f3.ptr == squash_pos.ptr) &&
        ({1'b0, squash_pos.offset} < keep_offset_f3)) begin
      keep_offset_f3 = {1'b0, squash_pos.offset};
    end
  end

  // A fetch that starts inside a block after a queue rewind takes the
  // instructions before the rewind point from the rewind record. Any other
  // fetch that starts inside a block assumes the most that fit, which never
  // lets a block pass eight instructions.
  assign rewind_match_f3 = rewind_valid_q && !line_continue_f3 &&
      (line_f3.ptr == rewind_pos_q.ptr) && (line_f3.first_offset == rewind_pos_q.offset);

  always_comb begin
    if (rewind_match_f3) begin
      prior_count_f3 = rewind_prior_q.count;
    end else if (line_f3.first_offset[BLOCK_OFFSET_W-1:1] >= (BLOCK_OFFSET_W - 1)'(BLOCK_MAX_INSTS - 1)) begin
      prior_count_f3 = BLOCK_SLOT_W'(BLOCK_MAX_INSTS - 1);
    end else begin
      prior_count_f3 = BLOCK_SLOT_W'(line_f3.first_offset[BLOCK_OFFSET_W-1:1]);
    end
  end

  // Conditional branches before the rewind point, at most two
  assign prior_cond_mask_f3 = rewind_match_f3 ? rewind_prior_q.cond_mask : '0;

  always_comb begin
    prior_cond_count_f3 = '0;
    for (int h = 0; h < BLOCK_HALFWORDS; h++) begin
      if (prior_cond_mask_f3[h] && (prior_cond_count_f3 != 2'(BLOCK_MAX_CONDS))) begin
        prior_cond_count_f3 = prior_cond_count_f3 + 2'd1;
      end
    end
  end

  // Rewind record, kept until its fetch arrives or a squash passes over it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewind_valid_q <= 1'b0;
    end else if (recovery_predecode_rewind_valid) begin
      rewind_valid_q <= 1'b1;
    end else if ((line_take_f3 && rewind_match_f3) || (squash_valid && pos_squashed(
            rewind_pos_q, squash_pos
        ))) begin
      rewind_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (recovery_predecode_rewind_valid) begin
      rewind_pos_q   <= recovery_predecode_rewind_pos;
      rewind_prior_q <= recovery_predecode_rewind_prior;
    end
  end

  lth_predecode_bound u_bound (
      .bound_line            (line_f3),
      .bound_continue        (line_continue_f3),
      .bound_held_valid      (held_valid_q),
      .bound_held_half       (held_half_q),
      .bound_held_installed  (held_installed_q),
      .bound_keep_offset     (cut_keep_offset_f3),
      .bound_restart         (!line_continue_f3),
      .bound_prior_count     (prior_count_f3),
      .bound_prior_cond_mask (prior_cond_mask_f3),
      .bound_prior_cond_count(prior_cond_count_f3),
      .bound_entry           (bound_bare_entry_f3),
      .bound_hold_valid      (bound_hold_valid_f3),
      .bound_hold_half       (bound_hold_half_f3),
      .bound_hold_installed  (bound_hold_installed_f3)
  );

  // First branch flag as a current squash leaves the access
  always_comb begin
    for (int p = 0; p < FRAME_HALFWORDS; p++) begin
      line_kept_f3[p] = ((BLOCK_OFFSET_W + 1)'(2 * p) < keep_offset_f3);
    end
    bound_entry_f3 = bound_bare_entry_f3;
    bound_entry_f3.first_cond = bound_bare_entry_f3.first_cond &&
        (|(bound_bare_entry_f3.start & line_kept_f3));
  end

  lth_predecode_cut u_cut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .recovery_cut_squash_valid(squash_valid),
      .recovery_cut_squash_pos  (squash_pos),
      .recovery_cut_skip        (uc_predecode_cut_skip),
      .recovery_cut_fetched     (recovery_predecode_cut_fetched),
      .recovery_cut_pred_valid  (cut_valid),
      .recovery_cut_pred        (recovery_predecode_cut_pred),
      .uc_cut_take_valid        (uc_predecode_take_valid),
      .uc_cut_take_ptr          (uc_predecode_take_ptr),
      .icache_cut_oldest_valid  (icache_predecode_oldest_valid),
      .icache_cut_oldest_ptr    (icache_predecode_oldest_ptr),
      .bound_cut_take_f3        (line_take_f3),
      .bound_cut_first_f3       (line_first_f3),
      .cut_bound_keep_offset_f3 (cut_keep_offset_f3),
      .cut_bound_pred_valid_f3  (cut_pred_valid_f3),
      .cut_bound_pred_f3        (cut_pred_f3),
      .cut_overflow             (cut_overflow)
  );

  // Block state after this access
  always_comb begin
    block_valid_next = block_valid_q;
    block_ptr_next = block_ptr_q;
    block_next_offset_next = block_next_offset_q;
    held_valid_next = held_valid_q;
    held_at_end_next = held_at_end_q;
    held_half_next = held_half_q;
    held_installed_next = held_installed_q;
    held_squashed = 1'b0;

    // An access that reaches a kept squash point is the last one of its block
    // from before the squash, so the next access of the block is a new fetch.
    // When an instruction runs across the point (an aliased end), that fetch
    // starts at the point and must join the held half, because the block
    // ends after that instruction.
    if (line_take_f3) begin
      block_valid_next = (keep_offset_f3 > {1'b0, line_f3.last_offset}) ||
          (bound_hold_valid_f3 && (keep_offset_f3 == {1'b0, line_f3.last_offset}));
      block_ptr_next = line_f3.ptr;
      block_next_offset_next = line_f3.last_offset;
      held_valid_next = bound_hold_valid_f3 && block_valid_next;
      held_at_end_next = bound_hold_valid_f3 && block_valid_next && line_f3.last_access;
      held_half_next = bound_hold_half_f3;
      held_installed_next = bound_hold_installed_f3;
    end

    // Squash. The held half survives only the squash at its own block's end
    // (an extension), and then the next access continues the block. A cut
    // there makes the access the block's last, so the held instruction now
    // ends the block and the extension will follow.
    if (squash_valid) begin
      held_squashed = pos_squashed(
          '{ptr: block_ptr_next, offset: block_next_offset_next - BLOCK_OFFSET_W'(2)}, squash_pos);
      if (held_squashed) begin
        held_valid_next  = 1'b0;
        held_at_end_next = 1'b0;
      end else if (cut_valid && held_valid_next && (block_ptr_next == squash_pos.ptr) &&
                   (squash_pos.offset == block_next_offset_next) &&
                   (recovery_predecode_cut_pred.end_offset <= squash_pos.offset)) begin
        held_at_end_next = 1'b1;
      end
      if (ftq_younger(
              block_ptr_next, squash_pos.ptr
          ) || ((block_ptr_next == squash_pos.ptr) &&
                (squash_pos.offset <= block_next_offset_next) && !held_valid_next)) begin
        block_valid_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_valid_q <= 1'b0;
      held_valid_q <= 1'b0;
      held_at_end_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      block_valid_q <= block_valid_next;
      held_valid_q <= held_valid_next;
      held_at_end_q <= held_at_end_next;
      ready_q <= buffer_room;
    end
  end

  always_ff @(posedge clk) begin
    if (line_take_f3) begin
      block_ptr_q <= block_ptr_next;
      block_next_offset_q <= block_next_offset_next;
      held_half_q <= held_half_next;
      held_installed_q <= held_installed_next;
    end
  end

  assign predecode_icache_ready_f2 = ready_q;

  //--------------------------------------------------------------------------
  // Fetch buffer

  lth_predecode_buffer u_buffer (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_buffer_squash_valid(squash_valid),
      .recovery_buffer_squash_pos  (squash_pos),
      .recovery_buffer_cut_valid   (cut_valid),
      .recovery_buffer_cut_pred    (recovery_predecode_cut_pred),
      .bound_buffer_push_f3        (line_take_f3),
      .bound_buffer_entry_f3       (bound_entry_f3),
      .select_buffer_pop_f4        (select_f4 && select_pop_f4),
      .select_buffer_update_f4     (select_f4 && !select_pop_f4),
      .select_buffer_remaining_f4  (select_remaining_f4),
      .buffer_select_valid_f4      (buffer_valid_f4),
      .buffer_select_entry_f4      (buffer_entry_f4),
      .buffer_select_next_valid_f4 (buffer_next_valid_f4),
      .buffer_select_next_ptr_f4   (buffer_next_ptr_f4),
      .buffer_select_next_cond_f4  (buffer_next_cond_f4),
      .buffer_bound_room           (buffer_room)
  );

  //--------------------------------------------------------------------------
  // f4

  // The head as the squash of this cycle leaves it, so f4 need not wait for
  // the buffer to take the squash. The squashed starts go to select as a
  // separate mask, which is applied after the lanes are picked, because the
  // squash arrives too late to pass through the lane ranks.
  always_comb begin
    head_f4 = buffer_entry_f4;
    head_squashed_f4 = '0;
    if (squash_valid && (buffer_entry_f4.ptr == squash_pos.ptr)) begin
      if (cut_valid) begin
        head_f4 =
            lth_predecode_patch(buffer_entry_f4, recovery_predecode_cut_pred, squash_pos.offset);
      end
      for (int p = 0; p < FRAME_HALFWORDS; p++) begin
        if ((BLOCK_OFFSET_W + 1)'(2 * p) >= {1'b0, squash_pos.offset}) begin
          head_squashed_f4[p] = 1'b1;
        end
      end
    end else if (squash_valid && ftq_younger(buffer_entry_f4.ptr, squash_pos.ptr)) begin
      head_squashed_f4 = '1;
    end
  end

  // A restarted fetch begins the block count with the instructions before it.
  // A block that ended in a correction or a fault stays ended for a restarted
  // fetch too, until a squash reaches its end, because the access made by an
  // override's growth can already wait in the buffer behind that end.
  assign ended_head_f4 = ended_valid_q && (buffer_entry_f4.ptr == ended_ptr_q);
  assign count_f4 = head_f4.restart ? BLOCK_COUNT_W'(head_f4.prior_count) : count_q;
  assign done_f4 = head_f4.restart ? ended_head_f4 : done_q;
  assign cond_mask_f4 = head_f4.restart ? head_f4.prior_cond_mask : cond_mask_q;
  assign cond_count_f4 = head_f4.restart ? head_f4.prior_cond_count : cond_count_q;

  // f4 stands still only while decode holds the output. Selecting in a
  // squash cycle keeps an override of the first blocks after a redirect from
  // costing the redirect a cycle.
  assign out_taken = decode_predecode_ready_f4 && (|out_valid_q);
  assign output_load_f4 = !(|out_valid_q) || decode_predecode_ready_f4;
  assign select_f4 = output_load_f4 && buffer_valid_f4;

  lth_predecode_select u_select (
      .buffer_select_valid_f4     (buffer_valid_f4),
      .buffer_select_entry_f4     (head_f4),
      .buffer_select_squashed_f4  (head_squashed_f4),
      .buffer_select_next_valid_f4(buffer_next_valid_f4),
      .buffer_select_next_ptr_f4  (buffer_next_ptr_f4),
      .buffer_select_next_cond_f4 (buffer_next_cond_f4),
      .select_count_f4            (count_f4),
      .select_cond_count_f4       (cond_count_f4),
      .select_done_f4             (done_f4),
      .select_lane_valid_f4       (select_valid_f4),
      .select_lane_inst_f4        (select_inst_f4),
      .select_cond_hits_f4        (select_cond_hits_f4),
      .select_count_next_f4       (select_count_next_f4),
      .select_cond_count_next_f4  (select_cond_count_next_f4),
      .select_remaining_f4        (select_remaining_f4),
      .select_pop_f4              (select_pop_f4),
      .select_end_f4              (select_end_f4),
      .select_end_fault_f4        (select_end_fault_f4),
      .select_last_f4             (select_last_f4),
      .select_fix_valid_f4        (select_fix_valid_f4),
      .select_fix_f4              (select_fix_f4)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      done_q <= 1'b1;
      cond_mask_q <= '0;
      cond_count_q <= '0;
    end else if (select_f4) begin
      count_q <= select_count_next_f4;
      cond_count_q <= select_cond_count_next_f4;
      done_q <= done_f4 || select_end_f4;
      cond_mask_q <= cond_mask_f4 | select_cond_hits_f4;
    end
  end

  // Ended block. The record is dropped when a squash reaches the block's end,
  // or once the head holds another block, since accesses arrive in order. The
  // squash of the correction, or of the fault's exception, comes before the
  // entry can be freed, so the pointer compare stays inside one FTQ lap.
  assign ended_squashed = squash_valid && pos_squashed(
      '{ptr: ended_ptr_q, offset: ended_offset_q}, squash_pos
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_valid_q <= 1'b0;
    end else if (select_f4 && select_end_f4) begin
      ended_valid_q <= select_fix_valid_f4 || select_end_fault_f4;
    end else if (ended_squashed || (buffer_valid_f4 && !ended_head_f4)) begin
      ended_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select_f4 && select_end_f4) begin
      ended_ptr_q <= head_f4.ptr;
      ended_offset_q <= select_last_f4.end_offset;
    end
  end

  // Output lanes
  always_comb begin
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      out_squashed[k] = squash_valid && pos_squashed(out_inst_q[k].pos, squash_pos);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else if (output_load_f4) begin
      out_valid_q <= select_f4 ? select_valid_f4 : '0;
    end else if (squash_valid) begin
      out_valid_q <= out_taken ? '0 : (out_valid_q & ~out_squashed);
    end
  end

  always_ff @(posedge clk) begin
    if (select_f4) begin
      out_inst_q <= select_inst_f4;
    end
  end

  assign predecode_decode_valid_f4 = out_valid_q;
  assign predecode_decode_inst_f4  = out_inst_q;

  // Correction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_q <= 1'b0;
    end else begin
      fix_valid_q <= select_f4 && select_fix_valid_f4;
    end
  end

  // The payload loads with every block end, so its enable does not wait for
  // the compare with the prediction
  always_ff @(posedge clk) begin
    if (select_f4) begin
      fix_q <= select_fix_f4;
    end
  end

  assign predecode_recovery_fix_valid_f4 = fix_valid_q;
  assign predecode_recovery_fix_f4 = fix_q;

  // Block summary: the target add of the last instruction takes the cycle
  // after f4
  always_comb begin
    info_next.ptr = last_q.ptr;
    info_next.end_offset = last_q.end_offset;
    info_next.cond_mask = last_q.cond_mask;
    info_next.last_br_type = last_q.br_type;
    info_next.last_br_offset = last_q.br_offset;
    if ((last_q.br_type == BR_COND) || (last_q.br_type == BR_JAL) || (last_q.br_type == BR_CALL)) begin
      info_next.last_br_target = last_q.start_va + VA_W'(last_q.br_offset) +
          VA_W'(signed'(lth_predecode_direct_distance(last_q.br_raw)));
    end else begin
      info_next.last_br_target = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      info_valid_q <= 1'b0;
    end else begin
      last_valid_q <= select_f4 && select_end_f4;
      info_valid_q <= last_valid_q && !(squash_valid && pos_squashed(
          '{ptr: last_q.ptr, offset: last_q.br_offset}, squash_pos
      ));
    end
  end

  always_comb begin
    last_next = select_last_f4;
    last_next.cond_mask = cond_mask_f4 | select_cond_hits_f4;
  end

  always_ff @(posedge clk) begin
    if (select_f4 && select_end_f4) begin
      last_q <= last_next;
    end
    if (last_valid_q) begin
      info_q <= info_next;
    end
  end

  assign predecode_ftq_info_valid_f4 = info_valid_q;
  assign predecode_ftq_info_f4 = info_q;

endmodule

// f4 instruction select. Up to four starts of the buffer head are picked in
// order by their rank among the starts still waiting, expanded, and checked
// against the fetch block rule. The first instruction that ends the block
// stops the lanes and, when the block ends somewhere else than predicted or
// a JAL is found, produces the correction for recovery. A 32-bit instruction
// cut by the end of the head stops the lanes too: it waits for the next
// access, or extends the block when the cut is the predicted end. A block
// ends just before its third conditional branch, so once two are in, an
// instruction is only let go when the one after it can be seen. A squash in
// the select cycle only removes a suffix of the starts, so we pick the lanes
// from the starts before the squash and drop the squashed lanes afterwards.
module lth_predecode_select
  import lth_pkg::*;
  import lth_predecode_pkg::*;
(
    input logic buffer_select_valid_f4,
    input lth_predecode_entry_t buffer_select_entry_f4,
    input logic [FRAME_HALFWORDS-1:0] buffer_select_squashed_f4,
    input logic buffer_select_next_valid_f4,
    input lth_ftq_ptr_t buffer_select_next_ptr_f4,
    input logic buffer_select_next_cond_f4,
    input logic [BLOCK_COUNT_W-1:0] select_count_f4,
    input logic [1:0] select_cond_count_f4,
    input logic select_done_f4,
    output logic [DECODE_WIDTH-1:0] select_lane_valid_f4,
    output lth_fetch_inst_t [DECODE_WIDTH-1:0] select_lane_inst_f4,
    output logic [BLOCK_HALFWORDS-1:0] select_cond_hits_f4,
    output logic [BLOCK_COUNT_W-1:0] select_count_next_f4,
    output logic [1:0] select_cond_count_next_f4,
    output logic [FRAME_HALFWORDS-1:0] select_remaining_f4,
    output logic select_pop_f4,
    output logic select_end_f4,
    output logic select_end_fault_f4,
    output lth_predecode_last_t select_last_f4,
    output logic select_fix_valid_f4,
    output lth_fetch_fix_t select_fix_f4
);

  localparam int unsigned LANES = DECODE_WIDTH;
  localparam logic [BLOCK_OFFSET_W-1:0] WINDOW_END = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);
  localparam logic [BLOCK_COUNT_W-1:0] LAST_SLOT = BLOCK_COUNT_W'(BLOCK_MAX_INSTS - 1);

  // The restart fields of the head are used by the block state, not here
  /* verilator lint_off UNUSEDSIGNAL */
  lth_predecode_entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FRAME_HALFWORDS-1:0] waiting;
  logic [FRAME_HALFWORDS-1:0] squashed;
  logic [FRAME_HALFWORDS-1:0][RANK_W-1:0] rank;
  logic [LANES-1:0][FRAME_HALFWORDS-1:0] lane_hot;

  // Lane fields taken through the one-hot selects
  logic [LANES-1:0] lane_picked;
  logic [LANES-1:0] lane_exists;
  logic [LANES-1:0][FRAME_POS_W-1:0] lane_pos;
  logic [LANES-1:0][HALF_W-1:0] lane_low;
  logic [LANES-1:0][HALF_W-1:0] lane_high;
  logic [LANES-1:0] lane_wide;
  logic [LANES-1:0] lane_complete;
  lth_exc_e [LANES-1:0] lane_fetch_exc;
  logic [LANES-1:0] lane_second_half;
  logic [LANES-1:0] lane_installed;
  logic [LANES-1:0] lane_jump;
  logic [LANES-1:0] lane_cond;

  logic [LANES-1:0][BLOCK_OFFSET_W-1:0] lane_offset;
  logic [LANES-1:0][BLOCK_OFFSET_W-1:0] lane_end;
  logic [LANES-1:0][INST_W-1:0] lane_raw;
  logic [LANES-1:0][INST_W-1:0] lane_expanded;
  logic [LANES-1:0] lane_rvc_illegal;
  logic [LANES-1:0] lane_fault;
  logic [LANES-1:0] lane_last;
  logic [LANES-1:0] lane_open;
  logic [LANES-1:0][1:0] lane_conds;
  logic [LANES-1:0] lane_next_known;
  logic [LANES-1:0] lane_next_cond;
  logic [LANES-1:0] lane_before_third;
  logic [LANES-1:0] lane_wait;
  logic [FRAME_HALFWORDS-1:0] beyond;
  logic [FRAME_HALFWORDS-1:0] beyond_first;
  logic beyond_picked;
  logic beyond_exists;
  logic beyond_cond;
  logic [LANES-1:0] lane_blocked;
  logic [LANES-1:0] lane_deliver;
  logic [LANES-1:0] lane_ends;
  lth_br_type_e [LANES-1:0] lane_br_type;

  logic open_reached;
  logic remaining_empty;
  logic [FRAME_HALFWORDS-1:0] consumed;

  // End lane
  logic end_fault;
  logic end_jump;
  logic [BLOCK_OFFSET_W-1:0] end_offset;
  logic [BLOCK_OFFSET_W-1:0] end_at;
  logic [INST_W-1:0] end_raw;
  lth_br_type_e end_br_type;
  logic [VA_W-1:0] jump_target;
  logic jump_target_differs;
  logic [VA_W-LINE_OFFSET_W-1:0] start_line_next;
  logic [LINE_OFFSET_W:0] end_low;
  logic [VA_W-1:0] end_fall_through;
  logic [VA_W-1:0] extend_fall_through;
  logic end_keeps_taken;
  lth_block_pred_t end_pred;
  logic end_differs;
  logic extend;

  assign entry = buffer_select_entry_f4;
  assign waiting = (buffer_select_valid_f4 && !select_done_f4) ? entry.start : '0;
  assign squashed = buffer_select_squashed_f4;

  // Rank of every waiting start: waiting starts below it, saturated at LANES,
  // summed with a log-depth prefix
  always_comb begin
    logic [FRAME_HALFWORDS-1:0][RANK_W-1:0] level;
    logic [RANK_W:0] sum;
    for (int p = 0; p < FRAME_HALFWORDS; p++) begin
      level[p] = (p == 0) ? '0 : RANK_W'(waiting[(p+FRAME_HALFWORDS-1)%FRAME_HALFWORDS]);
    end
    for (int d = 1; d < FRAME_HALFWORDS; d = d * 2) begin
      for (int p = FRAME_HALFWORDS - 1; p >= d; p--) begin
        sum = {1'b0, level[p]} + {1'b0, level[p-d]};
        level[p] = (sum > (RANK_W + 1)'(LANES)) ? RANK_W'(LANES) : sum[RANK_W-1:0];
      end
    end
    rank = level;
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      for (int p = 0; p < FRAME_HALFWORDS; p++) begin
        lane_hot[k][p] = waiting[p] && (rank[p] == RANK_W'(k));
      end
    end
  end

  // One-hot selects
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_picked[k] = |lane_hot[k];
      lane_exists[k] = |(lane_hot[k] & ~squashed);
      lane_pos[k] = '0;
      lane_low[k] = '0;
      lane_high[k] = '0;
      lane_wide[k] = 1'b0;
      lane_complete[k] = 1'b0;
      lane_fetch_exc[k] = EXC_NONE;
      lane_second_half[k] = 1'b0;
      lane_installed[k] = 1'b0;
      lane_jump[k] = 1'b0;
      lane_cond[k] = 1'b0;
      for (int p = 0; p < FRAME_HALFWORDS; p++) begin
        if (lane_hot[k][p]) begin
          lane_pos[k] |= FRAME_POS_W'(p);
          lane_low[k] |= entry.half[p];
          lane_high[k] |= (p + 1 < FRAME_HALFWORDS) ? entry.half[(p+1)%FRAME_HALFWORDS] : '0;
          lane_wide[k] |= entry.wide[p];
          lane_complete[k] |= entry.complete[p];
          lane_fetch_exc[k] = lth_exc_e'(lane_fetch_exc[k] | entry.exc[p]);
          lane_second_half[k] |= entry.second_half[p];
          lane_installed[k] |= entry.installed[p];
          lane_jump[k] |= entry.jump[p];
          lane_cond[k] |= entry.cond[p];
        end
      end
    end
  end

  for (genvar k = 0; k < LANES; k++) begin : g_expand
    lth_rvc_expand u_rvc_expand (
        .rvc_expand_half   (lane_low[k]),
        .rvc_expand_inst   (lane_expanded[k]),
        .rvc_expand_illegal(lane_rvc_illegal[k])
    );
  end

  // The waiting start after the fourth lane
  always_comb begin
    beyond = waiting;
    for (int k = 0; k < LANES; k++) begin
      beyond &= ~lane_hot[k];
    end
  end

  assign beyond_first  = beyond & (~beyond + FRAME_HALFWORDS'(1));
  assign beyond_picked = |beyond;
  assign beyond_exists = |(beyond_first & ~squashed);
  assign beyond_cond   = |(beyond_first & entry.cond);

  // Conditional branches of the block up to each lane, and the kind of the
  // instruction after it: the next lane, the start after the lanes, or the
  // first start of the block's next access. These take the lanes as picked.
  // A squashed lane lies in the same access right behind the lane before
  // it, so it gives the same answer as the access's branch flags, and the
  // squash itself is left to the delivery chain.
  always_comb begin
    logic [1:0] conds;
    conds = select_cond_count_f4;
    for (int k = 0; k < LANES; k++) begin
      if (lane_picked[k] && lane_cond[k] && (conds != 2'(BLOCK_MAX_CONDS))) begin
        conds = conds + 2'd1;
      end
      lane_conds[k] = conds;
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      if ((k + 1 < LANES) && lane_picked[(k+1)%LANES]) begin
        lane_next_known[k] = 1'b1;
        lane_next_cond[k]  = lane_cond[(k+1)%LANES];
      end else if ((k + 1 == LANES) && beyond_picked) begin
        lane_next_known[k] = 1'b1;
        lane_next_cond[k]  = beyond_cond;
      end else if (lane_end[k] < entry.last_offset) begin
        lane_next_known[k] = 1'b1;
        lane_next_cond[k]  = entry.cond[lane_end[k][BLOCK_OFFSET_W-1:1]];
      end else if (entry.last_access) begin
        lane_next_known[k] = 1'b1;
        lane_next_cond[k]  = 1'b0;
      end else begin
        lane_next_known[k] = buffer_select_next_valid_f4;
        lane_next_cond[k]  = buffer_select_next_cond_f4 && (buffer_select_next_ptr_f4 == entry.ptr);
      end
      lane_before_third[k] = (lane_conds[k] == 2'(BLOCK_MAX_CONDS)) && lane_next_known[k] &&
          lane_next_cond[k];
    end
  end

  // Lane shape
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_offset[k] = BLOCK_OFFSET_W'({lane_pos[k], 1'b0});
      lane_end[k] = lane_offset[k] + (lane_wide[k] ? BLOCK_OFFSET_W'(4) : BLOCK_OFFSET_W'(2));
      lane_fault[k] = (lane_fetch_exc[k] != EXC_NONE);
      lane_raw[k] = lane_wide[k] ? {lane_high[k], lane_low[k]} : {{HALF_W{1'b0}}, lane_low[k]};
      lane_open[k] = lane_exists[k] && !lane_complete[k];
    end
  end

  // Block rule per lane. A predicted end inside an instruction, which only
  // an aliased BTB entry gives, ends the block after that instruction.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic ends;
      ends = lane_fault[k] || lane_jump[k] ||
          ((select_count_f4 + BLOCK_COUNT_W'(k)) == LAST_SLOT) ||
          (lane_end[k] >= WINDOW_END) || (lane_end[k] >= entry.pred.end_offset);
      lane_last[k] = lane_exists[k] && lane_complete[k] && (ends || lane_before_third[k]);
      lane_wait[k] = !ends && (lane_conds[k] == 2'(BLOCK_MAX_CONDS)) && !lane_next_known[k];
      lane_br_type[k] = lth_predecode_br_type(lane_raw[k]);
    end
  end

  always_comb begin
    logic stop;
    stop = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      lane_blocked[k] = stop;
      lane_deliver[k] = lane_exists[k] && lane_complete[k] && !stop && !lane_wait[k];
      stop = stop || !lane_exists[k] || !lane_complete[k] || lane_last[k] || lane_wait[k];
    end
  end

  assign lane_ends = lane_deliver & lane_last;
  assign open_reached = |(lane_open & ~lane_blocked);

  // Lanes to decode
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      select_lane_valid_f4[k] = lane_deliver[k];
      select_lane_inst_f4[k].pos.ptr = entry.ptr;
      select_lane_inst_f4[k].pos.offset = lane_offset[k];
      select_lane_inst_f4[k].rvc = !lane_wide[k];
      select_lane_inst_f4[k].end_of_block = lane_last[k];
      select_lane_inst_f4[k].exc_second_half = lane_second_half[k];
      select_lane_inst_f4[k].installed = lane_installed[k];
      if (lane_fault[k]) begin
        select_lane_inst_f4[k].raw = '0;
        select_lane_inst_f4[k].expanded = '0;
        select_lane_inst_f4[k].exc = lane_fetch_exc[k];
      end else if (lane_wide[k]) begin
        select_lane_inst_f4[k].raw = lane_raw[k];
        select_lane_inst_f4[k].expanded = lane_raw[k];
        select_lane_inst_f4[k].exc = EXC_NONE;
      end else begin
        select_lane_inst_f4[k].raw = lane_raw[k];
        select_lane_inst_f4[k].expanded = lane_expanded[k];
        select_lane_inst_f4[k].exc = lane_rvc_illegal[k] ? EXC_ILLEGAL : EXC_NONE;
      end
    end
  end

  // Head bookkeeping
  always_comb begin
    consumed = '0;
    select_cond_hits_f4 = '0;
    select_count_next_f4 = select_count_f4;
    select_cond_count_next_f4 = select_cond_count_f4;
    for (int k = 0; k < LANES; k++) begin
      if (lane_deliver[k]) begin
        consumed |= lane_hot[k];
        select_cond_count_next_f4 = lane_conds[k];
        select_cond_hits_f4 |= (lane_cond[k] && !lane_fault[k]) ?
            lane_hot[k][BLOCK_HALFWORDS-1:0] : '0;
        select_count_next_f4 = select_count_next_f4 + BLOCK_COUNT_W'(1);
      end
    end
  end

  // Nothing remains once every lane that exists is delivered and no start
  // waits behind them, which is quicker to tell than the remaining mask
  assign select_remaining_f4 = waiting & ~squashed & ~consumed;
  assign remaining_empty = !beyond_exists && ((lane_deliver | ~lane_exists) == '1);
  assign select_end_f4 = |lane_ends;
  assign select_pop_f4 = buffer_select_valid_f4 &&
      (select_done_f4 || select_end_f4 || open_reached || remaining_empty);

  // End lane fields
  always_comb begin
    end_fault = 1'b0;
    end_jump = 1'b0;
    end_offset = '0;
    end_at = '0;
    end_raw = '0;
    end_br_type = BR_NONE;
    for (int k = 0; k < LANES; k++) begin
      if (lane_ends[k]) begin
        end_fault = lane_fault[k];
        end_jump = lane_jump[k];
        end_offset = lane_offset[k];
        end_at = lane_end[k];
        end_raw = lane_raw[k];
        end_br_type = lane_fault[k] ? BR_NONE : lane_br_type[k];
      end
    end
  end

  // Corrected prediction. A taken prediction that ends on a branch or an
  // indirect jump is left for the back end to resolve. The target and the
  // adds that depend only on the head are done beside the lane select, so
  // that only small muxes and compares follow the end lane.
  assign jump_target = entry.start_va + VA_W'(signed'(entry.jump_distance));
  assign jump_target_differs = (jump_target != entry.pred.next_va);
  assign start_line_next = entry.start_va[VA_W-1:LINE_OFFSET_W] + 1'b1;
  assign end_low = {1'b0, entry.start_va[LINE_OFFSET_W-1:0]} + {1'b0, end_at};
  assign end_fall_through = {
    end_low[LINE_OFFSET_W] ? start_line_next : entry.start_va[VA_W-1:LINE_OFFSET_W],
    end_low[LINE_OFFSET_W-1:0]
  };
  assign extend_fall_through = entry.start_va + VA_W'(entry.pred.end_offset) + VA_W'(2);
  assign end_keeps_taken = entry.pred.taken && (end_at == entry.pred.end_offset) &&
      ((end_br_type == BR_COND) || (end_br_type == BR_JALR) ||
       (end_br_type == BR_CALL_IND) || (end_br_type == BR_RET));

  always_comb begin
    end_pred.end_offset = end_at;
    end_pred.br_type = end_br_type;
    if (end_jump) begin
      end_pred.taken   = 1'b1;
      end_pred.next_va = jump_target;
    end else if (end_keeps_taken) begin
      end_pred.taken   = 1'b1;
      end_pred.next_va = entry.pred.next_va;
    end else begin
      end_pred.taken   = 1'b0;
      end_pred.next_va = end_fall_through;
    end
  end

  assign end_differs = (end_at != entry.pred.end_offset) || (end_pred.taken != entry.pred.taken) ||
      (end_jump && jump_target_differs);
  assign extend = open_reached && entry.last_access;

  always_comb begin
    select_fix_f4.ptr = entry.ptr;
    select_fix_f4.old_end_offset = entry.pred.end_offset;
    select_fix_f4.extend = extend;
    if (extend) begin
      select_fix_f4.pred.end_offset = entry.pred.end_offset + BLOCK_OFFSET_W'(2);
      select_fix_f4.pred.taken = 1'b0;
      select_fix_f4.pred.br_type = BR_NONE;
      select_fix_f4.pred.next_va = extend_fall_through;
    end else begin
      select_fix_f4.pred = end_pred;
    end
  end

  assign select_fix_valid_f4 = extend || (select_end_f4 && !end_fault && end_differs);
  assign select_end_fault_f4 = end_fault;

  // Block summary for the FTQ, finished one cycle later
  always_comb begin
    select_last_f4.ptr = entry.ptr;
    select_last_f4.start_va = entry.start_va;
    select_last_f4.end_offset = end_at;
    select_last_f4.cond_mask = select_cond_hits_f4;
    select_last_f4.br_type = end_br_type;
    select_last_f4.br_offset = end_offset;
    select_last_f4.br_raw = end_raw;
  end

endmodule

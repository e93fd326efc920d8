// u2 block forming: mask a hit line to its block end and check the block
// against its prediction from the line's predecode bits
module lth_uop_cache_deliver
  import lth_pkg::*;
  import lth_uop_cache_pkg::*;
  import lth_predecode_pkg::*;
(
    input lth_uc_slot_t [UC_SLOTS-1:0] row,
    input lth_ftq_ptr_t ptr,
    input logic [VA_W-1:0] start_va,
    // The predicted branch type plays no part in the check
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_block_pred_t pred,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic guess,
    input logic [BLOCK_OFFSET_W-1:0] covered_end,
    input logic cut_valid,
    input logic [BLOCK_OFFSET_W-1:0] cut_offset,

    output logic [UC_SLOTS-1:0] lane_valid,
    output lth_uq_entry_t [UC_SLOTS-1:0] lane_entry,
    output logic refuse,
    output logic fix_valid,
    output logic fix_yield,
    output lth_fetch_fix_t fix,
    output lth_block_info_t info
);

  logic [BLOCK_OFFSET_W-1:0] end_offset;
  logic [UC_SLOTS-1:0] deliver;
  logic [UC_SLOTS-1:0] is_last;
  logic any_delivered;
  // Only the last slot's position, bits and predecode type are checked
  /* verilator lint_off UNUSEDSIGNAL */
  lth_uc_slot_t last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BLOCK_OFFSET_W-1:0] last_end;
  logic [20:0] distance;
  logic [VA_W-1:0] jump_target;
  logic [VA_W-1:0] fall_through;
  logic jump;
  logic keeps_taken;
  lth_block_pred_t corrected;
  logic differs;
  logic [BLOCK_HALFWORDS-1:0] cond_mask;

  assign end_offset = guess ? covered_end : pred.end_offset;

  // Valid slots are packed and in order, so the delivered ones are a prefix
  always_comb begin
    for (int k = 0; k < UC_SLOTS; k++) begin
      deliver[k] = row[k].valid && (row[k].offset < end_offset);
    end
    for (int k = 0; k < UC_SLOTS; k++) begin
      is_last[k] = deliver[k] && ((k == UC_SLOTS - 1) || !deliver[(k+1)%UC_SLOTS]);
    end
  end

  assign any_delivered = deliver[0];

  always_comb begin
    last = row[0];
    for (int k = 0; k < UC_SLOTS; k++) begin
      if (is_last[k]) begin
        last = row[k];
      end
    end
  end

  assign last_end = last.offset + (last.rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
  assign refuse = !any_delivered || (last_end != end_offset);

  // Corrected prediction, as predecode forms it
  assign distance = lth_predecode_direct_distance(last.raw);
  assign jump_target = start_va + VA_W'(last.offset) + VA_W'(signed'(distance));
  assign fall_through = start_va + VA_W'(end_offset);
  assign jump = (last.br_type == BR_JAL) || (last.br_type == BR_CALL);
  assign keeps_taken = pred.taken && (end_offset == pred.end_offset) &&
      ((last.br_type == BR_COND) || (last.br_type == BR_JALR) ||
       (last.br_type == BR_CALL_IND) || (last.br_type == BR_RET));

  always_comb begin
    corrected.end_offset = end_offset;
    corrected.br_type = last.br_type;
    if (jump) begin
      corrected.taken   = 1'b1;
      corrected.next_va = jump_target;
    end else if (keeps_taken) begin
      corrected.taken   = 1'b1;
      corrected.next_va = pred.next_va;
    end else begin
      corrected.taken   = 1'b0;
      corrected.next_va = fall_through;
    end
  end

  assign differs = (end_offset != pred.end_offset) || (corrected.taken != pred.taken) ||
      (jump && (jump_target != pred.next_va));
  assign fix_valid = differs;

  // A guess knows the end but not the direction of a branch or indirect jump
  // that ends it, so an override at the same point takes precedence
  assign fix_yield = guess && !jump && (last.br_type != BR_NONE);

  always_comb begin
    fix.ptr = ptr;
    fix.old_end_offset = pred.end_offset;
    fix.pred = corrected;
    fix.extend = 1'b0;
  end

  // Block facts for the FTQ
  always_comb begin
    cond_mask = '0;
    for (int k = 0; k < UC_SLOTS; k++) begin
      if (deliver[k] && (row[k].br_type == BR_COND)) begin
        cond_mask[row[k].offset[BLOCK_OFFSET_W-2:1]] = 1'b1;
      end
    end
  end

  always_comb begin
    info.ptr = ptr;
    info.end_offset = end_offset;
    info.cond_mask = cond_mask;
    info.last_br_type = last.br_type;
    info.last_br_offset = last.offset;
    info.last_br_target = ((last.br_type == BR_COND) || jump) ? jump_target : '0;
  end

  // Queue lanes
  always_comb begin
    for (int k = 0; k < UC_SLOTS; k++) begin
      lane_valid[k] = deliver[k] && !(cut_valid && (row[k].offset >= cut_offset));
      lane_entry[k].pos.ptr = ptr;
      lane_entry[k].pos.offset = row[k].offset;
      lane_entry[k].rvc = row[k].rvc;
      lane_entry[k].raw = row[k].raw;
      lane_entry[k].end_of_block = is_last[k];
      lane_entry[k].dec = row[k].dec;
      lane_entry[k].exc = row[k].exc;
      lane_entry[k].exc_second_half = 1'b0;
    end
  end

endmodule

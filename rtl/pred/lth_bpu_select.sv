// Block prediction from one BTB entry: the first taken slot decides the end
// and the target, and the conditional slots up to it give the history bits
module lth_bpu_select
  import lth_pkg::*;
  import lth_bpu_pkg::*;
(
    input lth_btb_entry_t select_entry,
    input logic [BTB_SLOTS-1:0] select_tage_taken,
    input logic select_ittage_hit,
    input logic [VA_W-1:0] select_ittage_target,
    input logic select_return_valid,
    input logic [VA_W-1:0] select_return_addr,
    input logic [VA_W-1:0] select_start,
    input logic [VA_W-1:LINE_OFFSET_W] select_start_hi_next,
    output lth_block_pred_t select_pred,
    output lth_hist_push_t select_push,
    output lth_rstack_op_t select_op
);

  // Slot 0 is always a conditional branch, so its type is not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  lth_btb_slot_t first;
  /* verilator lint_on UNUSEDSIGNAL */
  lth_btb_slot_t second;
  logic first_cond;
  logic second_cond;
  logic first_taken;
  logic second_taken;
  logic [BLOCK_OFFSET_W-1:0] first_end;
  logic [BLOCK_OFFSET_W-1:0] second_end;
  logic [VA_W-1:0] second_target;
  logic second_indirect;
  logic [BLOCK_OFFSET_W-1:0] end_offset;
  logic [VA_W-1:0] end_va;

  assign first = select_entry.slot[0];
  assign second = select_entry.slot[1];

  // Slot 0 holds only conditional branches, and other transfers are taken
  assign first_cond = first.valid;
  assign second_cond = second.valid && (second.br_type == BR_COND);
  assign first_taken = first_cond && select_tage_taken[0];
  assign second_taken = second.valid && (!second_cond || select_tage_taken[1]);

  assign first_end = first.offset + (first.rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
  assign second_end = second.offset + (second.rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));

  // Target of slot 1
  assign second_indirect = (second.br_type == BR_JALR) || (second.br_type == BR_CALL_IND);

  always_comb begin
    second_target = second.target;
    if ((second.br_type == BR_RET) && select_return_valid) begin
      second_target = select_return_addr;
    end else if (second_indirect && select_ittage_hit) begin
      second_target = select_ittage_target;
    end
  end

  // End of the block and the address after it
  always_comb begin
    if (first_taken) begin
      end_offset = first_end;
    end else if (second_taken) begin
      end_offset = second_end;
    end else begin
      end_offset = select_entry.end_offset;
    end
  end

  assign end_va = start_plus(select_start, select_start_hi_next, end_offset);

  always_comb begin
    select_pred.end_offset = end_offset;
    select_pred.taken = first_taken || second_taken;
    select_pred.br_type = BR_NONE;
    select_pred.next_va = end_va;
    if (first_taken) begin
      select_pred.br_type = BR_COND;
      select_pred.next_va = first.target;
    end else if (second_taken) begin
      select_pred.br_type = second.br_type;
      select_pred.next_va = second_target;
    end
  end

  // History bits, oldest first
  always_comb begin
    select_push = '0;
    if (first_cond) begin
      select_push.count = 2'd1;
      select_push.taken[0] = first_taken;
      if (second_cond && !first_taken) begin
        select_push.count = 2'd2;
        select_push.taken[1] = second_taken;
      end
    end else if (second_cond) begin
      select_push.count = 2'd1;
      select_push.taken[0] = second_taken;
    end
  end

  // Return-stack operation of a taken call or return
  always_comb begin
    select_op.push = 1'b0;
    select_op.pop = 1'b0;
    select_op.push_addr = end_va;
    if (!first_taken && second_taken) begin
      select_op.push = (second.br_type == BR_CALL) || (second.br_type == BR_CALL_IND);
      select_op.pop  = second.br_type == BR_RET;
    end
  end

endmodule

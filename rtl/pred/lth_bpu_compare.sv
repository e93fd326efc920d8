// Whether the prediction that lth_bpu_select forms from a BTB entry differs
// from a given one. We compare every candidate next address on its own and
// let the taken slot pick the result, so the answer does not wait for the
// target mux and the fall-through adder.
module lth_bpu_compare
  import lth_pkg::*;
  import lth_bpu_pkg::*;
(
    input lth_btb_entry_t compare_entry,
    input logic [BTB_SLOTS-1:0] compare_tage_taken,
    input logic compare_ittage_hit,
    input logic [VA_W-1:0] compare_ittage_target,
    input logic compare_return_valid,
    input logic [VA_W-1:0] compare_return_addr,
    input logic [VA_W-1:0] compare_start,
    input logic [VA_W-1:LINE_OFFSET_W] compare_start_hi_next,
    input lth_block_pred_t compare_pred,
    output logic compare_differ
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
  logic second_indirect;
  logic second_target_differ;
  logic [LINE_OFFSET_W:0] fall_low;
  logic fall_differ;

  assign first = compare_entry.slot[0];
  assign second = compare_entry.slot[1];

  // Taken slot, as the select finds it
  assign first_cond = first.valid;
  assign second_cond = second.valid && (second.br_type == BR_COND);
  assign first_taken = first_cond && compare_tage_taken[0];
  assign second_taken = second.valid && (!second_cond || compare_tage_taken[1]);

  assign first_end = first.offset + (first.rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
  assign second_end = second.offset + (second.rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));

  // Target of slot 1
  assign second_indirect = (second.br_type == BR_JALR) || (second.br_type == BR_CALL_IND);

  always_comb begin
    second_target_differ = second.target != compare_pred.next_va;
    if ((second.br_type == BR_RET) && compare_return_valid) begin
      second_target_differ = compare_return_addr != compare_pred.next_va;
    end else if (second_indirect && compare_ittage_hit) begin
      second_target_differ = compare_ittage_target != compare_pred.next_va;
    end
  end

  // Fall-through address, the low bits from the adder and the upper part
  // compared for both carries
  assign fall_low = {1'b0, compare_start[LINE_OFFSET_W-1:0]} +
      (LINE_OFFSET_W + 1)'(compare_entry.end_offset);
  assign fall_differ = (fall_low[LINE_OFFSET_W-1:0] != compare_pred.next_va[LINE_OFFSET_W-1:0]) ||
      (fall_low[LINE_OFFSET_W] ?
       (compare_start_hi_next != compare_pred.next_va[VA_W-1:LINE_OFFSET_W]) :
       (compare_start[VA_W-1:LINE_OFFSET_W] != compare_pred.next_va[VA_W-1:LINE_OFFSET_W]));

  always_comb begin
    if (first_taken) begin
      compare_differ = (first_end != compare_pred.end_offset) || !compare_pred.taken ||
          (compare_pred.br_type != BR_COND) || (first.target != compare_pred.next_va);
    end else if (second_taken) begin
      compare_differ = (second_end != compare_pred.end_offset) || !compare_pred.taken ||
          (compare_pred.br_type != second.br_type) || second_target_differ;
    end else begin
      compare_differ = (compare_entry.end_offset != compare_pred.end_offset) ||
          compare_pred.taken || (compare_pred.br_type != BR_NONE) || fall_differ;
    end
  end

endmodule

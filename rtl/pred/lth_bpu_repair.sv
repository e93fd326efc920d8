// History bits and return-stack operation of a block cut by a redirect
module lth_bpu_repair
  import lth_pkg::*;
  import lth_bpu_pkg::*;
(
    input lth_bpu_repair_note_t repair_note,
    input logic [BLOCK_OFFSET_W-1:0] repair_cut_offset,
    input logic repair_pred_valid,
    // The target plays no part in the history or the return stack
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_block_pred_t repair_pred,
    /* verilator lint_on UNUSEDSIGNAL */
    output lth_hist_push_t repair_push,
    output lth_rstack_op_t repair_op
);

  logic [BLOCK_OFFSET_W-1:0] block_end;
  logic own_cond;
  logic [BTB_SLOTS-1:0] counted;
  logic [BTB_SLOTS-1:0] own;
  logic [VA_W-1:0] start;

  // End of the cut block
  assign block_end = repair_pred_valid ? repair_pred.end_offset : repair_cut_offset;
  assign own_cond  = repair_pred_valid && (repair_pred.br_type == BR_COND);

  // Conditional slots the block ran through or ended at
  always_comb begin
    for (int s = 0; s < BTB_SLOTS; s++) begin
      counted[s] = repair_note.slot[s].valid &&
          ((s == 0) || (repair_note.slot[s].br_type == BR_COND)) &&
          (slot_end(repair_note.slot[s]) <= block_end);
      own[s] = counted[s] && own_cond && (slot_end(repair_note.slot[s]) == block_end);
    end
  end

  // History bits, oldest first. A conditional branch the BTB did not know
  // comes last.
  always_comb begin
    logic [1:0] count;
    count = '0;
    repair_push = '0;
    for (int s = 0; s < BTB_SLOTS; s++) begin
      if (counted[s]) begin
        repair_push.taken[count[0]] = own[s] && repair_pred.taken;
        count = count + 2'd1;
      end
    end
    if (own_cond && !(|own) && (count < 2'd2)) begin
      repair_push.taken[count[0]] = repair_pred.taken;
      count = count + 2'd1;
    end
    repair_push.count = count;
  end

  // Return stack
  assign start = {repair_note.start, 1'b0};

  always_comb begin
    repair_op.push = 1'b0;
    repair_op.pop = 1'b0;
    repair_op.push_addr = start + VA_W'(block_end);
    if (repair_pred_valid && repair_pred.taken) begin
      repair_op.push = (repair_pred.br_type == BR_CALL) || (repair_pred.br_type == BR_CALL_IND);
      repair_op.pop  = repair_pred.br_type == BR_RET;
    end
  end

endmodule

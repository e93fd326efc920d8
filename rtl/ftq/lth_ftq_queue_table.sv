// FTQ address table read by the micro-op queue's output lanes
module lth_ftq_queue_table
  import lth_pkg::*;
  import lth_ftq_pkg::*;
#(
    parameter  int unsigned DEPTH = FTQ_DEPTH,
    parameter  int unsigned PORTS = RENAME_WIDTH,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic [FTQ_IDX_W-1:0] uq_ftq_addr_idx_q[PORTS],
    output lth_ftq_addr_t ftq_uq_addr_q[PORTS],

    // Address words
    input logic [VA_W-1:0] start_q[DEPTH],
    input lth_block_pred_t pred_q[DEPTH],
    input lth_exc_e exc_q[DEPTH],
    input logic [DEPTH-1:0] start_parity_q,
    input logic [DEPTH-1:0] pred_parity_q,

    // Prediction a cut writes in this cycle, whose branch type the table
    // does not carry
    input logic cut_pred_valid,
    input logic [IDX_W-1:0] cut_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_block_pred_t cut_pred,
    /* verilator lint_on UNUSEDSIGNAL */

    // Held window, for the error reports
    input logic [IDX_W-1:0] release_idx,
    input logic [  IDX_W:0] tail_age,

    output logic [PORTS-1:0] queue_read_fail,
    output lth_ftq_group_e queue_read_group[PORTS],
    output logic [IDX_W-1:0] queue_read_idx[PORTS],
    output logic [PORTS-1:0] queue_read_held
);

  // The queue forms PCs a cycle before rename sees them, so a cut passes its
  // new prediction on in its own cycle. A prediction being replaced by the
  // cut is not checked.
  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      logic [IDX_W-1:0] idx;
      logic start_fail;
      logic pred_fail;
      idx = uq_ftq_addr_idx_q[k][IDX_W-1:0];
      start_fail = start_parity_q[idx] != ftq_start_parity(start_q[idx], exc_q[idx]);
      pred_fail = pred_parity_q[idx] != ftq_pred_parity(pred_q[idx]);
      ftq_uq_addr_q[k].start_va = start_q[idx];
      ftq_uq_addr_q[k].end_offset = pred_q[idx].end_offset;
      ftq_uq_addr_q[k].taken = pred_q[idx].taken;
      ftq_uq_addr_q[k].next_va = pred_q[idx].next_va;
      ftq_uq_addr_q[k].addr_fault = exc_q[idx] != EXC_NONE;
      if (cut_pred_valid && (cut_idx == idx)) begin
        ftq_uq_addr_q[k].end_offset = cut_pred.end_offset;
        ftq_uq_addr_q[k].taken = cut_pred.taken;
        ftq_uq_addr_q[k].next_va = cut_pred.next_va;
        pred_fail = 1'b0;
      end
      ftq_uq_addr_q[k].error = start_fail || pred_fail;
      queue_read_idx[k] = idx;
      queue_read_fail[k] = start_fail || pred_fail;
      queue_read_group[k] = start_fail ? FTQ_GROUP_START : FTQ_GROUP_PRED;
      queue_read_held[k] = (IDX_W + 1)'(IDX_W'(idx - release_idx)) < tail_age;
    end
  end

endmodule

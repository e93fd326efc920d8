// Assertions on the predictor update queue
module lth_bpu_checker
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic [PTR_W:0] count,
    input logic enqueue,
    input logic record_keep,
    input logic update_drop,
    input logic update_hold_p0,
    input logic head_bank,
    input logic fag_pred_req_valid_p0,
    input logic [VA_W-1:0] fag_pred_req_pc_p0,
    input logic pred_btb_update_valid,
    input logic pred_tage_update_valid,
    input logic pred_ittage_update_valid
);

  logic p0_meets_head;

  assign p0_meets_head = fag_pred_req_valid_p0 && (fag_pred_req_pc_p0[PRED_BANK_BIT] == head_bank);

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (PTR_W + 1)'(DEPTH));

  a_no_enqueue_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(enqueue && (count == (PTR_W + 1)'(DEPTH))));

  // The commit port has no ready, so a mispredict allocation or a level-2
  // promotion can still meet a full queue. It must find room otherwise.
  a_keep_dropped_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(update_drop && record_keep) || (count == (PTR_W + 1)'(DEPTH)));

  a_hold_past_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_hold_p0 == (count > (PTR_W + 1)'(DEPTH / 2)));

  // Updates go only to the bank p0 is not reading
  a_update_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(p0_meets_head &&
      (pred_btb_update_valid || pred_tage_update_valid || pred_ittage_update_valid)));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_bpu_update lth_bpu_checker #(
    .DEPTH(DEPTH)
) u_lth_bpu_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .count                   (count),
    .enqueue                 (enqueue),
    .record_keep             (record.keep),
    .update_drop             (update_drop),
    .update_hold_p0          (update_hold_p0),
    .head_bank               (head.bank),
    .fag_pred_req_valid_p0   (fag_pred_req_valid_p0),
    .fag_pred_req_pc_p0      (fag_pred_req_pc_p0),
    .pred_btb_update_valid   (pred_btb_update_valid),
    .pred_tage_update_valid  (pred_tage_update_valid),
    .pred_ittage_update_valid(pred_ittage_update_valid)
);

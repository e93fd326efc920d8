// Assertions on the TAGE ports and history
module lth_tage_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pred_tage_req_valid_p0,
    input logic req_bank_p0,
    input logic tage_pred_resp_valid_p2,
    input logic pred_tage_hist_push_valid_p2,
    input logic [1:0] push_count,
    input logic pred_tage_repair_valid,
    input logic [1:0] repair_count,
    input lth_ghist_state_t tage_pred_hist,
    input lth_ghist_state_t tage_pred_lookup_hist_p0,
    input logic pred_tage_update_valid,
    input logic update_bank,
    input logic tage_pred_update_ready,
    input logic tage_pred_init_done,
    input logic tage_ras_err_valid,
    input logic tage_ras_inject_done
);

  logic lookup_p1_q;
  logic lookup_p2_q;
  lth_ghist_state_t lookup_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_p1_q <= 1'b0;
      lookup_p2_q <= 1'b0;
    end else begin
      lookup_p1_q <= pred_tage_req_valid_p0;
      lookup_p2_q <= lookup_p1_q;
    end
  end

  always_ff @(posedge clk) begin
    lookup_hist_q <= tage_pred_lookup_hist_p0;
  end

  // The flag is set by the falling edge of reset, so the quiet checks start at
  // the first clock edge of reset. When random initial state leaves the
  // synchronized reset low from time zero there is no falling edge, the first
  // clock edge resets the unit, and the checks start at the second edge.
  // verilator lint_off PROCASSINIT
  logic reset_applied_q = 1'b0;
  // verilator lint_on PROCASSINIT

  /* verilator lint_off SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_applied_q <= 1'b1;
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n && reset_applied_q |-> !tage_pred_resp_valid_p2 && !tage_ras_err_valid && !tage_pred_update_ready &&
      !tage_pred_init_done);

  // The predictor top only offers an update where p0 leaves the bank free
  a_update_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pred_tage_update_valid && tage_pred_update_ready && pred_tage_req_valid_p0) |->
      (update_bank != req_bank_p0));

  a_push_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    pred_tage_hist_push_valid_p2 |-> (push_count <= 2'd2));

  a_repair_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    pred_tage_repair_valid |-> (repair_count <= 2'd2));

  // Lookup history: the register, or in a repair cycle the state the
  // register takes at the end of it
  a_lookup_hist_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pred_tage_repair_valid |-> (tage_pred_lookup_hist_p0 == tage_pred_hist));

  a_lookup_hist_repaired :
  assert property (@(posedge clk) disable iff (!rst_n)
    pred_tage_repair_valid |=> (tage_pred_hist == lookup_hist_q));

  a_answer_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) tage_pred_resp_valid_p2 == lookup_p2_q);

  a_error_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    tage_ras_err_valid |-> tage_pred_resp_valid_p2);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tage_pred_init_done |=> tage_pred_init_done);

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    tage_pred_update_ready |-> tage_pred_init_done);

  a_inject_on_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    tage_ras_inject_done |-> (pred_tage_update_valid && tage_pred_update_ready));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_tage lth_tage_checker u_lth_tage_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .pred_tage_req_valid_p0      (pred_tage_req_valid_p0),
    .req_bank_p0                 (pred_tage_req_pc_p0[lth_pkg::PRED_BANK_BIT]),
    .tage_pred_resp_valid_p2     (tage_pred_resp_valid_p2),
    .pred_tage_hist_push_valid_p2(pred_tage_hist_push_valid_p2),
    .push_count                  (pred_tage_hist_push_p2.count),
    .pred_tage_repair_valid      (pred_tage_repair_valid),
    .repair_count                (pred_tage_repair.push.count),
    .tage_pred_hist              (tage_pred_hist),
    .tage_pred_lookup_hist_p0    (tage_pred_lookup_hist_p0),
    .pred_tage_update_valid      (pred_tage_update_valid),
    .update_bank                 (pred_tage_update.start_va[lth_pkg::PRED_BANK_BIT]),
    .tage_pred_update_ready      (tage_pred_update_ready),
    .tage_pred_init_done         (tage_pred_init_done),
    .tage_ras_err_valid          (tage_ras_err_valid),
    .tage_ras_inject_done        (tage_ras_inject_done)
);

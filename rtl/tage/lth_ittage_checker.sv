// Assertions on the indirect predictor ports
module lth_ittage_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pred_ittage_req_valid_p0,
    input logic req_bank_p0,
    input logic ittage_pred_resp_valid_p2,
    input logic pred_ittage_update_valid,
    input logic update_bank,
    input logic ittage_pred_update_ready,
    input logic ittage_pred_init_done,
    input logic ittage_ras_err_valid,
    input logic ittage_ras_inject_done
);

  logic lookup_p1_q;
  logic lookup_p2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_p1_q <= 1'b0;
      lookup_p2_q <= 1'b0;
    end else begin
      lookup_p1_q <= pred_ittage_req_valid_p0;
      lookup_p2_q <= lookup_p1_q;
    end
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
    !rst_n && reset_applied_q |-> !ittage_pred_resp_valid_p2 && !ittage_ras_err_valid && !ittage_pred_update_ready &&
      !ittage_pred_init_done);

  // The predictor top only offers an update where p0 leaves the bank free
  a_update_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pred_ittage_update_valid && ittage_pred_update_ready && pred_ittage_req_valid_p0) |->
      (update_bank != req_bank_p0));

  a_answer_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) ittage_pred_resp_valid_p2 == lookup_p2_q);

  a_error_with_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    ittage_ras_err_valid |-> ittage_pred_resp_valid_p2);

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    ittage_pred_init_done |=> ittage_pred_init_done);

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    ittage_pred_update_ready |-> ittage_pred_init_done);

  a_inject_on_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    ittage_ras_inject_done |-> (pred_ittage_update_valid && ittage_pred_update_ready));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_ittage lth_ittage_checker u_lth_ittage_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .pred_ittage_req_valid_p0 (pred_ittage_req_valid_p0),
    .req_bank_p0              (pred_ittage_req_pc_p0[lth_pkg::PRED_BANK_BIT]),
    .ittage_pred_resp_valid_p2(ittage_pred_resp_valid_p2),
    .pred_ittage_update_valid (pred_ittage_update_valid),
    .update_bank              (pred_ittage_update.start_va[lth_pkg::PRED_BANK_BIT]),
    .ittage_pred_update_ready (ittage_pred_update_ready),
    .ittage_pred_init_done    (ittage_pred_init_done),
    .ittage_ras_err_valid     (ittage_ras_err_valid),
    .ittage_ras_inject_done   (ittage_ras_inject_done)
);

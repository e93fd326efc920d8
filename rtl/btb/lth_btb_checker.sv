// Assertions on the BTB ports, the bank rule and the own writes
// The checker reads only some fields of the structured ports
/* verilator lint_off UNUSEDSIGNAL */
module lth_btb_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pred_btb_req_valid_p0,
    input logic btb_pred_resp_valid_p2,
    input lth_btb_resp_t btb_pred_resp_p2,
    input logic btb_pred_resp_valid_p3,
    input lth_btb_resp_t btb_pred_resp_p3,
    input logic pred_btb_update_valid,
    input logic btb_pred_update_ready,
    input logic btb_pred_init_done,
    input logic btb_ras_err_valid,
    input lth_err_report_t btb_ras_err,
    input lth_inject_t ras_btb_inject,
    input logic btb_ras_inject_done,
    input logic live_p1_q,
    input logic bank_p1_q,
    input logic update_valid_u1_q,
    input logic update_bank_u1_q,
    input logic own_pending,
    input logic own_beat,
    input logic own_bank
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned COUNT_W = $clog2(INIT_WALK_CYCLES + 2);

  logic [COUNT_W-1:0] reset_cycles_q;
  logic req_valid_p1_q;
  logic req_valid_p2_q;
  logic req_valid_p3_q;
  logic hit_p3_expected_clear_q;

  // Lookup and walk history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_cycles_q <= '0;
      req_valid_p1_q <= 1'b0;
      req_valid_p2_q <= 1'b0;
      req_valid_p3_q <= 1'b0;
      hit_p3_expected_clear_q <= 1'b0;
    end else begin
      if (!btb_pred_init_done && (reset_cycles_q != '1)) begin
        reset_cycles_q <= reset_cycles_q + 1'b1;
      end
      req_valid_p1_q <= pred_btb_req_valid_p0;
      req_valid_p2_q <= req_valid_p1_q;
      req_valid_p3_q <= req_valid_p2_q;
      hit_p3_expected_clear_q <= btb_pred_resp_valid_p2 && btb_pred_resp_p2.hit;
    end
  end

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The flag is set by the falling edge of reset, so the quiet checks start at
  // the first clock edge of reset. When random initial state leaves the
  // synchronized reset low from time zero there is no falling edge, the first
  // clock edge resets the unit, and the checks start at the second edge.
  // verilator lint_off PROCASSINIT
  logic reset_applied_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_applied_q <= 1'b1;
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied_q |->
    !(btb_pred_resp_valid_p2 || btb_pred_resp_valid_p3 || btb_pred_update_ready ||
      btb_pred_init_done || btb_ras_err_valid));

  a_p2_follows_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) btb_pred_resp_valid_p2 == req_valid_p2_q);

  a_p3_follows_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) btb_pred_resp_valid_p3 == req_valid_p3_q);

  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    btb_pred_init_done || (32'(reset_cycles_q) < INIT_WALK_CYCLES));

  a_no_hit_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(btb_pred_resp_valid_p2 && btb_pred_resp_p2.hit) || btb_pred_init_done);

  a_no_update_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pred_btb_update_valid && btb_pred_update_ready) || btb_pred_init_done);

  // An update is written into the bank the p1 lookup does not read
  a_update_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(update_valid_u1_q && live_p1_q) || (update_bank_u1_q != bank_p1_q));

  a_own_beat_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(own_beat && live_p1_q) || (own_bank != bank_p1_q));

  a_own_beat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(own_beat && update_valid_u1_q));

  a_ready_while_own :
  assert property (@(posedge clk) disable iff (!rst_n) !(own_pending && btb_pred_update_ready));

  a_levels_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hit_p3_expected_clear_q && btb_pred_resp_valid_p3 && btb_pred_resp_p3.hit));

  a_report_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    !btb_ras_err_valid || ((btb_ras_err.array == ARRAY_BTB) && btb_ras_err.corrected));

  a_inject_done_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !btb_ras_inject_done || (ras_btb_inject.arm && (ras_btb_inject.array == ARRAY_BTB)));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_btb lth_btb_checker u_lth_btb_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .pred_btb_req_valid_p0 (pred_btb_req_valid_p0),
    .btb_pred_resp_valid_p2(btb_pred_resp_valid_p2),
    .btb_pred_resp_p2      (btb_pred_resp_p2),
    .btb_pred_resp_valid_p3(btb_pred_resp_valid_p3),
    .btb_pred_resp_p3      (btb_pred_resp_p3),
    .pred_btb_update_valid (pred_btb_update_valid),
    .btb_pred_update_ready (btb_pred_update_ready),
    .btb_pred_init_done    (btb_pred_init_done),
    .btb_ras_err_valid     (btb_ras_err_valid),
    .btb_ras_err           (btb_ras_err),
    .ras_btb_inject        (ras_btb_inject),
    .btb_ras_inject_done   (btb_ras_inject_done),
    .live_p1_q             (live_p1_q),
    .bank_p1_q             (bank_p1_q),
    .update_valid_u1_q     (update_valid_u1_q),
    .update_bank_u1_q      (update_bank_u1_q),
    .own_pending           (own_pending),
    .own_beat              (own_beat),
    .own_bank              (own_bank)
);

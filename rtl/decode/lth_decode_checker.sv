// Assertions on the decoder handshakes and lane order
module lth_decode_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic recovery_decode_squash_valid,
    input lth_squash_t recovery_decode_squash,
    input logic [DECODE_WIDTH-1:0] predecode_decode_valid_f4,
    input lth_fetch_inst_t [DECODE_WIDTH-1:0] predecode_decode_inst_f4,
    input logic decode_predecode_ready_f4,
    input logic [DECODE_WIDTH-1:0] decode_uq_valid_d1,
    input lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1,
    input logic uq_decode_ready_d1
);

  // True when position P comes strictly after position Q
  function automatic logic pos_after(lth_fetch_pos_t p, lth_fetch_pos_t q);
    return ftq_younger(p.ptr, q.ptr) || ((p.ptr == q.ptr) && (p.offset > q.offset));
  endfunction

  logic output_stalled;
  assign output_stalled = decode_uq_valid_d1[0] && !uq_decode_ready_d1;

  // Squash kind does not matter to decode.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_delivery_only;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_delivery_only = recovery_decode_squash.delivery_only;

  // The flag is set by the falling edge of reset, so the quiet checks start at
  // the first clock edge of reset. A testbench must give that falling edge
  // before the first clock edge. Without it the unit stays unreset until the
  // first clock edge, and the checks start only at the second.
  // verilator lint_off PROCASSINIT
  // Testbench-only flag: the declaration gives its start value
  logic reset_applied_q = 1'b0;
  // verilator lint_on PROCASSINIT
  // The flag samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_applied_q <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Quiet during reset. The check samples the asynchronous reset on purpose.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied_q |-> !decode_predecode_ready_f4 && (decode_uq_valid_d1 == '0));
  /* verilator lint_on SYNCASYNCNET */

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane

    // Held micro-ops stay put until taken, except that a squash may drop them
    a_hold_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        decode_uq_valid_d1[lane] && !uq_decode_ready_d1
        |=> !decode_uq_valid_d1[lane] || $stable(
        decode_uq_entry_d1[lane]
    ));

    a_hold_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        decode_uq_valid_d1[lane] && !uq_decode_ready_d1 && !recovery_decode_squash_valid
        |=> decode_uq_valid_d1[lane]);

    a_no_lane_added_while_stalled :
    assert property (@(posedge clk) disable iff (!rst_n)
        output_stalled && !decode_uq_valid_d1[lane] |=> !decode_uq_valid_d1[lane]);

    // Nothing at or after a squash point is left the cycle after
    a_squash_drops :
    assert property (@(posedge clk) disable iff (!rst_n)
        recovery_decode_squash_valid
        |=> !(decode_uq_valid_d1[lane] &&
              pos_squashed(
        decode_uq_entry_d1[lane].pos, $past(recovery_decode_squash.pos)
    )));

    // A faulting micro-op carries no decoded body
    a_exc_empty_body :
    assert property (@(posedge clk) disable iff (!rst_n)
        decode_uq_valid_d1[lane] && (decode_uq_entry_d1[lane].exc != EXC_NONE)
        |-> decode_uq_entry_d1[lane].dec == '0);

    if (lane > 0) begin : g_order
      // Lanes packed from lane 0, in program order
      a_output_packed :
      assert property (@(posedge clk) disable iff (!rst_n)
          decode_uq_valid_d1[lane] |-> decode_uq_valid_d1[lane-1]);

      a_output_order :
      assert property (@(posedge clk) disable iff (!rst_n) decode_uq_valid_d1[lane] |-> pos_after(
          decode_uq_entry_d1[lane].pos, decode_uq_entry_d1[lane-1].pos
      ));

      a_input_packed :
      assert property (@(posedge clk) disable iff (!rst_n)
          predecode_decode_valid_f4[lane] |-> predecode_decode_valid_f4[lane-1]);

      a_input_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          predecode_decode_valid_f4[lane]
          |-> pos_after(
          predecode_decode_inst_f4[lane].pos, predecode_decode_inst_f4[lane-1].pos
      ));
    end
  end

endmodule

bind lth_decode lth_decode_checker u_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .recovery_decode_squash_valid(recovery_decode_squash_valid),
    .recovery_decode_squash      (recovery_decode_squash),
    .predecode_decode_valid_f4   (predecode_decode_valid_f4),
    .predecode_decode_inst_f4    (predecode_decode_inst_f4),
    .decode_predecode_ready_f4   (decode_predecode_ready_f4),
    .decode_uq_valid_d1          (decode_uq_valid_d1),
    .decode_uq_entry_d1          (decode_uq_entry_d1),
    .uq_decode_ready_d1          (uq_decode_ready_d1)
);

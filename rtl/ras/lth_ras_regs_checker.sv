// Assertions on the APB port, the interrupt and the injection handshake
module lth_ras_regs_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_STRB_W-1:0] apb_pstrb,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic ras_irq,
    input logic [ARRAY_CLASSES-1:0] all_ras_err_valid,
    input lth_err_report_t [ARRAY_CLASSES-1:0] all_ras_err,
    input logic [ARRAY_CLASSES-1:0] all_ras_inject_done,
    input lth_inject_t ras_all_inject,
    input logic mapped,
    input logic [ARRAY_CLASSES:0] irq_status_q,
    input logic [ARRAY_CLASSES:0] irq_enable_q
);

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

  logic setup_phase;
  logic access_phase;

  assign setup_phase  = apb_psel && !apb_penable;
  assign access_phase = apb_psel && apb_penable;

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Requester side of the APB protocol
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_penable || apb_psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> access_phase);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) (access_phase && !apb_pready) |=>
    (access_phase && $stable(
      apb_pwrite
  ) && $stable(
      apb_paddr
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  )));

  a_setup_to_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> ($stable(
      apb_pwrite
  ) && $stable(
      apb_paddr
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  )));

  a_read_without_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) !(access_phase && !apb_pwrite) ||
    (apb_pstrb == '0));

  // Completer side
  a_ready_in_access_only :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pready || access_phase);

  a_error_with_ready_only :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pslverr || apb_pready);

  a_error_iff_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pready || (apb_pslverr == !mapped));

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pslverr || (apb_prdata == '0));

  a_ready_within_two :
  assert property (@(posedge clk) disable iff (!rst_n) (access_phase && !apb_pready) |=>
    apb_pready);

  a_quiet_in_reset :
  assert property (@(posedge clk) rst_n || !reset_applied_q ||
    (!apb_pready && !apb_pslverr && !ras_irq && !ras_all_inject.arm));

  // Interrupt follows its registers
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ras_irq == |(irq_status_q & irq_enable_q));

  // Reporters and injection
  for (genvar k = 0; k < ARRAY_CLASSES; k++) begin : g_class
    a_report_own_class :
    assert property (@(posedge clk) disable iff (!rst_n) !all_ras_err_valid[k] ||
      (all_ras_err[k].array == lth_array_e'(k)));

    // A unit may register its done pulse, so it can follow a cancel by a cycle
    a_done_when_armed :
    assert property (@(posedge clk) disable iff (!rst_n) !all_ras_inject_done[k] ||
      (ras_all_inject.arm && (ras_all_inject.array == lth_array_e'(k))) || $past(
        ras_all_inject.arm && (ras_all_inject.array == lth_array_e'(k))
    ));
  end

  a_arm_known_class :
  assert property (@(posedge clk) disable iff (!rst_n) !ras_all_inject.arm ||
    (32'(ras_all_inject.array) < ARRAY_CLASSES));

  a_arm_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n) ras_all_inject.arm && $past(
      ras_all_inject.arm
  ) |-> $stable(
      ras_all_inject
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_ras_regs lth_ras_regs_checker u_lth_ras_regs_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .ras_irq            (ras_irq),
    .all_ras_err_valid  (all_ras_err_valid),
    .all_ras_err        (all_ras_err),
    .all_ras_inject_done(all_ras_inject_done),
    .ras_all_inject     (ras_all_inject),
    .mapped             (mapped),
    .irq_status_q       (irq_status_q),
    .irq_enable_q       (irq_enable_q)
);

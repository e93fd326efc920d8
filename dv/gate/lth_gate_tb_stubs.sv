// Port-only stand-ins for the testbench parts that read the design's internals
module lth_tb_uc_sweep
  import lth_pkg::*;
  import lth_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  longint unsigned steady_decisions = 0;
  longint unsigned steady_hits = 0;
  longint unsigned steady_hit_run = 0;

  // A test that asks for a check built on the internals fails here instead
  // of passing without it
  localparam int unsigned REFUSED = 24;
  localparam string REFUSED_ARGS[REFUSED] = '{
      "pred_inject_permille",
      "apb_inject_permille",
      "apb_itlb_inject_permille",
      "backdoor_permille",
      "itlb_backdoor_permille",
      "ftq_queued_flips",
      "apb_checks",
      "measure_recovery",
      "measure_latency",
      "measure_guess",
      "measure_delivery",
      "measure_inv_ack",
      "override_check",
      "max_steady_update_holds",
      "uc_flip_permille",
      "uc_parity_events",
      "uc_resident",
      "xmod_stream",
      "min_final_uc_hits",
      "min_uc_latency_samples",
      "min_guess_samples",
      "min_level2_branch_samples",
      "max_blocks_per_visit",
      "uc_sweep_period"
  };

  initial begin
    foreach (REFUSED_ARGS[i]) begin
      if ($test$plusargs(REFUSED_ARGS[i])) begin
        tb_error($sformatf(
                 "+%s needs the design's internal signals, which a port-only build leaves out",
                 REFUSED_ARGS[i]
                 ));
      end
    end
  end

  function automatic void report();
    $display("STATS micro-op cache sweep left out of the port-only build");
  endfunction

  function automatic uc_end_e find_line_end(bit [VA_W-1:0] start_va, lth_ctx_t ctx,
                                            output int unsigned found_way);
    found_way = 0;
    tb_error("micro-op cache line lookup in a port-only build");
    return UC_END_NONE;
  endfunction

  function automatic bit line_still_there(bit [VA_W-1:0] start_va, lth_ctx_t ctx, int unsigned way);
    tb_error("micro-op cache line lookup in a port-only build");
    return 1'b0;
  endfunction

endmodule

module lth_tb_uc_parity (
    input logic clk,
    input logic rst_n
);

  function automatic void report();
  endfunction

endmodule

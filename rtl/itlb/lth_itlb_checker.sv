// Assertions on the ITLB answers, the L2 TLB handshake and parity recovery
module lth_itlb_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic icache_itlb_req_valid_f1,
    // Only the kind of answer is checked here, not the PPN
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_itlb_resp_t itlb_icache_resp_f1,
    input logic icache_itlb_pf_valid,
    input lth_itlb_resp_t itlb_icache_pf_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic itlb_l2tlb_req_valid,
    input lth_l2tlb_req_t itlb_l2tlb_req,
    input logic l2tlb_itlb_req_ready,
    input logic l2tlb_itlb_resp_valid,
    input logic itlb_l2tlb_resp_ready,
    input logic walk_install,
    input logic [ITLB_ENTRIES-1:0] fill_onehot,
    input logic [ITLB_ENTRIES-1:0] entry_mru_q,
    input logic [ITLB_ENTRIES-1:0] entry_valid_q,
    input logic [ITLB_ENTRIES-1:0] itlb_entry_parity_error,
    input logic [ITLB_ENTRIES-1:0] fetch_match_onehot,
    input logic [ITLB_ENTRIES-1:0] prefetch_match_onehot,
    input logic [ITLB_ENTRIES-1:0] error_clear,
    input logic itlb_ras_err_valid,
    input logic itlb_ras_inject_done
);

  logic outstanding_q;
  logic req_fire;
  logic resp_fire;

  assign req_fire  = itlb_l2tlb_req_valid && l2tlb_itlb_req_ready;
  assign resp_fire = l2tlb_itlb_resp_valid && itlb_l2tlb_resp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (req_fire) begin
      outstanding_q <= 1'b1;
    end else if (resp_fire) begin
      outstanding_q <= 1'b0;
    end
  end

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

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Fetch answers
  a_answer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !icache_itlb_req_valid_f1 || $onehot(
      {itlb_icache_resp_f1.hit, itlb_icache_resp_f1.miss, itlb_icache_resp_f1.exc != EXC_NONE}
  ));

  a_prefetch_hit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    !itlb_icache_pf_resp.miss && (itlb_icache_pf_resp.exc == EXC_NONE) &&
    (icache_itlb_pf_valid || !itlb_icache_pf_resp.hit));

  // L2 TLB request handshake
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      itlb_l2tlb_req_valid && !l2tlb_itlb_req_ready
  ) || (itlb_l2tlb_req_valid && (itlb_l2tlb_req == $past(
      itlb_l2tlb_req
  ))));

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) !itlb_l2tlb_req_valid || !outstanding_q);

  a_resp_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n) !l2tlb_itlb_resp_valid || outstanding_q);

  a_resp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) == 1'b0 || itlb_l2tlb_resp_ready);

  a_quiet_in_reset :
  assert property (@(posedge clk) rst_n || !reset_applied_q ||
    (!itlb_l2tlb_req_valid && !itlb_l2tlb_resp_ready));

  // Replacement
  a_fill_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) walk_install ? $onehot(
      fill_onehot
  ) : (fill_onehot == '0));

  a_mru_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(&entry_mru_q));

  // No entry that failed parity is ever used
  a_fetch_hit_good :
  assert property (@(posedge clk) disable iff (!rst_n) !itlb_icache_resp_f1.hit ||
    ((fetch_match_onehot & itlb_entry_parity_error) == '0));

  a_prefetch_hit_good :
  assert property (@(posedge clk) disable iff (!rst_n) !itlb_icache_pf_resp.hit ||
    ((prefetch_match_onehot & itlb_entry_parity_error) == '0));

  // A found error is invalidated and reported in the next cycle
  a_error_invalidated :
  assert property (@(posedge clk) disable iff (!rst_n) (error_clear != '0) |=>
    ((entry_valid_q & $past(
      error_clear & ~fill_onehot
  )) == '0));

  a_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) == 1'b0 || (itlb_ras_err_valid == $past(
      error_clear != '0
  )));

  a_inject_done_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !itlb_ras_inject_done || $past(
      walk_install
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_itlb lth_itlb_checker u_lth_itlb_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .icache_itlb_req_valid_f1(icache_itlb_req_valid_f1),
    .itlb_icache_resp_f1     (itlb_icache_resp_f1),
    .icache_itlb_pf_valid    (icache_itlb_pf_valid),
    .itlb_icache_pf_resp     (itlb_icache_pf_resp),
    .itlb_l2tlb_req_valid    (itlb_l2tlb_req_valid),
    .itlb_l2tlb_req          (itlb_l2tlb_req),
    .l2tlb_itlb_req_ready    (l2tlb_itlb_req_ready),
    .l2tlb_itlb_resp_valid   (l2tlb_itlb_resp_valid),
    .itlb_l2tlb_resp_ready   (itlb_l2tlb_resp_ready),
    .walk_install            (walk_install),
    .fill_onehot             (fill_onehot),
    .entry_mru_q             (entry_mru_q),
    .entry_valid_q           (entry_valid_q),
    .itlb_entry_parity_error (itlb_entry_parity_error),
    .fetch_match_onehot      (fetch_match_onehot),
    .prefetch_match_onehot   (prefetch_match_onehot),
    .error_clear             (error_clear),
    .itlb_ras_err_valid      (itlb_ras_err_valid),
    .itlb_ras_inject_done    (itlb_ras_inject_done)
);

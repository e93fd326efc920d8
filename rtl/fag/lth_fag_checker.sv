// Assertions on the prediction stages
module lth_fag_checker
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fag_pred_req_valid_p0,
    input lth_ftq_ptr_t fag_pred_req_ptr_p0,
    input logic fag_ftq_alloc_valid_p0,
    input lth_exc_e fag_ftq_alloc_exc_p0,
    input logic ftq_fag_alloc_ready,
    input logic pred_fag_init_done,
    input logic recovery_fag_restart_valid,
    input logic recovery_fag_cut_valid,
    input lth_fetch_pos_t recovery_fag_cut_pos,
    input logic valid_p1_q,
    input logic valid_p3_q,
    input lth_ftq_ptr_t ptr_p3_q,
    input logic running_q,
    input logic [UBTB_ENTRIES-1:0] ubtb_good_p0,
    input logic [UBTB_ENTRIES-1:0] ubtb_free,
    input logic ubtb_install,
    input logic [$clog2(UBTB_ENTRIES)-1:0] ubtb_victim_q
);

  // Expected p3 occupant: every requested block that no cut removed
  logic shadow_p1_q;
  logic shadow_p2_q;
  logic shadow_p3_q;
  lth_ftq_ptr_t shadow_ptr_p1_q;
  lth_ftq_ptr_t shadow_ptr_p2_q;
  lth_ftq_ptr_t shadow_ptr_p3_q;
  logic removed_p1;
  logic removed_p2;
  logic [UBTB_ENTRIES-1:0] ubtb_free_q;

  function automatic logic cut_removes(lth_ftq_ptr_t ptr, logic cut_valid, lth_fetch_pos_t cut_pos);
    lth_fetch_pos_t pos;
    pos.ptr = ptr;
    pos.offset = '0;
    return cut_valid && pos_squashed(pos, cut_pos);
  endfunction

  assign removed_p1 = cut_removes(shadow_ptr_p1_q, recovery_fag_cut_valid, recovery_fag_cut_pos);
  assign removed_p2 = cut_removes(shadow_ptr_p2_q, recovery_fag_cut_valid, recovery_fag_cut_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_p1_q <= 1'b0;
      shadow_p2_q <= 1'b0;
      shadow_p3_q <= 1'b0;
    end else begin
      shadow_p1_q <= fag_pred_req_valid_p0;
      shadow_p2_q <= shadow_p1_q && !removed_p1;
      shadow_p3_q <= shadow_p2_q && !removed_p2;
    end
  end

  always_ff @(posedge clk) begin
    ubtb_free_q <= ubtb_free;
    shadow_ptr_p1_q <= fag_pred_req_ptr_p0;
    shadow_ptr_p2_q <= shadow_ptr_p1_q;
    shadow_ptr_p3_q <= shadow_ptr_p2_q;
  end

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  a_request_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fag_pred_req_valid_p0 || pred_fag_init_done);

  a_alloc_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fag_ftq_alloc_valid_p0 || ftq_fag_alloc_ready);

  // Every block in p1 was requested at p0 in the cycle before
  a_p1_from_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_p1_q || shadow_p1_q);

  // A block reaches p3 exactly three cycles after p0, so it has passed p3
  // long before its micro-ops can reach rename
  a_p3_three_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
    !shadow_p3_q || (valid_p3_q && (ptr_p3_q == shadow_ptr_p3_q)));

  a_p3_three_cycles_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fag_pred_req_valid_p0 ##1 !removed_p1 ##1 !removed_p2) |=>
      (valid_p3_q && (ptr_p3_q == $past(
      fag_pred_req_ptr_p0, 3
  ))));

  // A fault block stops prediction until the next restart
  a_fault_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fag_ftq_alloc_valid_p0 && (fag_ftq_alloc_exc_p0 != EXC_NONE)) |=>
      (!running_q && (!fag_ftq_alloc_valid_p0 || recovery_fag_restart_valid)));

  // A block start sits in at most one micro-BTB entry that passes parity.
  // A flipped tag can equal the start of another entry, so the failing
  // match is left out.
  a_ubtb_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) !fag_pred_req_valid_p0 || $onehot0(
      ubtb_good_p0
  ));

  // An install takes an entry that was free when the victim was chosen
  a_ubtb_install_free :
  assert property (@(posedge clk) disable iff (!rst_n) !ubtb_install || ubtb_free_q[ubtb_victim_q]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_fag lth_fag_checker u_lth_fag_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .fag_pred_req_valid_p0     (fag_pred_req_valid_p0),
    .fag_pred_req_ptr_p0       (fag_pred_req_p0.ptr),
    .fag_ftq_alloc_valid_p0    (fag_ftq_alloc_valid_p0),
    .fag_ftq_alloc_exc_p0      (fag_ftq_alloc_p0.addr_exc),
    .ftq_fag_alloc_ready       (ftq_fag_alloc_ready),
    .pred_fag_init_done        (pred_fag_init_done),
    .recovery_fag_restart_valid(recovery_fag_restart_valid),
    .recovery_fag_cut_valid    (recovery_fag_cut_valid),
    .recovery_fag_cut_pos      (recovery_fag_cut_pos),
    .valid_p1_q                (valid_p1_q),
    .valid_p3_q                (valid_p3_q),
    .ptr_p3_q                  (ptr_p3_q),
    .running_q                 (running_q),
    .ubtb_good_p0              (ubtb_good_p0),
    .ubtb_free                 (ubtb_free),
    .ubtb_install              (ubtb_install),
    .ubtb_victim_q             (ubtb_victim_q)
);

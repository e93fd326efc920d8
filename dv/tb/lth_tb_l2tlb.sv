// L2 TLB model: Sv39 and Sv48 walks of the shared memory, one request at a time
module lth_tb_l2tlb
  import lth_pkg::*;
  import lth_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ifu_l2tlb_req_valid,
    input lth_l2tlb_req_t ifu_l2tlb_req,
    output logic l2tlb_ifu_req_ready,
    output logic l2tlb_ifu_resp_valid,
    output lth_l2tlb_resp_t l2tlb_ifu_resp,
    input logic ifu_l2tlb_resp_ready,

    // An SFENCE.VMA redirect is taken in this cycle
    input logic sfence_taken
);

  // Physical page that holds no code, for answers that must be dropped
  localparam bit [PPN_W-1:0] STALE_PPN = PPN_W'(36'h0_0000_0100);

  int unsigned latency;
  int unsigned jitter;
  int unsigned req_ready_pct;

  initial begin
    latency = arg_int("l2tlb_latency", 8);
    jitter = arg_int("l2tlb_jitter", 8);
    req_ready_pct = arg_int("l2tlb_req_ready_pct", 80);
  end

  bit busy;
  longint unsigned due;
  lth_l2tlb_req_t request;
  lth_l2tlb_resp_t answer;
  bit [PA_W-1:0] page_paddr;
  int unsigned walks;
  int unsigned faults;
  bit [VPN_W-1:0] last_vpn;
  bit last_was_sfenced;
  bit crossed;
  int unsigned stale_answers;

  // The answer of a walk that an SFENCE.VMA overtook must be dropped, so it
  // is sent wrong on purpose: a fault becomes an executable mapping of a
  // page with no code, and a mapping becomes an access fault
  function automatic lth_l2tlb_resp_t stale_answer(lth_l2tlb_req_t request, lth_l2tlb_resp_t fresh);
    lth_l2tlb_resp_t stale;
    stale = fresh;
    if (fresh.page_fault || fresh.access_fault || !fresh.perm_x) begin
      stale = '0;
      stale.ppn = STALE_PPN;
      stale.page_size = PAGE_4K;
      stale.perm_x = 1'b1;
      stale.perm_u = request.priv == PRIV_U;
    end else begin
      stale.access_fault = 1'b1;
    end
    return stale;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy = 1'b0;
      last_was_sfenced = 1'b0;
      crossed = 1'b0;
      l2tlb_outstanding = 1'b0;
      l2tlb_ifu_req_ready <= 1'b0;
      l2tlb_ifu_resp_valid <= 1'b0;
      l2tlb_ifu_resp <= '0;
    end else begin
      // Answer taken
      if (l2tlb_ifu_resp_valid && ifu_l2tlb_resp_ready) begin
        busy = 1'b0;
      end

      // SFENCE.VMA while a walk is outstanding and its answer not yet
      // presented; a request or an answer in the same cycle is no overlap
      if (sfence_taken) sfence_clear_pending = 1'b1;
      if (sfence_taken && busy && !crossed) begin
        crossed = 1'b1;
        cover_hit("sfence_during_pending_miss");
      end

      // Request taken; the walk reads the tables now, so a later change of
      // them needs an SFENCE.VMA to be seen
      if (ifu_l2tlb_req_valid && l2tlb_ifu_req_ready) begin
        if (busy) tb_error("L2 TLB: second request while one is outstanding");
        if (ifu_l2tlb_req.mode != SATP_BARE && ifu_l2tlb_req.priv == PRIV_M) begin
          tb_error("L2 TLB: M-mode request with a translated mode");
        end
        if (!(ifu_l2tlb_req.mode inside {SATP_BARE, SATP_SV39, SATP_SV48})) begin
          tb_error($sformatf("L2 TLB: request with mode %0d", ifu_l2tlb_req.mode));
        end
        if (ifu_l2tlb_req.priv == PRIV_RESERVED)
          tb_error("L2 TLB: request with reserved privilege");
        if (last_was_sfenced && ifu_l2tlb_req.vpn == last_vpn)
          cover_hit("l2tlb_walk_retried_after_sfence");
        last_was_sfenced = 1'b0;
        crossed = 1'b0;
        last_vpn = ifu_l2tlb_req.vpn;
        walk_cycle[ifu_l2tlb_req.vpn] = tb_cycle;
        request = ifu_l2tlb_req;
        answer = page_walk(request, page_paddr);
        walks++;
        if (answer.page_fault || answer.access_fault) faults++;
        busy = 1'b1;
        due  = tb_cycle + latency + ($urandom % (jitter + 1));
      end
      l2tlb_outstanding = busy;

      // Answer
      if (l2tlb_ifu_resp_valid && !ifu_l2tlb_resp_ready) begin
        // held
      end else if (busy && due <= tb_cycle && !l2tlb_hold && !l2tlb_ifu_resp_valid
                   && !(l2tlb_hold_lure && request.vpn == l2tlb_lure_vpn)) begin
        l2tlb_ifu_resp_valid <= 1'b1;
        if (crossed) begin
          l2tlb_ifu_resp <= stale_answer(request, answer);
          stale_answers++;
          last_was_sfenced = 1'b1;
          cover_hit("l2tlb_answer_after_sfence");
        end else begin
          l2tlb_ifu_resp <= answer;
          if (!answer.page_fault && !answer.access_fault && request.mode != SATP_BARE) begin
            walk_page[{request.mode, request.asid, request.vpn}] = page_paddr;
          end
        end
      end else begin
        l2tlb_ifu_resp_valid <= 1'b0;
      end

      // Ready is independent of busy, so a second request would be seen
      l2tlb_ifu_req_ready <= chance(req_ready_pct);
    end
  end

endmodule

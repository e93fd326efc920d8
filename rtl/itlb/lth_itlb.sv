// Instruction TLB: 48 fully associative entries in flops, bit pseudo-LRU
//
// A fetch lookup searches the CAM in f1 and answers in the same cycle with a
// hit, a miss or a fault. A miss starts a walk in the L2 TLB (one at a time)
// and the answer is written into the pseudo-LRU victim, except a faulting
// answer, which is handed once to the next lookup of the same VPN. The
// prefetch port searches the same CAM but never walks and never updates the
// replacement bits. An entry that fails parity is never used: a fetch lookup
// that matches it invalidates it, reports it and misses, so the page is
// walked again.
module lth_itlb
  import lth_pkg::*;
  import lth_itlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lth_ctx_t recovery_itlb_ctx,
    input logic recovery_itlb_squash_valid,
    input logic recovery_itlb_sfence_valid,
    input lth_sfence_t recovery_itlb_sfence,

    input  logic                       icache_itlb_req_valid_f1,
    input  logic           [VPN_W-1:0] icache_itlb_vpn_f1,
    output lth_itlb_resp_t             itlb_icache_resp_f1,
    input  logic                       icache_itlb_pf_valid,
    input  logic           [VPN_W-1:0] icache_itlb_pf_vpn,
    output lth_itlb_resp_t             itlb_icache_pf_resp,

    output logic            itlb_l2tlb_req_valid,
    output lth_l2tlb_req_t  itlb_l2tlb_req,
    input  logic            l2tlb_itlb_req_ready,
    input  logic            l2tlb_itlb_resp_valid,
    input  lth_l2tlb_resp_t l2tlb_itlb_resp,
    output logic            itlb_l2tlb_resp_ready,

    input lth_inject_t ras_itlb_inject,
    output logic itlb_ras_inject_done,
    output logic itlb_ras_err_valid,
    output lth_err_report_t itlb_ras_err
);

  localparam int unsigned INJECT_BIT_W = $bits(ras_itlb_inject.bit_index);
  localparam int unsigned WORD_BIT_W = $clog2(ITLB_WORD_W);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_REQ,
    WALK_WAIT
  } lth_itlb_walk_e;

  // Entry array
  logic [ITLB_ENTRIES-1:0] entry_valid_q;
  lth_itlb_word_t [ITLB_ENTRIES-1:0] entry_word_q;
  logic [ITLB_ENTRIES-1:0] entry_mru_q;

  // Walk state
  lth_itlb_walk_e walk_state_q;
  lth_l2tlb_req_t walk_req_q;
  logic walk_stale_q;
  logic walk_squashed_q;
  logic resp_ready_q;

  // Fault held for the next lookup of its VPN
  logic fault_valid_q;
  logic [VPN_W-1:0] fault_vpn_q;
  lth_exc_e fault_exc_q;

  // Error injection
  logic inject_request;
  logic inject_seen_q;
  logic inject_pending_q;
  logic inject_flip;
  logic inject_done_q;
  logic [INJECT_BIT_W-1:0] inject_bit_q;
  logic [WORD_BIT_W-1:0] inject_index;

  // Lookup results
  logic [ITLB_ENTRIES-1:0] fetch_match_onehot;
  logic [ITLB_ENTRIES-1:0] fetch_error_vec;
  logic fetch_match;
  logic fetch_allowed;
  lth_exc_e fetch_fault;
  logic [PPN_W-1:0] fetch_ppn;
  logic prefetch_match;
  logic prefetch_allowed;
  logic [PPN_W-1:0] prefetch_ppn;
  // Prefetch lookups leave the replacement bits alone and report a
  // permission failure as a plain miss. A failing entry is left for the
  // next fetch lookup of its page to find, report and invalidate.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ITLB_ENTRIES-1:0] prefetch_match_onehot;
  logic [ITLB_ENTRIES-1:0] prefetch_error_vec;
  lth_exc_e prefetch_fault;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fault_hit;

  // Walk control
  logic walk_start;
  logic walk_resp_fire;
  logic walk_drop;
  logic walk_install;
  logic walk_fault;
  lth_exc_e walk_fault_exc;

  // Replacement and SFENCE.VMA
  logic [ITLB_ENTRIES-1:0] victim_onehot;
  logic [ITLB_ENTRIES-1:0] free_vec;
  logic [ITLB_ENTRIES-1:0] old_vec;
  logic [ITLB_ENTRIES-1:0] fill_onehot;
  logic [ITLB_ENTRIES-1:0] touch_vec;
  logic [ITLB_ENTRIES-1:0] mru_set;
  logic [ITLB_ENTRIES-1:0] flush_vec;
  lth_itlb_word_t fill_word;

  // Parity check and recovery
  logic [ITLB_ENTRIES-1:0] itlb_entry_parity_error;
  logic [ITLB_ENTRIES-1:0] error_clear;
  logic [ITLB_IDX_W-1:0] error_index;
  logic err_valid_q;
  logic [ITLB_IDX_W-1:0] err_index_q;

  lth_itlb_lookup #(
      .ENTRIES(ITLB_ENTRIES)
  ) u_fetch_lookup (
      .entry_valid (entry_valid_q),
      .entry_error (itlb_entry_parity_error),
      .entry_word  (entry_word_q),
      .ctx         (recovery_itlb_ctx),
      .vpn         (icache_itlb_vpn_f1),
      .match_onehot(fetch_match_onehot),
      .error_vec   (fetch_error_vec),
      .match       (fetch_match),
      .allowed     (fetch_allowed),
      .fault       (fetch_fault),
      .ppn         (fetch_ppn)
  );

  lth_itlb_lookup #(
      .ENTRIES(ITLB_ENTRIES)
  ) u_prefetch_lookup (
      .entry_valid (entry_valid_q),
      .entry_error (itlb_entry_parity_error),
      .entry_word  (entry_word_q),
      .ctx         (recovery_itlb_ctx),
      .vpn         (icache_itlb_pf_vpn),
      .match_onehot(prefetch_match_onehot),
      .error_vec   (prefetch_error_vec),
      .match       (prefetch_match),
      .allowed     (prefetch_allowed),
      .fault       (prefetch_fault),
      .ppn         (prefetch_ppn)
  );

  // Fetch answer
  assign fault_hit = fault_valid_q && (fault_vpn_q == icache_itlb_vpn_f1);

  always_comb begin
    itlb_icache_resp_f1 = '0;
    itlb_icache_resp_f1.exc = EXC_NONE;
    if (icache_itlb_req_valid_f1) begin
      if (fetch_match) begin
        itlb_icache_resp_f1.hit = fetch_allowed;
        itlb_icache_resp_f1.exc = fetch_allowed ? EXC_NONE : fetch_fault;
        itlb_icache_resp_f1.ppn = fetch_ppn;
      end else if (fault_hit) begin
        itlb_icache_resp_f1.exc = fault_exc_q;
      end else begin
        itlb_icache_resp_f1.miss = 1'b1;
      end
    end
  end

  // Prefetch answer: a permission failure is just no hit
  always_comb begin
    itlb_icache_pf_resp = '0;
    itlb_icache_pf_resp.exc = EXC_NONE;
    itlb_icache_pf_resp.hit = icache_itlb_pf_valid && prefetch_match && prefetch_allowed;
    itlb_icache_pf_resp.ppn = prefetch_ppn;
  end

  // Walk control
  assign walk_start = icache_itlb_req_valid_f1 && !fetch_match && !fault_hit &&
      (walk_state_q == WALK_IDLE) && !recovery_itlb_squash_valid;
  assign walk_resp_fire = l2tlb_itlb_resp_valid && resp_ready_q && (walk_state_q == WALK_WAIT);
  assign walk_drop = walk_stale_q || recovery_itlb_sfence_valid;
  assign walk_fault = l2tlb_itlb_resp.page_fault || l2tlb_itlb_resp.access_fault;
  assign walk_install = walk_resp_fire && !walk_drop && !walk_fault;
  assign walk_fault_exc = l2tlb_itlb_resp.access_fault ? EXC_ACCESS_FAULT : EXC_PAGE_FAULT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
      walk_stale_q <= 1'b0;
      walk_squashed_q <= 1'b0;
      resp_ready_q <= 1'b0;
    end else begin
      resp_ready_q <= 1'b1;
      case (walk_state_q)
        WALK_IDLE: begin
          if (walk_start) begin
            walk_state_q <= WALK_REQ;
          end
        end
        WALK_REQ: begin
          if (l2tlb_itlb_req_ready) begin
            walk_state_q <= WALK_WAIT;
          end
        end
        WALK_WAIT: begin
          if (walk_resp_fire) begin
            walk_state_q <= WALK_IDLE;
          end
        end
        default: begin
          walk_state_q <= WALK_IDLE;
        end
      endcase

      // A walk crossed by an SFENCE.VMA may carry a stale translation
      if (walk_start) begin
        walk_stale_q <= 1'b0;
      end else if (recovery_itlb_sfence_valid) begin
        walk_stale_q <= 1'b1;
      end

      if (walk_start) begin
        walk_squashed_q <= 1'b0;
      end else if (recovery_itlb_squash_valid) begin
        walk_squashed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_req_q.vpn  <= icache_itlb_vpn_f1;
      walk_req_q.mode <= ctx_mode(recovery_itlb_ctx);
      walk_req_q.asid <= recovery_itlb_ctx.asid;
      walk_req_q.priv <= recovery_itlb_ctx.priv;
    end
  end

  assign itlb_l2tlb_req_valid = (walk_state_q == WALK_REQ);
  assign itlb_l2tlb_req = walk_req_q;
  assign itlb_l2tlb_resp_ready = resp_ready_q;

  // Fault hand-over. A fault from a walk that a squash crossed belongs to a
  // dropped fetch and possibly another context, so it is not kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
    end else begin
      if (walk_resp_fire && !walk_drop && walk_fault && !walk_squashed_q &&
          !recovery_itlb_squash_valid) begin
        fault_valid_q <= 1'b1;
      end else if (recovery_itlb_squash_valid || recovery_itlb_sfence_valid ||
                   (icache_itlb_req_valid_f1 && !fetch_match && fault_hit)) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_resp_fire && walk_fault) begin
      fault_vpn_q <= walk_req_q.vpn;
      fault_exc_q <= walk_fault_exc;
    end
  end

  // SFENCE.VMA. Bare entries are removed by every fence. They are rare and
  // cheap to refetch, and PMP changes then need no flush of their own.
  always_comb begin
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      logic address_match;
      logic space_match;
      address_match = !recovery_itlb_sfence.rs1_valid || page_contains(
        entry_word_q[i].entry.vpn,
        entry_word_q[i].entry.page_size,
        recovery_itlb_sfence.vaddr[VA_W-1:PAGE_OFFSET_W]
      );
      space_match = !recovery_itlb_sfence.rs2_valid ||
          (!entry_word_q[i].entry.global_map &&
           (entry_word_q[i].entry.asid == recovery_itlb_sfence.asid));
      flush_vec[i] = recovery_itlb_sfence_valid && entry_valid_q[i] &&
          ((entry_word_q[i].entry.mode == SATP_BARE) || (address_match && space_match));
    end
  end

  // Victim: first free entry, else first entry not recently used
  assign free_vec = ~entry_valid_q;
  assign old_vec = ~entry_mru_q;
  assign victim_onehot = (|free_vec) ? (free_vec & ~(free_vec - 1'b1)) :
      (old_vec & ~(old_vec - 1'b1));
  assign fill_onehot = walk_install ? victim_onehot : '0;

  // Recently-used bits: when the last one would be set, start a new round
  assign touch_vec = fill_onehot |
      ((icache_itlb_req_valid_f1 && fetch_match) ? fetch_match_onehot : '0);
  assign mru_set = entry_mru_q | touch_vec;

  // A fill may pick a failing entry as its victim in the cycle it is
  // found, so the fill is applied after the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_mru_q   <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q & ~flush_vec & ~error_clear) | fill_onehot;
      entry_mru_q   <= ((&mru_set) ? touch_vec : mru_set) & ~flush_vec & ~error_clear;
    end
  end

  // Fill word
  always_comb begin
    fill_word.entry.vpn = walk_req_q.vpn;
    fill_word.entry.page_size = l2tlb_itlb_resp.page_size;
    fill_word.entry.mode = walk_req_q.mode;
    fill_word.entry.asid = walk_req_q.asid;
    fill_word.entry.global_map = l2tlb_itlb_resp.global_map;
    fill_word.entry.machine = (walk_req_q.priv == PRIV_M);
    fill_word.entry.ppn = l2tlb_itlb_resp.ppn;
    fill_word.entry.perm_x = l2tlb_itlb_resp.perm_x;
    fill_word.entry.perm_u = l2tlb_itlb_resp.perm_u;
    fill_word.parity = ^fill_word.entry;
    if (inject_flip && (32'(inject_bit_q) < ITLB_WORD_W)) begin
      fill_word[inject_index] = ~fill_word[inject_index];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      if (fill_onehot[i]) begin
        entry_word_q[i] <= fill_word;
      end
    end
  end

  // Parity check of every stored word
  always_comb begin
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      itlb_entry_parity_error[i] = entry_valid_q[i] && (^entry_word_q[i]);
    end
  end

  // A fetch lookup that meets a failing entry invalidates it even when a
  // squash arrives in the same cycle
  assign error_clear = icache_itlb_req_valid_f1 ? fetch_error_vec : '0;

  always_comb begin
    error_index = '0;
    for (int i = ITLB_ENTRIES - 1; i >= 0; i--) begin
      if (error_clear[i]) begin
        error_index = ITLB_IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= |error_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (|error_clear) begin
      err_index_q <= error_index;
    end
  end

  always_comb begin
    itlb_ras_err_valid = err_valid_q;
    itlb_ras_err.array = ARRAY_ITLB;
    itlb_ras_err.location = ERR_LOCATION_W'(err_index_q);
    itlb_ras_err.corrected = 1'b1;
  end

  // One flip per rising edge of the injection request, on the next entry
  // written. Dropping the request before that cancels the flip.
  assign inject_request = ras_itlb_inject.arm && (ras_itlb_inject.array == ARRAY_ITLB);
  assign inject_flip = inject_pending_q && inject_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_seen_q <= 1'b0;
      inject_pending_q <= 1'b0;
      inject_done_q <= 1'b0;
    end else begin
      inject_seen_q <= inject_request;
      inject_done_q <= inject_flip && walk_install;
      if (inject_request && !inject_seen_q) begin
        inject_pending_q <= 1'b1;
      end else if (walk_install || !inject_request) begin
        inject_pending_q <= 1'b0;
      end
    end
  end

  assign itlb_ras_inject_done = inject_done_q;

  assign inject_index = inject_bit_q[WORD_BIT_W-1:0];

  always_ff @(posedge clk) begin
    if (inject_request && !inject_seen_q) begin
      inject_bit_q <= ras_itlb_inject.bit_index;
    end
  end

endmodule

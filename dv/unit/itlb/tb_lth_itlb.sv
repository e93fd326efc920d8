// Random testbench for lth_itlb with an L2 TLB model and a reference ITLB

// Loop indices and table keys are wider than the parts the helpers use
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_itlb;
  import lth_pkg::*;

  localparam int unsigned REGIONS = 8;
  localparam int unsigned WATCHDOG_CYCLES = 2000;
  localparam int unsigned MAX_ERRORS = 10;
  // Stored entry word: even parity in bit 0, then the entry fields
  localparam int unsigned WORD_W = 99;

  // Table spaces of the L2 TLB model
  localparam logic [2:0] SPACE_SV39 = 3'd0;
  localparam logic [2:0] SPACE_SV48 = 3'd1;
  localparam logic [2:0] SPACE_SV39_GLOBAL = 3'd2;
  localparam logic [2:0] SPACE_SV48_GLOBAL = 3'd3;
  localparam logic [2:0] SPACE_BARE_M = 3'd4;
  localparam logic [2:0] SPACE_BARE_SU = 3'd5;

  typedef logic [63:0] table_key_t;

  typedef struct {
    logic [PPN_W-1:0] ppn;
    bit perm_x;
    bit perm_u;
    bit global_map;
    bit page_fault;
    bit access_fault;
  } leaf_t;

  typedef struct {
    bit valid;
    logic [VPN_W-1:0] vpn;
    lth_page_size_e size;
    lth_satp_mode_e mode;
    logic [ASID_W-1:0] asid;
    bit global_map;
    bit machine;
    logic [PPN_W-1:0] ppn;
    bit perm_x;
    bit perm_u;
  } ref_entry_t;

  typedef enum int {
    REF_IDLE,
    REF_REQ,
    REF_WAIT
  } ref_walk_e;

  typedef enum int {
    COV_HIT_4K,
    COV_HIT_2M,
    COV_HIT_1G,
    COV_HIT_512G,
    COV_HIT_GLOBAL_OTHER_ASID,
    COV_HIT_BARE_M,
    COV_HIT_BARE_SU,
    COV_FAULT_U_ON_S_PAGE,
    COV_FAULT_S_ON_U_PAGE,
    COV_FAULT_NO_X,
    COV_BARE_NO_X_M,
    COV_BARE_NO_X_SU,
    COV_WALK_PAGE_FAULT,
    COV_WALK_ACCESS_FAULT,
    COV_FAULT_FORGOTTEN,
    COV_PENDING_FAULT_SQUASHED,
    COV_FAULT_ASKED_AGAIN,
    COV_SFENCE_ALL,
    COV_SFENCE_ADDR,
    COV_SFENCE_ASID,
    COV_SFENCE_ADDR_ASID,
    COV_SFENCE_PENDING,
    COV_STALE_RETRIED,
    COV_EVICTION,
    COV_CROSS_CONTEXT_FILL,
    COV_PREFETCH_HIT,
    COV_RESET_MID_WALK,
    COV_FIRST_CYCLE_LOOKUP,
    COV_INJECT,
    COV_INJECT_DONE,
    COV_INJECT_PAST_WORD,
    COV_INJECT_CANCELLED,
    COV_BACKDOOR_FLIP,
    COV_ERROR_FOUND,
    COV_ERROR_WITH_SQUASH,
    COV_ERROR_OTHER_VPN,
    COV_ERROR_REFILLED,
    COV_COUNT
  } cov_e;

  logic clk;
  logic rst_n;

  lth_ctx_t ctx;
  logic squash_valid;
  logic sfence_valid;
  lth_sfence_t sfence;
  logic req_valid;
  logic [VPN_W-1:0] req_vpn;
  lth_itlb_resp_t resp;
  logic pf_valid;
  logic [VPN_W-1:0] pf_vpn;
  lth_itlb_resp_t pf_resp;
  logic l2_req_valid;
  lth_l2tlb_req_t l2_req;
  logic l2_req_ready;
  logic l2_resp_valid;
  lth_l2tlb_resp_t l2_resp;
  logic l2_resp_ready;
  lth_inject_t inject;
  logic inject_done;
  logic err_valid;
  lth_err_report_t err;

  lth_itlb u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .recovery_itlb_ctx         (ctx),
      .recovery_itlb_squash_valid(squash_valid),
      .recovery_itlb_sfence_valid(sfence_valid),
      .recovery_itlb_sfence      (sfence),
      .icache_itlb_req_valid_f1  (req_valid),
      .icache_itlb_vpn_f1        (req_vpn),
      .itlb_icache_resp_f1       (resp),
      .icache_itlb_pf_valid      (pf_valid),
      .icache_itlb_pf_vpn        (pf_vpn),
      .itlb_icache_pf_resp       (pf_resp),
      .itlb_l2tlb_req_valid      (l2_req_valid),
      .itlb_l2tlb_req            (l2_req),
      .l2tlb_itlb_req_ready      (l2_req_ready),
      .l2tlb_itlb_resp_valid     (l2_resp_valid),
      .l2tlb_itlb_resp           (l2_resp),
      .itlb_l2tlb_resp_ready     (l2_resp_ready),
      .ras_itlb_inject           (inject),
      .itlb_ras_inject_done      (inject_done),
      .itlb_ras_err_valid        (err_valid),
      .itlb_ras_err              (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // L2 TLB model: page tables built lazily, one outstanding walk
  // ---------------------------------------------------------------------------

  leaf_t page_table[table_key_t];
  logic [8:0] region_top[REGIONS];
  bit l2_busy;
  int l2_countdown;
  lth_l2tlb_resp_t l2_pending;
  int l2_latency_min;
  int l2_latency_max;

  // Region of a VPN: its top nine bits pick one of the fixed regions
  function automatic int region_of(logic [VPN_W-1:0] vpn);
    for (int r = 0; r < REGIONS; r++) begin
      if (vpn[VPN_W-1-:9] == region_top[r]) return r;
    end
    return 0;
  endfunction

  function automatic lth_page_size_e region_size(int r, lth_satp_mode_e mode);
    lth_page_size_e size;
    if (mode == SATP_BARE) return (r % 2 == 1) ? PAGE_2M : PAGE_4K;
    size = lth_page_size_e'(r % 4);
    if ((mode == SATP_SV39) && (size == PAGE_512G)) size = PAGE_1G;
    return size;
  endfunction

  function automatic bit region_global(int r);
    return (r == 1) || (r == 6);
  endfunction

  function automatic bit region_user(int r);
    return (r % 2) == 0;
  endfunction

  function automatic logic [VPN_W-1:0] size_mask(lth_page_size_e size);
    case (size)
      PAGE_4K: return '1;
      PAGE_2M: return {{(VPN_W - 9) {1'b1}}, 9'd0};
      PAGE_1G: return {{(VPN_W - 18) {1'b1}}, 18'd0};
      default: return {{(VPN_W - 27) {1'b1}}, 27'd0};
    endcase
  endfunction

  function automatic logic [2:0] space_of(lth_satp_mode_e mode, lth_priv_e priv, bit global_map);
    if (mode == SATP_BARE) return (priv == PRIV_M) ? SPACE_BARE_M : SPACE_BARE_SU;
    if (mode == SATP_SV39) return global_map ? SPACE_SV39_GLOBAL : SPACE_SV39;
    return global_map ? SPACE_SV48_GLOBAL : SPACE_SV48;
  endfunction

  function automatic table_key_t key_of(logic [2:0] space, logic [ASID_W-1:0] asid,
                                        lth_page_size_e size, logic [VPN_W-1:0] vpn);
    logic [ASID_W-1:0] key_asid;
    key_asid = (space == SPACE_SV39 || space == SPACE_SV48) ? asid : '0;
    return {space, key_asid, 2'(size), 7'd0, vpn & size_mask(size)};
  endfunction

  // Leaf of a walk, made up on first use
  function automatic leaf_t walk_leaf(lth_satp_mode_e mode, lth_priv_e priv,
                                      logic [ASID_W-1:0] asid, logic [VPN_W-1:0] vpn,
                                      output lth_page_size_e size);
    int r;
    table_key_t key;
    leaf_t leaf;
    r = region_of(vpn);
    size = region_size(r, mode);
    key = key_of(space_of(mode, priv, (mode != SATP_BARE) && region_global(r)), asid, size, vpn);
    if (!page_table.exists(key)) begin
      if (mode == SATP_BARE) begin
        leaf.ppn = (vpn & size_mask(size)) | (PPN_W'($urandom) & ~size_mask(size));
        leaf.perm_x = ($urandom_range(99) < ((priv == PRIV_M) ? 90 : 75));
        leaf.perm_u = ($urandom_range(1) == 1);
        leaf.global_map = ($urandom_range(1) == 1);
        leaf.page_fault = 1'b0;
        leaf.access_fault = ($urandom_range(99) < 4);
      end else begin
        leaf.ppn = {4'($urandom), 32'($urandom)};
        leaf.perm_x = ($urandom_range(99) < 90);
        leaf.perm_u = ($urandom_range(99) < 85) ? region_user(r) : !region_user(r);
        leaf.global_map = region_global(r);
        leaf.page_fault = ($urandom_range(99) < 6);
        leaf.access_fault = !leaf.page_fault && ($urandom_range(99) < 4);
      end
      page_table[key] = leaf;
    end
    return page_table[key];
  endfunction

  // Removes the leaves that an SFENCE.VMA allows software to have changed
  task automatic change_tables(lth_sfence_t fence);
    table_key_t doomed[$];
    foreach (page_table[key]) begin
      logic [2:0] space;
      logic [ASID_W-1:0] asid;
      lth_page_size_e size;
      logic [VPN_W-1:0] base;
      bit address_match;
      bit space_match;
      space = key[63:61];
      asid = key[60:45];
      size = lth_page_size_e'(key[44:43]);
      base = key[VPN_W-1:0];
      address_match = !fence.rs1_valid ||
          (((fence.vaddr[VA_W-1:PAGE_OFFSET_W] ^ base) & size_mask(size)) == '0);
      if (space == SPACE_BARE_M || space == SPACE_BARE_SU) begin
        space_match = 1'b1;
      end else if (space == SPACE_SV39 || space == SPACE_SV48) begin
        space_match = !fence.rs2_valid || (asid == fence.asid);
      end else begin
        space_match = !fence.rs2_valid;
      end
      if (address_match && space_match && ($urandom_range(1) == 1)) doomed.push_back(key);
    end
    foreach (doomed[i]) page_table.delete(doomed[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Reference ITLB
  // ---------------------------------------------------------------------------

  ref_entry_t ref_entry[ITLB_ENTRIES];
  bit ref_mru[ITLB_ENTRIES];
  ref_walk_e ref_walk;
  lth_l2tlb_req_t ref_walk_req;
  bit ref_walk_stale;
  bit ref_walk_squashed;
  bit ref_resp_ready;
  bit ref_fault_valid;
  logic [VPN_W-1:0] ref_fault_vpn;
  lth_exc_e ref_fault_exc;
  bit ref_inject_seen;
  bit ref_inject_pending;
  bit ref_parity_bad[ITLB_ENTRIES];
  bit ref_inject_done;
  bit ref_err_valid;
  int ref_err_index;

  // Pages whose entry was dropped for a parity error, to see them walked again
  bit dropped_page[logic [VPN_W-1:0]];

  // Register-bank side of the injection: arm held until done or cancelled
  bit injector_armed;
  lth_array_e injector_array;
  logic [9:0] injector_bit;
  int injector_cooldown;

  // Fault forgotten by a squash, to see it asked for again
  bit forgotten_valid;
  logic [VPN_W-1:0] forgotten_vpn;

  function automatic bit ref_match(int i, lth_ctx_t c, logic [VPN_W-1:0] vpn);
    lth_satp_mode_e mode;
    mode = ctx_mode(c);
    if (!ref_entry[i].valid || ref_entry[i].mode != mode) return 0;
    if (((ref_entry[i].vpn ^ vpn) & size_mask(ref_entry[i].size)) != '0) return 0;
    if (mode == SATP_BARE) return ref_entry[i].machine == (c.priv == PRIV_M);
    return ref_entry[i].global_map || (ref_entry[i].asid == c.asid);
  endfunction

  // Only entries with good parity can be used
  function automatic int ref_find(lth_ctx_t c, logic [VPN_W-1:0] vpn);
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      if (ref_match(i, c, vpn) && !ref_parity_bad[i]) return i;
    end
    return -1;
  endfunction

  // Stored word of a reference entry, as the register map lays it out
  function automatic logic [WORD_W-1:0] ref_pack(int i);
    logic [WORD_W-2:0] fields;
    fields = {
      ref_entry[i].vpn,
      2'(ref_entry[i].size),
      4'(ref_entry[i].mode),
      ref_entry[i].asid,
      ref_entry[i].global_map,
      ref_entry[i].machine,
      ref_entry[i].ppn,
      ref_entry[i].perm_x,
      ref_entry[i].perm_u
    };
    return {fields, ^fields ^ ref_parity_bad[i]};
  endfunction

  // Flips one stored bit of a reference entry, fields and parity alike
  function automatic void ref_flip(int i, int bit_index);
    logic [WORD_W-1:0] word;
    word = ref_pack(i);
    word[bit_index] = ~word[bit_index];
    ref_entry[i].perm_u = word[1];
    ref_entry[i].perm_x = word[2];
    ref_entry[i].ppn = word[38:3];
    ref_entry[i].machine = word[39];
    ref_entry[i].global_map = word[40];
    ref_entry[i].asid = word[56:41];
    ref_entry[i].mode = lth_satp_mode_e'(word[60:57]);
    ref_entry[i].size = lth_page_size_e'(word[62:61]);
    ref_entry[i].vpn = word[98:63];
    ref_parity_bad[i] = ^word;
  endfunction

  function automatic bit ref_allowed(int i, lth_ctx_t c);
    if (!ref_entry[i].perm_x) return 0;
    if (ctx_mode(c) == SATP_BARE) return 1;
    return (c.priv == PRIV_U) ? ref_entry[i].perm_u : !ref_entry[i].perm_u;
  endfunction

  function automatic lth_itlb_resp_t ref_answer(bit valid, lth_ctx_t c, logic [VPN_W-1:0] vpn);
    lth_itlb_resp_t answer;
    int i;
    answer = '0;
    answer.exc = EXC_NONE;
    if (!valid) return answer;
    i = ref_find(c, vpn);
    if (i >= 0) begin
      if (ref_allowed(i, c)) begin
        answer.hit = 1'b1;
        answer.ppn = (ref_entry[i].ppn & size_mask(ref_entry[i].size)) |
            (vpn & ~size_mask(ref_entry[i].size));
      end else begin
        answer.exc = (ctx_mode(c) == SATP_BARE) ? EXC_ACCESS_FAULT : EXC_PAGE_FAULT;
      end
    end else if (ref_fault_valid && ref_fault_vpn == vpn) begin
      answer.exc = ref_fault_exc;
    end else begin
      answer.miss = 1'b1;
    end
    return answer;
  endfunction

  task automatic ref_reset();
    foreach (ref_entry[i]) ref_entry[i].valid = 0;
    foreach (ref_mru[i]) ref_mru[i] = 0;
    ref_walk = REF_IDLE;
    ref_walk_stale = 0;
    ref_walk_squashed = 0;
    ref_resp_ready = 0;
    ref_fault_valid = 0;
    forgotten_valid = 0;
    ref_inject_seen = 0;
    ref_inject_pending = 0;
    ref_inject_done = 0;
    ref_err_valid = 0;
    ref_err_index = 0;
    injector_armed = 0;
    injector_cooldown = 0;
    foreach (ref_parity_bad[i]) ref_parity_bad[i] = 0;
  endtask

  function automatic int ref_victim();
    for (int i = 0; i < ITLB_ENTRIES; i++) if (!ref_entry[i].valid) return i;
    for (int i = 0; i < ITLB_ENTRIES; i++) if (!ref_mru[i]) return i;
    return 0;
  endfunction

  // Statistics and error count
  int cov[COV_COUNT];
  int errors;
  int cycle;

  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  // One clock edge of the reference ITLB, from this cycle's inputs
  task automatic ref_step();
    int hit_index;
    bit fault_hit;
    bit walk_start;
    bit resp_fire;
    bit drop;
    bit walk_fault;
    bit install;
    int victim;
    bit touch[ITLB_ENTRIES];
    bit all_set;
    bit inject_request;
    bit inject_flip;
    bit error_seen;
    int error_first;

    hit_index = req_valid ? ref_find(ctx, req_vpn) : -1;
    fault_hit = ref_fault_valid && (ref_fault_vpn == req_vpn);
    walk_start = req_valid && (hit_index < 0) && !fault_hit && (ref_walk == REF_IDLE) &&
        !squash_valid;
    resp_fire = l2_resp_valid && ref_resp_ready && (ref_walk == REF_WAIT);
    drop = ref_walk_stale || sfence_valid;
    walk_fault = l2_resp.page_fault || l2_resp.access_fault;
    install = resp_fire && !drop && !walk_fault;
    victim = ref_victim();

    if (resp_fire && drop) cov[COV_STALE_RETRIED]++;
    if (install && ref_entry[victim].valid) cov[COV_EVICTION]++;
    if (install && (ref_walk_req.asid != ctx.asid || ref_walk_req.mode != ctx_mode(ctx))) begin
      cov[COV_CROSS_CONTEXT_FILL]++;
    end
    if (resp_fire && !drop && walk_fault && (ref_walk_squashed || squash_valid)) begin
      cov[COV_FAULT_FORGOTTEN]++;
    end

    // Replacement bits
    foreach (touch[i]) touch[i] = 0;
    if (hit_index >= 0) touch[hit_index] = 1;
    if (install) touch[victim] = 1;
    all_set = 1;
    foreach (touch[i]) if (!(ref_mru[i] || touch[i])) all_set = 0;
    foreach (ref_mru[i]) ref_mru[i] = all_set ? touch[i] : (ref_mru[i] || touch[i]);

    // Parity errors met by the fetch lookup, squash or not, found in the
    // entries as they were before this cycle's SFENCE.VMA
    error_seen  = 0;
    error_first = 0;
    if (req_valid) begin
      for (int i = ITLB_ENTRIES - 1; i >= 0; i--) begin
        if (ref_match(i, ctx, req_vpn) && ref_parity_bad[i]) begin
          if (ref_entry[i].vpn != req_vpn) cov[COV_ERROR_OTHER_VPN]++;
          ref_entry[i].valid = 0;
          ref_mru[i] = 0;
          error_seen = 1;
          error_first = i;
        end
      end
      if (error_seen) begin
        cov[COV_ERROR_FOUND]++;
        dropped_page[req_vpn] = 1;
        if (squash_valid) cov[COV_ERROR_WITH_SQUASH]++;
      end
    end
    ref_err_valid = error_seen;
    if (error_seen) ref_err_index = error_first;

    // SFENCE.VMA
    if (sfence_valid) begin
      for (int i = 0; i < ITLB_ENTRIES; i++) begin
        bit address_match;
        bit space_match;
        if (!ref_entry[i].valid) continue;
        address_match = !sfence.rs1_valid || (((sfence.vaddr[VA_W-1:PAGE_OFFSET_W] ^
            ref_entry[i].vpn) & size_mask(ref_entry[i].size)) == '0);
        space_match = !sfence.rs2_valid ||
            (!ref_entry[i].global_map && ref_entry[i].asid == sfence.asid);
        if (ref_entry[i].mode == SATP_BARE || (address_match && space_match)) begin
          ref_entry[i].valid = 0;
          ref_mru[i] = 0;
          ref_parity_bad[i] = 0;
        end
      end
    end


    // Fill
    inject_request = inject.arm && (inject.array == ARRAY_ITLB);
    inject_flip = ref_inject_pending && inject_request;
    ref_inject_done = inject_flip && install;
    if (install) begin
      ref_entry[victim].valid = 1;
      ref_entry[victim].vpn = ref_walk_req.vpn;
      ref_entry[victim].size = l2_resp.page_size;
      ref_entry[victim].mode = ref_walk_req.mode;
      ref_entry[victim].asid = ref_walk_req.asid;
      ref_entry[victim].global_map = l2_resp.global_map;
      ref_entry[victim].machine = (ref_walk_req.priv == PRIV_M);
      ref_entry[victim].ppn = l2_resp.ppn;
      ref_entry[victim].perm_x = l2_resp.perm_x;
      ref_entry[victim].perm_u = l2_resp.perm_u;
      ref_parity_bad[victim] = 0;
      if (inject_flip) begin
        if (int'(inject.bit_index) < WORD_W) ref_flip(victim, int'(inject.bit_index));
        else cov[COV_INJECT_PAST_WORD]++;
        cov[COV_INJECT_DONE]++;
      end
      if (dropped_page.exists(ref_walk_req.vpn)) begin
        cov[COV_ERROR_REFILLED]++;
        dropped_page.delete(ref_walk_req.vpn);
      end
    end

    // Fault hand-over
    if (resp_fire && !drop && walk_fault && !ref_walk_squashed && !squash_valid) begin
      ref_fault_valid = 1;
      ref_fault_vpn   = ref_walk_req.vpn;
      ref_fault_exc   = l2_resp.access_fault ? EXC_ACCESS_FAULT : EXC_PAGE_FAULT;
    end else if (squash_valid || sfence_valid || (req_valid && hit_index < 0 && fault_hit)) begin
      if (ref_fault_valid && (squash_valid || sfence_valid)) begin
        forgotten_valid = 1;
        forgotten_vpn   = ref_fault_vpn;
      end
      ref_fault_valid = 0;
    end

    // Walk
    case (ref_walk)
      REF_IDLE: if (walk_start) ref_walk = REF_REQ;
      REF_REQ:  if (l2_req_ready) ref_walk = REF_WAIT;
      REF_WAIT: if (resp_fire) ref_walk = REF_IDLE;
      default:  ref_walk = REF_IDLE;
    endcase
    if (walk_start) begin
      ref_walk_req.vpn = req_vpn;
      ref_walk_req.mode = ctx_mode(ctx);
      ref_walk_req.asid = ctx.asid;
      ref_walk_req.priv = ctx.priv;
      ref_walk_stale = 0;
      ref_walk_squashed = 0;
    end else begin
      if (sfence_valid) ref_walk_stale = 1;
      if (squash_valid) ref_walk_squashed = 1;
    end
    ref_resp_ready = 1;

    // Injection arming: one flip per rising edge, dropped with the request
    if (inject_request && !ref_inject_seen) ref_inject_pending = 1;
    else if (install || !inject_request) ref_inject_pending = 0;
    ref_inject_seen = inject_request;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic [VPN_W-1:0] fetch_vpn;
  bit fetch_active;
  int fetch_wait;
  int phase;
  bit reset_done_this_cycle;
  bit phase_switch;
  logic [VPN_W-1:0] full_phase_vpn;

  function automatic logic [VPN_W-1:0] random_vpn();
    int r;
    r = $urandom_range(REGIONS - 1);
    return {region_top[r], 9'($urandom_range(3)), 9'($urandom_range(3)), 9'($urandom_range(7))};
  endfunction

  function automatic lth_ctx_t random_ctx();
    lth_ctx_t c;
    int pick;
    pick   = $urandom_range(9);
    c.priv = (pick < 2) ? PRIV_M : ((pick < 6) ? PRIV_S : PRIV_U);
    pick   = $urandom_range(9);
    c.mode = (pick < 2) ? SATP_BARE : ((pick < 6) ? SATP_SV39 : SATP_SV48);
    c.asid = ASID_W'($urandom_range(3, 1));
    return c;
  endfunction

  task automatic drive_idle();
    squash_valid = 0;
    sfence_valid = 0;
    sfence = '0;
    req_valid = 0;
    req_vpn = '0;
    pf_valid = 0;
    pf_vpn = '0;
    l2_req_ready = 0;
    l2_resp_valid = 0;
    l2_resp = '0;
    inject = '0;
    inject.array = ARRAY_IC_TAG;
  endtask

  // Inputs of one cycle, driven after the falling edge
  task automatic drive_cycle();
    bit want_sfence;
    drive_idle();

    // L2 TLB side
    l2_req_ready = ($urandom_range(3) != 0);
    if (l2_busy && l2_countdown == 0) begin
      l2_resp_valid = 1;
      l2_resp = l2_pending;
    end

    // Recovery
    want_sfence = ($urandom_range(199) == 0);
    if (phase == 2 && ref_walk == REF_WAIT && $urandom_range(7) == 0) want_sfence = 1;
    if (want_sfence) begin
      sfence_valid = 1;
      squash_valid = 1;
      sfence.rs1_valid = ($urandom_range(1) == 1);
      sfence.rs2_valid = ($urandom_range(1) == 1);
      sfence.vaddr = {random_vpn(), 12'($urandom)};
      if ($urandom_range(1) == 1 && fetch_active) sfence.vaddr[VA_W-1:PAGE_OFFSET_W] = fetch_vpn;
      sfence.asid = ($urandom_range(1) == 1) ? ctx.asid : ASID_W'($urandom_range(3, 1));
    end else if ($urandom_range(49) == 0) begin
      squash_valid = 1;
    end
    if (phase_switch) begin
      squash_valid = 1;
      ctx.priv = PRIV_U;
      ctx.mode = SATP_SV39;
      phase_switch = 0;
    end else if (squash_valid && phase != 1 && $urandom_range(1) == 1) begin
      ctx = random_ctx();
    end
    // A squash often refetches the same address
    if (squash_valid && $urandom_range(1) == 1) fetch_active = 0;

    // Fetch lookups: the I-cache asks again until it is answered
    if (!fetch_active && $urandom_range(3) != 0) begin
      fetch_active = 1;
      fetch_wait   = 0;
      if (phase == 1) begin
        full_phase_vpn = full_phase_vpn + 1;
        fetch_vpn = full_phase_vpn;
      end else begin
        fetch_vpn = random_vpn();
      end
    end
    if (fetch_active && $urandom_range(7) != 0) begin
      req_valid = 1;
      req_vpn   = fetch_vpn;
    end else if ($urandom_range(7) == 0) begin
      req_valid = 1;
      req_vpn   = random_vpn();
    end
    if (reset_done_this_cycle) begin
      req_valid = 1;
      req_vpn = fetch_vpn;
      fetch_active = 1;
      fetch_wait = 0;
    end

    // A lookup that will meet a failing entry often comes with a squash
    if (req_valid && !squash_valid && $urandom_range(2) == 0) begin
      for (int i = 0; i < ITLB_ENTRIES; i++) begin
        if (ref_match(i, ctx, req_vpn) && ref_parity_bad[i]) squash_valid = 1;
      end
    end

    // Prefetch lookups
    if ($urandom_range(1) == 1) begin
      pf_valid = 1;
      pf_vpn   = random_vpn();
    end

    // Error injection held like the register bank holds it, at any bit,
    // sometimes past the word or for another class, now and then cancelled
    if (injector_cooldown > 0) begin
      injector_cooldown--;
    end else if (!injector_armed && $urandom_range(299) == 0) begin
      injector_armed = 1;
      injector_array = ($urandom_range(4) == 0) ? ARRAY_UQ : ARRAY_ITLB;
      injector_bit = ($urandom_range(9) == 0) ? 10'($urandom_range(1023, WORD_W)) :
          10'($urandom_range(WORD_W - 1));
    end else if (injector_armed && $urandom_range(999) == 0) begin
      injector_armed = 0;
      injector_cooldown = 2;
      cov[COV_INJECT_CANCELLED]++;
    end
    inject.arm = injector_armed;
    inject.array = injector_array;
    inject.bit_index = injector_bit;

    // Backdoor flip of one bit of a good valid entry
    if ($urandom_range(199) == 0) begin
      int e;
      int b;
      e = $urandom_range(ITLB_ENTRIES - 1);
      b = $urandom_range(WORD_W - 1);
      if (ref_entry[e].valid && !ref_parity_bad[e]) begin
        u_dut.entry_word_q[e] = u_dut.entry_word_q[e] ^ (WORD_W'(1) << b);
        ref_flip(e, b);
        cov[COV_BACKDOOR_FLIP]++;
      end
    end
  endtask

  function automatic string resp_text(lth_itlb_resp_t r);
    return $sformatf("hit=%0b miss=%0b exc=%0d ppn=%h", r.hit, r.miss, r.exc, r.ppn);
  endfunction

  // Checks of one cycle, before the rising edge
  task automatic check_cycle();
    lth_itlb_resp_t expected;
    lth_itlb_resp_t expected_pf;
    int i;

    expected = ref_answer(req_valid, ctx, req_vpn);
    if (resp.hit !== expected.hit || resp.miss !== expected.miss || resp.exc !== expected.exc ||
        (expected.hit && resp.ppn !== expected.ppn)) begin
      fail($sformatf(
           "fetch vpn %h: got %s expected %s", req_vpn, resp_text(resp), resp_text(expected)));
    end

    // Prefetch: a hit only, with a permitted translation
    expected_pf = '0;
    if (pf_valid) begin
      i = ref_find(ctx, pf_vpn);
      if (i >= 0 && ref_allowed(i, ctx)) begin
        expected_pf.hit = 1;
        expected_pf.ppn = (ref_entry[i].ppn & size_mask(ref_entry[i].size)) |
            (pf_vpn & ~size_mask(ref_entry[i].size));
      end
    end
    if (pf_resp.hit !== expected_pf.hit || pf_resp.miss !== 1'b0 || pf_resp.exc !== EXC_NONE ||
        (expected_pf.hit && pf_resp.ppn !== expected_pf.ppn)) begin
      fail($sformatf(
           "prefetch vpn %h: got %s expected %s", pf_vpn, resp_text(pf_resp), resp_text(expected_pf)
           ));
    end
    if (expected_pf.hit) cov[COV_PREFETCH_HIT]++;

    // L2 TLB request
    if (l2_req_valid !== (ref_walk == REF_REQ)) begin
      fail($sformatf("walk request valid %b, reference state %s", l2_req_valid, ref_walk.name()));
    end else if (l2_req_valid && l2_req !== ref_walk_req) begin
      fail($sformatf("walk request %p, expected %p", l2_req, ref_walk_req));
    end
    if (l2_resp_ready !== ref_resp_ready) fail("response ready");

    // Translation against the live page tables, independent of replacement
    if (req_valid && resp.hit === 1'b1) begin
      lth_page_size_e size;
      leaf_t leaf;
      leaf = walk_leaf(ctx_mode(ctx), ctx.priv, ctx.asid, req_vpn, size);
      if (resp.ppn !== ((leaf.ppn & size_mask(size)) | (req_vpn & ~size_mask(size)))) begin
        fail($sformatf("hit on vpn %h gives ppn %h, page table says %h", req_vpn, resp.ppn, leaf.ppn
             ));
      end
      if (leaf.page_fault || leaf.access_fault || !leaf.perm_x) begin
        fail($sformatf("hit on vpn %h that the page table forbids", req_vpn));
      end
    end

    // Statistics
    if (req_valid && forgotten_valid && req_vpn == forgotten_vpn) begin
      if (expected.miss) cov[COV_PENDING_FAULT_SQUASHED]++;
      forgotten_valid = 0;
    end
    if (req_valid) begin
      i = ref_find(ctx, req_vpn);
      if (i >= 0 && expected.hit) begin
        case (ref_entry[i].size)
          PAGE_4K: cov[COV_HIT_4K]++;
          PAGE_2M: cov[COV_HIT_2M]++;
          PAGE_1G: cov[COV_HIT_1G]++;
          default: cov[COV_HIT_512G]++;
        endcase
        if (ref_entry[i].global_map && ref_entry[i].mode != SATP_BARE &&
            ref_entry[i].asid != ctx.asid) begin
          cov[COV_HIT_GLOBAL_OTHER_ASID]++;
        end
        if (ref_entry[i].mode == SATP_BARE) begin
          if (ctx.priv == PRIV_M) cov[COV_HIT_BARE_M]++;
          else cov[COV_HIT_BARE_SU]++;
        end
      end else if (i >= 0) begin
        if (ctx_mode(ctx) == SATP_BARE) begin
          if (ctx.priv == PRIV_M) cov[COV_BARE_NO_X_M]++;
          else cov[COV_BARE_NO_X_SU]++;
        end else if (!ref_entry[i].perm_x) begin
          cov[COV_FAULT_NO_X]++;
        end else if (ctx.priv == PRIV_U) begin
          cov[COV_FAULT_U_ON_S_PAGE]++;
        end else begin
          cov[COV_FAULT_S_ON_U_PAGE]++;
        end
      end else if (expected.exc == EXC_PAGE_FAULT) begin
        cov[COV_WALK_PAGE_FAULT]++;
      end else if (expected.exc == EXC_ACCESS_FAULT) begin
        cov[COV_WALK_ACCESS_FAULT]++;
      end
    end
    if (sfence_valid) begin
      case ({
        sfence.rs1_valid, sfence.rs2_valid
      })
        2'b00:   cov[COV_SFENCE_ALL]++;
        2'b10:   cov[COV_SFENCE_ADDR]++;
        2'b01:   cov[COV_SFENCE_ASID]++;
        default: cov[COV_SFENCE_ADDR_ASID]++;
      endcase
      if (ref_walk == REF_WAIT || ref_walk == REF_REQ) cov[COV_SFENCE_PENDING]++;
    end

    // Error report and injection completion
    if (err_valid !== ref_err_valid) begin
      fail($sformatf("error report valid %b, expected %b", err_valid, ref_err_valid));
    end else if (ref_err_valid && (err.array !== ARRAY_ITLB || err.corrected !== 1'b1 ||
                                   err.location !== 16'(ref_err_index))) begin
      fail($sformatf("error report %p, expected entry %0d", err, ref_err_index));
    end
    if (inject_done !== ref_inject_done) begin
      fail($sformatf("injection done %b, expected %b", inject_done, ref_inject_done));
    end
    if (inject_done === 1'b1 && injector_armed) begin
      injector_armed = 0;
      injector_cooldown = 1;
    end

    // Injected and flipped bits show up on exactly the reference's entries
    for (int e = 0; e < ITLB_ENTRIES; e++) begin
      bit expected_error;
      expected_error = ref_parity_bad[e] && ref_entry[e].valid;
      if (u_dut.itlb_entry_parity_error[e] !== expected_error) begin
        fail($sformatf("parity error flag of entry %0d is %b", e, u_dut.itlb_entry_parity_error[e]
             ));
      end
      if (expected_error) cov[COV_INJECT]++;
    end

    // Liveness of the fetch lookup
    // An answered page is sometimes asked for again, which must walk anew
    // after a fault
    if (fetch_active && req_valid && req_vpn == fetch_vpn && !expected.miss) begin
      if (expected.exc != EXC_NONE && ref_find(ctx, req_vpn) < 0 && $urandom_range(3) == 0) begin
        fetch_wait = 0;
        cov[COV_FAULT_ASKED_AGAIN]++;
      end else begin
        fetch_active = 0;
      end
    end
    if (fetch_active) begin
      fetch_wait++;
      if (fetch_wait > WATCHDOG_CYCLES) begin
        $fatal(1, "fetch lookup of vpn %h unanswered for %0d cycles", fetch_vpn, fetch_wait);
      end
    end
  endtask

  // L2 TLB handshakes at the rising edge
  task automatic l2_step();
    if (l2_busy && l2_resp_valid && l2_resp_ready) begin
      l2_busy = 0;
    end else if (l2_busy && l2_countdown > 0) begin
      l2_countdown--;
    end
    if (l2_req_valid && l2_req_ready) begin
      lth_page_size_e size;
      leaf_t leaf;
      if (l2_busy) fail("second walk request while one is outstanding");
      leaf = walk_leaf(l2_req.mode, l2_req.priv, l2_req.asid, l2_req.vpn, size);
      l2_pending.ppn = leaf.ppn;
      l2_pending.page_size = size;
      l2_pending.perm_x = leaf.perm_x;
      l2_pending.perm_u = leaf.perm_u;
      l2_pending.global_map = leaf.global_map;
      l2_pending.page_fault = leaf.page_fault;
      l2_pending.access_fault = leaf.access_fault;
      l2_busy = 1;
      l2_countdown = $urandom_range(l2_latency_max, l2_latency_min);
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    drive_idle();
    l2_busy = 0;
    ref_reset();
    repeat (cycles) begin
      #1;
      if (l2_req_valid !== 1'b0 || l2_resp_ready !== 1'b0) fail("valid or ready high in reset");
      @(negedge clk);
    end
    rst_n = 1;
    reset_done_this_cycle = 1;
  endtask

  int unsigned seed;
  int unsigned cycles;

  initial begin
    region_top = '{9'h000, 9'h001, 9'h002, 9'h003, 9'h1ff, 9'h1fe, 9'h1fd, 9'h004};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    void'($urandom(seed));
    $display("tb_lth_itlb: seed %0d, %0d cycles", seed, cycles);
    if ($bits(u_dut.entry_word_q[0]) != WORD_W) begin
      $fatal(1, "stored ITLB word is %0d bits, the register map says %0d",
             $bits(u_dut.entry_word_q[0]), WORD_W);
    end

    errors = 0;
    cycle  = 0;
    foreach (cov[i]) cov[i] = 0;
    ctx = random_ctx();
    fetch_active = 0;
    fetch_vpn = '0;
    full_phase_vpn = {9'h000, 27'h100};
    phase = 0;
    l2_latency_min = 1;
    l2_latency_max = 12;
    drive_idle();
    // A real falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1;
    #1 rst_n = 0;
    reset_done_this_cycle = 0;
    phase_switch = 0;
    apply_reset(3);

    while (cycle < int'(cycles)) begin
      // Phases: mixed traffic, many distinct pages, long walks with fences
      phase = (cycle % 20000 < 12000) ? 0 : ((cycle % 20000 < 16000) ? 1 : 2);
      phase_switch = (cycle % 20000 == 12000);
      l2_latency_min = (phase == 2) ? 20 : 1;
      l2_latency_max = (phase == 2) ? 60 : 12;

      // Reset in the middle of a walk, then a lookup in the first cycle
      if (cycle % 15000 == 14000) begin
        for (int wait_walk = 0; ref_walk != REF_WAIT; wait_walk++) begin
          if (wait_walk > WATCHDOG_CYCLES) $fatal(1, "no walk to interrupt with a reset");
          @(negedge clk);
          drive_cycle();
          #1;
          check_cycle();
          @(posedge clk);
          l2_step();
          ref_step();
          reset_done_this_cycle = 0;
          cycle++;
        end
        cov[COV_RESET_MID_WALK]++;
        apply_reset($urandom_range(4, 1));
        drive_cycle();
        #1;
        if (req_valid) cov[COV_FIRST_CYCLE_LOOKUP]++;
      end else begin
        if (cycle != 0) @(negedge clk);
        drive_cycle();
        #1;
      end

      check_cycle();
      if (sfence_valid) change_tables(sfence);
      @(posedge clk);
      l2_step();
      ref_step();
      reset_done_this_cycle = 0;
      cycle++;
    end

    // Every scenario must have happened
    for (int i = 0; i < COV_COUNT; i++) begin
      cov_e item;
      item = cov_e'(i);
      $display("  %-26s %0d", item.name(), cov[i]);
      if (cov[i] == 0) fail($sformatf("scenario %s never happened", item.name()));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: tb_lth_itlb seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

  // Overall time limit
  initial begin
    #(64'd20 * 64'd1000000);
    $fatal(1, "testbench time limit reached");
  end

endmodule

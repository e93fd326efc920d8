// Unit testbench of lth_icache: FTQ, predecode, L2 and ITLB models around
// the cache, expected line accesses and data computed from a memory model
module tb_lth_icache;
  import lth_pkg::*;

  // The models update their state in a fixed order inside the cycle process
  // with blocking assignments, and index the memory arrays with values that
  // were checked against the window first
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off SYNCASYNCNET */

  // Address window: 64 virtual pages from VPN_BASE. Pages 48 to 51 alias
  // physical page 8 from all four alias sets, 56 and 57 fault.
  localparam int unsigned PAGES = 64;
  localparam logic [VPN_W-1:0] VPN_BASE = VPN_W'('h10);
  localparam int unsigned ALIAS_FIRST = 48;
  localparam int unsigned ALIAS_LAST = 51;
  localparam int unsigned ALIAS_TARGET = 8;
  localparam int unsigned PAGE_FAULT_PAGE = 56;
  localparam int unsigned ACCESS_FAULT_PAGE = 57;
  localparam int unsigned LINES_PER_PAGE = 64;
  localparam int unsigned PA_LINES = PAGES * LINES_PER_PAGE;
  localparam logic [LINE_ADDR_W-1:0] PA_BASE_LINE = LINE_ADDR_W'(VPN_BASE) << 6;
  localparam int unsigned WATCHDOG_CYCLES = 4000;
  localparam int unsigned ACK_BOUND = 200;
  // The specification's acknowledge bound with no parity hold
  localparam int unsigned INV_ACK_LIMIT = 20;
  localparam int unsigned MAX_ERRORS = 10;
  // One L2 round trip plus 60 cycles at an L2 latency of 20, less the four
  // stages from the I-cache output to rename
  localparam int unsigned RECOVERY_LIMIT = 20 + 60 - 4;

  typedef struct packed {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    lth_block_pred_t pred;
    logic [VA_W-LINE_OFFSET_W-1:0] line_va;
    logic [BLOCK_OFFSET_W-1:0] first_offset;
    logic [BLOCK_OFFSET_W-1:0] last_offset;
    logic last_access;
    lth_exc_e exc;
    logic [15:0] pa_index;
    logic [15:0] min_version;
    logic [31:0] block_id;
    // The micro-op cache took the block, so the access may be left out
    logic droppable;
    logic [1:0] handoffs_left;
  } expected_access_t;

  typedef struct packed {
    logic [15:0] pa_index;
    logic [15:0] version;
    logic [31:0] taken_cycle;
  } invalidation_t;

  // Clock and run control
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned seed = 1;
  int unsigned run_cycles = 20000;
  int unsigned l2_latency = 20;
  bit trace = 1'b0;

  // DUT ports
  lth_ctx_t recovery_ctx;
  logic squash_valid;
  lth_squash_t squash;
  logic fencei_valid;
  logic ftq_valid;
  lth_fetch_req_t ftq_req;
  logic ftq_ready;
  logic ftq_oldest_valid;
  lth_ftq_ptr_t ftq_oldest_ptr;
  logic predecode_oldest_valid;
  lth_ftq_ptr_t predecode_oldest_ptr;
  logic prefetch_valid;
  logic [VA_W-1:0] prefetch_va;
  logic prefetch_ready;
  logic itlb_valid;
  logic [VPN_W-1:0] itlb_vpn;
  lth_itlb_resp_t itlb_resp;
  logic itlb_pf_valid;
  logic [VPN_W-1:0] itlb_pf_vpn;
  lth_itlb_resp_t itlb_pf_resp;
  logic line_valid;
  lth_fetch_line_t line;
  logic predecode_ready;
  logic l2_req_valid;
  lth_l2_req_t l2_req;
  logic l2_req_ready;
  logic l2_resp_valid;
  lth_l2_resp_t l2_resp;
  logic l2_resp_ready;
  logic inv_valid;
  logic [LINE_ADDR_W-1:0] inv_line;
  logic inv_ready;
  logic inv_ack;
  lth_inject_t inject;
  logic tag_err_valid;
  lth_err_report_t tag_err;
  logic tag_inject_done;
  logic data_err_valid;
  lth_err_report_t data_err;
  logic data_inject_done;
  logic [1:0] uc_touch_valid;
  logic [IC_SET_W-1:0] uc_touch_set[2];
  logic [IC_WAY_W-1:0] uc_touch_way[2];
  logic uc_take_valid;
  lth_ftq_ptr_t uc_take_ptr;

  lth_icache dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_icache_ctx         (recovery_ctx),
      .recovery_icache_squash_valid(squash_valid),
      .recovery_icache_squash      (squash),
      .recovery_icache_fencei_valid(fencei_valid),
      .ftq_icache_req_valid_f0     (ftq_valid),
      .ftq_icache_req_f0           (ftq_req),
      .icache_ftq_req_ready_f0     (ftq_ready),
      .icache_ftq_oldest_valid     (ftq_oldest_valid),
      .icache_ftq_oldest_ptr       (ftq_oldest_ptr),
      .ftq_icache_prefetch_valid   (prefetch_valid),
      .ftq_icache_prefetch_va      (prefetch_va),
      .icache_ftq_prefetch_ready   (prefetch_ready),
      .icache_itlb_req_valid_f1    (itlb_valid),
      .icache_itlb_vpn_f1          (itlb_vpn),
      .itlb_icache_resp_f1         (itlb_resp),
      .icache_itlb_pf_valid        (itlb_pf_valid),
      .icache_itlb_pf_vpn          (itlb_pf_vpn),
      .itlb_icache_pf_resp         (itlb_pf_resp),
      .icache_predecode_valid_f2   (line_valid),
      .icache_predecode_line_f2    (line),
      .predecode_icache_ready_f2   (predecode_ready),
      .icache_predecode_oldest_valid(predecode_oldest_valid),
      .icache_predecode_oldest_ptr (predecode_oldest_ptr),
      .icache_l2_req_valid         (l2_req_valid),
      .icache_l2_req               (l2_req),
      .l2_icache_req_ready         (l2_req_ready),
      .l2_icache_resp_valid        (l2_resp_valid),
      .l2_icache_resp              (l2_resp),
      .icache_l2_resp_ready        (l2_resp_ready),
      .l2_icache_inv_valid         (inv_valid),
      .l2_icache_inv_line          (inv_line),
      .icache_l2_inv_ready         (inv_ready),
      .icache_l2_inv_ack           (inv_ack),
      .uc_icache_take_valid_u2     (uc_take_valid),
      .uc_icache_take_ptr_u2       (uc_take_ptr),
      .uc_icache_touch_valid       (uc_touch_valid),
      .uc_icache_touch_set         (uc_touch_set),
      .uc_icache_touch_way         (uc_touch_way),
      .ras_icache_inject           (inject),
      .icache_ras_poison_fill      (poison_fill),
      .icache_ras_tag_err_valid    (tag_err_valid),
      .icache_ras_tag_err          (tag_err),
      .icache_ras_tag_inject_done  (tag_inject_done),
      .icache_ras_data_err_valid   (data_err_valid),
      .icache_ras_data_err         (data_err),
      .icache_ras_data_inject_done (data_inject_done)
  );

  // ---------------------------------------------------------------------
  // Reference: address map and memory
  // ---------------------------------------------------------------------

  int unsigned memory_version[PA_LINES];
  int unsigned floor_version[PA_LINES];
  logic [1:0] poison_sent[PA_LINES];
  int unsigned request_count[PA_LINES];

  function automatic int page_of(logic [VPN_W-1:0] vpn);
    if ((vpn < VPN_BASE) || (vpn >= VPN_BASE + VPN_W'(PAGES))) return -1;
    return int'(vpn - VPN_BASE);
  endfunction

  function automatic logic [PPN_W-1:0] ppn_of(logic [VPN_W-1:0] vpn);
    int page = page_of(vpn);
    if ((page >= int'(ALIAS_FIRST)) && (page <= int'(ALIAS_LAST))) begin
      return PPN_W'(VPN_BASE) + PPN_W'(ALIAS_TARGET);
    end
    return PPN_W'(vpn);
  endfunction

  function automatic lth_exc_e page_exc(int page);
    if (page == int'(PAGE_FAULT_PAGE)) return EXC_PAGE_FAULT;
    if (page == int'(ACCESS_FAULT_PAGE)) return EXC_ACCESS_FAULT;
    return EXC_NONE;
  endfunction

  function automatic int pa_index_of(logic [LINE_ADDR_W-1:0] pa_line);
    if ((pa_line < PA_BASE_LINE) || (pa_line >= PA_BASE_LINE + LINE_ADDR_W'(PA_LINES))) return -1;
    return int'(pa_line - PA_BASE_LINE);
  endfunction

  function automatic int pa_index_of_va_line(logic [VA_W-LINE_OFFSET_W-1:0] va_line);
    logic [VPN_W-1:0] vpn;
    vpn = va_line[VA_W-LINE_OFFSET_W-1:6];
    return pa_index_of({ppn_of(vpn), va_line[5:0]});
  endfunction

  // Line contents are a hash of the physical line and its version
  function automatic logic [31:0] memory_word(int unsigned index, int unsigned version,
                                              int unsigned word);
    logic [31:0] x;
    x = 32'h9e37_79b9 * (index + 1) ^ (32'h85eb_ca6b * (version + 7)) ^ (32'hc2b2_ae35 * (word + 3));
    x = x ^ (x >> 15);
    x = x * 32'h2c1b_3c6d;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic logic [7:0] memory_byte(int unsigned index, int unsigned version,
                                             int unsigned byte_index);
    logic [31:0] word;
    word = memory_word(index, version, byte_index / 4);
    return word[8*(byte_index%4)+:8];
  endfunction

  function automatic logic [L2_BEAT_BITS-1:0] memory_beat(int unsigned index, int unsigned version,
                                                          int unsigned beat);
    logic [L2_BEAT_BITS-1:0] data;
    for (int w = 0; w < 8; w++) begin
      data[32*w+:32] = memory_word(index, version, beat * 8 + w);
    end
    return data;
  endfunction

  task automatic tb_error(string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL: too many errors");
      $fatal(1, "too many errors");
    end
  endtask

  // ---------------------------------------------------------------------
  // ITLB stand-in: identity map with aliases, walks that take a few cycles,
  // faults handed once per walk
  // ---------------------------------------------------------------------

  logic [PAGES-1:0] tlb_resident;
  logic [PAGES-1:0] tlb_fault_ready;
  int unsigned tlb_walk[PAGES];
  int unsigned tlb_evict_permille = 0;

  // Like the ITLB, no answer without a request
  always_comb begin
    int page;
    itlb_resp = '0;
    page = page_of(itlb_vpn);
    if (itlb_valid) begin
      if (page < 0) begin
        itlb_resp.exc = EXC_ACCESS_FAULT;
      end else if (page_exc(page) != EXC_NONE) begin
        if (tlb_fault_ready[page]) begin
          itlb_resp.exc = page_exc(page);
        end else begin
          itlb_resp.miss = 1'b1;
        end
      end else if (tlb_resident[page]) begin
        itlb_resp.hit = 1'b1;
        itlb_resp.ppn = ppn_of(itlb_vpn);
      end else begin
        itlb_resp.miss = 1'b1;
      end
    end
  end

  always_comb begin
    int page;
    itlb_pf_resp = '0;
    page = page_of(itlb_pf_vpn);
    if (itlb_pf_valid && (page >= 0) && (page_exc(page) == EXC_NONE) && tlb_resident[page]) begin
      itlb_pf_resp.hit = 1'b1;
      itlb_pf_resp.ppn = ppn_of(itlb_pf_vpn);
    end
  end

  task automatic tlb_step();
    int page;
    for (int p = 0; p < int'(PAGES); p++) begin
      if (tlb_walk[p] == 1) begin
        if (page_exc(p) != EXC_NONE) tlb_fault_ready[p] = 1'b1;
        else tlb_resident[p] = 1'b1;
      end
      if (tlb_walk[p] != 0) tlb_walk[p]--;
      if (tlb_resident[p] && ($urandom_range(999, 0) < tlb_evict_permille)) begin
        tlb_resident[p] = 1'b0;
      end
    end
    if (itlb_valid) begin
      page = page_of(itlb_vpn);
      if (page < 0) begin
        tb_error($sformatf("ITLB lookup outside the window: vpn %h", itlb_vpn));
      end else if (itlb_resp.exc != EXC_NONE) begin
        tlb_fault_ready[page] = 1'b0;
      end else if (itlb_resp.miss && (tlb_walk[page] == 0)) begin
        tlb_walk[page] = $urandom_range(12, 2);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // L2 model: latency, random order across MSHRs, poison per beat, data
  // read when a beat is sent and delivered after a random transit time
  // ---------------------------------------------------------------------

  typedef struct {
    bit active;
    int pa_index;
    int unsigned send_time[2];
    bit captured[2];
    bit delivered[2];
    int unsigned arrive_time[2];
    logic [L2_BEAT_BITS-1:0] data[2];
    bit poison[2];
    bit force_poison[2];
    bit hold;
  } l2_slot_t;

  l2_slot_t l2_slot[MSHR_COUNT];
  int unsigned l2_ready_percent = 80;
  int unsigned l2_poison_permille = 0;
  int unsigned l2_jitter = 8;
  int unsigned l2_transit_max = 6;
  int l2_hold_index = -1;
  logic [1:0] l2_force_poison = '0;
  int l2_force_poison_index = -1;
  bit l2_release = 1'b0;
  int unsigned l2_requests = 0;
  int unsigned l2_beats_poisoned = 0;
  // Fills with a poisoned beat, sent and counted by the RAS pulse, since reset
  int unsigned poison_fills_sent = 0;
  int unsigned poison_fill_pulses = 0;
  logic poison_fill;

  task automatic l2_reset();
    for (int m = 0; m < int'(MSHR_COUNT); m++) begin
      l2_slot[m].active = 1'b0;
    end
  endtask

  task automatic l2_accept();
    int index;
    int m;
    m = int'(l2_req.mshr);
    index = pa_index_of(l2_req.line_addr);
    l2_requests++;
    if (index < 0) begin
      tb_error($sformatf("L2 request outside the window: line %h", l2_req.line_addr));
      return;
    end
    if (l2_slot[m].active) begin
      tb_error($sformatf("L2 request on MSHR %0d, which is still outstanding", m));
    end
    request_count[index]++;
    if (trace) $display("%0d: L2 request mshr %0d line %h", cycle, m, l2_req.line_addr);
    l2_slot[m].active = 1'b1;
    l2_slot[m].pa_index = index;
    l2_slot[m].send_time[0] = cycle + l2_latency + $urandom_range(l2_jitter, 0);
    l2_slot[m].send_time[1] = l2_slot[m].send_time[0] + $urandom_range(3, 1);
    for (int b = 0; b < 2; b++) begin
      l2_slot[m].captured[b] = 1'b0;
      l2_slot[m].delivered[b] = 1'b0;
      l2_slot[m].force_poison[b] = (index == l2_force_poison_index) && l2_force_poison[b];
    end
    if (index == l2_force_poison_index) l2_force_poison_index = -1;
    l2_slot[m].hold = (index == l2_hold_index);
    if (index == l2_hold_index) l2_hold_index = -1;
  endtask

  // Capture beats at their send time, then pick one deliverable beat
  task automatic l2_step(output logic resp_valid, output lth_l2_resp_t resp);
    int candidates[$];
    int pick;
    int m;
    int b;
    resp_valid = 1'b0;
    resp = '0;
    for (int s = 0; s < int'(MSHR_COUNT); s++) begin
      if (l2_release) l2_slot[s].hold = 1'b0;
      if (!l2_slot[s].active) continue;
      for (int k = 0; k < 2; k++) begin
        if (!l2_slot[s].captured[k] && (cycle >= l2_slot[s].send_time[k])) begin
          l2_slot[s].captured[k] = 1'b1;
          l2_slot[s].poison[k] = l2_slot[s].force_poison[k] ||
              ($urandom_range(999, 0) < l2_poison_permille);
          if (l2_slot[s].poison[k]) begin
            for (int w = 0; w < 8; w++) l2_slot[s].data[k][32*w+:32] = $urandom();
          end else begin
            l2_slot[s].data[k] =
                memory_beat(l2_slot[s].pa_index, memory_version[l2_slot[s].pa_index], k);
          end
          l2_slot[s].arrive_time[k] = cycle + $urandom_range(l2_transit_max, 0);
        end
      end
      b = l2_slot[s].delivered[0] ? 1 : 0;
      if (l2_slot[s].captured[b] && !l2_slot[s].hold && (cycle >= l2_slot[s].arrive_time[b])) begin
        candidates.push_back(s);
      end
    end
    l2_release = 1'b0;
    if (candidates.size() == 0) return;
    pick = $urandom_range(candidates.size() - 1, 0);
    m = candidates[pick];
    b = l2_slot[m].delivered[0] ? 1 : 0;
    resp_valid = 1'b1;
    resp.data = l2_slot[m].data[b];
    resp.beat = b[0];
    resp.mshr = MSHR_IDX_W'(m);
    resp.poison = l2_slot[m].poison[b];
    l2_slot[m].delivered[b] = 1'b1;
    if (l2_slot[m].poison[b]) begin
      poison_sent[l2_slot[m].pa_index][b] = 1'b1;
      l2_beats_poisoned++;
    end
    if (b == 1) begin
      l2_slot[m].active = 1'b0;
      if (l2_slot[m].poison[0] || l2_slot[m].poison[1]) poison_fills_sent++;
    end
  endtask

  function automatic bit l2_idle();
    for (int m = 0; m < int'(MSHR_COUNT); m++) begin
      if (l2_slot[m].active) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit l2_held_captured();
    for (int m = 0; m < int'(MSHR_COUNT); m++) begin
      if (l2_slot[m].active && l2_slot[m].hold && l2_slot[m].captured[0] &&
          l2_slot[m].captured[1]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------
  // Stores and invalidations: memory changes first, then the invalidation
  // ---------------------------------------------------------------------

  invalidation_t inv_pending[$];
  invalidation_t inv_taken[$];
  bit inv_paused = 1'b0;
  int unsigned inv_acks = 0;
  int unsigned inv_limit = ACK_BOUND;
  int unsigned inv_ack_max = 0;

  task automatic store_line(int index, bit send_invalidation);
    invalidation_t inv;
    memory_version[index]++;
    if (send_invalidation) begin
      inv.pa_index = 16'(index);
      inv.version = 16'(memory_version[index]);
      inv.taken_cycle = '0;
      inv_pending.push_back(inv);
    end
  endtask

  task automatic inv_acknowledged();
    invalidation_t inv;
    if (inv_taken.size() == 0) begin
      tb_error("invalidation acknowledge with none outstanding");
      return;
    end
    inv = inv_taken.pop_front();
    inv_acks++;
    if (cycle - inv.taken_cycle > inv_ack_max) inv_ack_max = cycle - inv.taken_cycle;
    if (floor_version[inv.pa_index] < int'(inv.version)) floor_version[inv.pa_index] = inv.version;
  endtask

  // ---------------------------------------------------------------------
  // FTQ model: directed blocks or a random stream, squash restarts
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic [VA_W-1:0] start_va;
    logic [BLOCK_OFFSET_W-1:0] begin_offset;
    logic [BLOCK_OFFSET_W-1:0] end_offset;
    lth_exc_e addr_exc;
  } block_spec_t;

  expected_access_t expected[$];
  block_spec_t directed[$];
  lth_fetch_req_t accepted_block[64];
  lth_ftq_ptr_t next_ptr = '0;
  bit stream_enable = 1'b0;
  logic [VA_W-1:0] stream_pc;
  int unsigned stream_pages[$];
  int unsigned stream_taken_percent = 15;
  int unsigned stream_addr_exc_permille = 5;
  int unsigned ready_percent = 85;
  int unsigned prefetch_percent = 0;
  bit prefetch_fixed = 1'b0;
  logic [VA_W-1:0] prefetch_fixed_va;
  int unsigned last_progress = 0;
  int unsigned delivered = 0;
  int unsigned blocks = 0;
  int unsigned squashes = 0;
  int unsigned fences = 0;
  int unsigned resets = 0;
  bit rewind_pending = 1'b0;
  lth_fetch_req_t rewind_req;

  // Micro-op cache model. It takes a block that starts at offset 0 at the
  // earliest two cycles after the I-cache accepted it (decision at u1, then
  // the take flop), in FTQ order, and never once a squash reached the block
  // before its decision.
  typedef struct {
    lth_ftq_ptr_t ptr;
    int unsigned  block_id;
    int unsigned  cycle;
  } take_plan_t;

  take_plan_t take_plans[$];
  int unsigned take_percent = 0;
  // Cycles from acceptance to the take of the next block, for directed cases
  int take_next_delay = -1;
  int unsigned block_id_next = 0;
  int unsigned take_id_driven = 0;
  int unsigned last_take_cycle = 0;
  int unsigned takes = 0;
  int unsigned taken_lines_dropped = 0;

  // Squash and fence.i requested by the sequencer for the next cycle
  bit command_squash = 1'b0;
  lth_fetch_pos_t command_pos;
  bit command_delivery_only = 1'b0;
  bit command_fencei = 1'b0;
  // Optional first block after the squash
  bit command_block_valid = 1'b0;
  block_spec_t command_block;

  function automatic logic [VA_W-1:0] page_va(int page, int unsigned byte_offset);
    return {VPN_BASE + VPN_W'(page), 12'(byte_offset)};
  endfunction

  // Expected accesses of a block, found byte by byte
  task automatic expect_block(lth_fetch_req_t req);
    expected_access_t access;
    logic [VA_W-LINE_OFFSET_W-1:0] run_line;
    int run_start;
    int page;
    logic [VA_W-1:0] address;
    access = '0;
    access.ptr = req.ptr;
    access.start_va = req.start_va;
    access.pred = req.pred;
    access.block_id = block_id_next;
    if (req.addr_exc != EXC_NONE) begin
      address = req.start_va + VA_W'(req.begin_offset);
      access.line_va = address[VA_W-1:LINE_OFFSET_W];
      access.first_offset = req.begin_offset;
      access.last_offset = req.pred.end_offset;
      access.last_access = 1'b1;
      access.exc = req.addr_exc;
      expected.push_back(access);
      return;
    end
    run_start = int'(req.begin_offset);
    address   = req.start_va + VA_W'(run_start);
    run_line  = address[VA_W-1:LINE_OFFSET_W];
    for (int offset = int'(req.begin_offset); offset <= int'(req.pred.end_offset); offset++) begin
      address = req.start_va + VA_W'(offset);
      if ((offset == int'(req.pred.end_offset)) || (address[VA_W-1:LINE_OFFSET_W] != run_line)) begin
        access.line_va = run_line;
        access.first_offset = BLOCK_OFFSET_W'(run_start);
        access.last_offset = BLOCK_OFFSET_W'(offset);
        access.last_access = offset == int'(req.pred.end_offset);
        page = page_of(run_line[VA_W-LINE_OFFSET_W-1:6]);
        access.exc = page_exc(page);
        access.pa_index = 16'(pa_index_of_va_line(run_line));
        access.min_version = 16'(floor_version[access.pa_index]);
        expected.push_back(access);
        run_start = offset;
        run_line  = address[VA_W-1:LINE_OFFSET_W];
      end
    end
  endtask

  function automatic lth_fetch_req_t make_block(block_spec_t spec);
    lth_fetch_req_t req;
    req = '0;
    req.ptr = next_ptr;
    req.start_va = spec.start_va;
    req.begin_offset = spec.begin_offset;
    req.pred.end_offset = spec.end_offset;
    req.pred.taken = $urandom_range(1, 0) == 1;
    req.pred.br_type = lth_br_type_e'($urandom_range(6, 0));
    req.pred.next_va = spec.start_va + VA_W'(spec.end_offset);
    req.addr_exc = spec.addr_exc;
    return req;
  endfunction

  function automatic block_spec_t stream_block();
    block_spec_t spec;
    int page;
    int unsigned choice;
    bit in_stream;
    page = page_of(stream_pc[VA_W-1:12]);
    in_stream = 1'b0;
    foreach (stream_pages[i]) if (int'(stream_pages[i]) == page) in_stream = 1'b1;
    if (!in_stream || ($urandom_range(99, 0) < stream_taken_percent)) begin
      page = int'(stream_pages[$urandom_range(stream_pages.size()-1, 0)]);
      stream_pc = page_va(page, 2 * $urandom_range(2047, 0));
    end
    spec.start_va = stream_pc;
    spec.begin_offset = '0;
    choice = $urandom_range(99, 0);
    if (choice < 60) spec.end_offset = BLOCK_OFFSET_W'(32);
    else if (choice < 75) spec.end_offset = BLOCK_OFFSET_W'(34);
    else spec.end_offset = BLOCK_OFFSET_W'(2 * $urandom_range(16, 1));
    if ($urandom_range(9, 0) == 0) begin
      spec.begin_offset = BLOCK_OFFSET_W'(2 * $urandom_range(int'(spec.end_offset) / 2 - 1, 0));
    end
    spec.addr_exc = ($urandom_range(999, 0) < stream_addr_exc_permille) ? EXC_PAGE_FAULT : EXC_NONE;
    stream_pc = stream_pc + VA_W'(spec.end_offset);
    return spec;
  endfunction

  // The block to present next: a rewind, a directed block or the stream
  task automatic next_block(output logic valid, output lth_fetch_req_t req);
    block_spec_t spec;
    valid = 1'b0;
    req   = '0;
    if (rewind_pending) begin
      rewind_pending = 1'b0;
      valid = 1'b1;
      req = rewind_req;
    end else if (directed.size() != 0) begin
      spec  = directed.pop_front();
      valid = 1'b1;
      req   = make_block(spec);
    end else if (stream_enable && (stream_pages.size() != 0) && ($urandom_range(9, 0) != 0)) begin
      spec  = stream_block();
      valid = 1'b1;
      req   = make_block(spec);
    end
  endtask

  // Squash in the expected model: drop the accesses the cache held
  task automatic apply_squash();
    expected_access_t kept[$];
    lth_fetch_pos_t   pos;
    squashes++;
    if (trace) begin
      $display("%0d: squash ptr %0d offset %0d delivery_only %0d fencei %0d", cycle,
               squash.pos.ptr, squash.pos.offset, squash.delivery_only, fencei_valid);
    end
    foreach (expected[i]) begin
      pos.ptr = expected[i].ptr;
      pos.offset = expected[i].first_offset;
      if (!pos_squashed(pos, squash.pos)) kept.push_back(expected[i]);
    end
    expected = kept;
    cancel_takes();
  endtask

  // A squash kills the lookup in u1 of every block it reaches, so takes
  // planned for a later cycle are dropped
  function automatic void cancel_takes();
    take_plan_t kept_plans[$];
    lth_fetch_pos_t pos;
    foreach (take_plans[i]) begin
      pos.ptr = take_plans[i].ptr;
      pos.offset = '0;
      if (!(pos_squashed(pos, squash.pos) && (take_plans[i].cycle > cycle))) begin
        kept_plans.push_back(take_plans[i]);
      end
    end
    take_plans = kept_plans;
  endfunction

  // The I-cache hands on no access of a taken block after the take, except
  // those already in its two-entry output queue
  function automatic void mark_taken(int unsigned block_id);
    takes++;
    foreach (expected[i]) begin
      if (expected[i].block_id == block_id) begin
        expected[i].droppable = 1'b1;
        expected[i].handoffs_left = 2'd2;
      end
    end
  endfunction

  function automatic void count_handoff();
    expected_access_t kept[$];
    foreach (expected[i]) begin
      if (expected[i].droppable) begin
        expected[i].handoffs_left--;
        if (expected[i].handoffs_left == '0) begin
          taken_lines_dropped++;
          continue;
        end
      end
      kept.push_back(expected[i]);
    end
    expected = kept;
  endfunction

  function automatic int unsigned expected_required();
    int unsigned count;
    count = 0;
    foreach (expected[i]) if (!expected[i].droppable) count++;
    return count;
  endfunction

  // FTQ restart, one edge ahead of the squash, so that in the squash cycle
  // the FTQ already presents the first block after the squash point (or
  // nothing). A delivery-only squash inside a block fetched recently fetches
  // it again from the squash offset.
  task automatic ftq_restart(lth_fetch_pos_t pos, bit delivery_only);
    lth_fetch_req_t old;
    old = accepted_block[pos.ptr];
    if (delivery_only && (old.ptr == pos.ptr) && ftq_younger(
            next_ptr, pos.ptr
        ) && (pos.offset < old.pred.end_offset) && (old.addr_exc == EXC_NONE)) begin
      rewind_pending = 1'b1;
      rewind_req = old;
      rewind_req.begin_offset = pos.offset;
      next_ptr = pos.ptr + 1'b1;
    end else begin
      rewind_pending = 1'b0;
      next_ptr = (pos.offset == '0) ? pos.ptr : pos.ptr + 1'b1;
    end
    directed.delete();
    if (command_block_valid) begin
      directed.push_back(command_block);
      command_block_valid = 1'b0;
    end
  endtask

  task automatic check_oldest();
    foreach (expected[i]) begin
      if (!expected[i].droppable) begin
        if (!predecode_oldest_valid || ftq_younger(predecode_oldest_ptr, expected[i].ptr)) begin
          tb_error($sformatf("access of block %0d still to come, oldest reported %0s%0d",
                             expected[i].ptr, predecode_oldest_valid ? "" : "none, ",
                             predecode_oldest_ptr));
        end
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Predecode model: check each line access against the expected one
  // ---------------------------------------------------------------------

  // Floor of the presented access's line in the cycle it was first presented
  bit present_held = 1'b0;
  lth_ftq_ptr_t present_ptr;
  logic [BLOCK_OFFSET_W-1:0] present_offset;
  int unsigned present_floor = 0;

  task automatic check_line();
    expected_access_t exp;
    logic [VA_W-1:0] line_base;
    int first_byte;
    int end_byte;
    int low;
    int top;
    bit found;
    bit current;
    while ((expected.size() != 0) && expected[0].droppable && ((expected[0].ptr != line.ptr) ||
           (expected[0].first_offset != line.first_offset) || (expected[0].line_va != line.line_va))) begin
      void'(expected.pop_front());
      taken_lines_dropped++;
    end
    if (expected.size() == 0) begin
      tb_error($sformatf("unexpected line access ptr %0d offset %0d", line.ptr, line.first_offset));
      return;
    end
    exp = expected.pop_front();
    delivered++;
    if (trace) begin
      $display("%0d: line ptr %0d va %h line %h %0d..%0d exc %0d inst %0d set %h way %0d poison %b",
               cycle, line.ptr, line.start_va, line.line_va, line.first_offset, line.last_offset,
               int'(line.exc), line.installed, line.set, line.way, line.poison);
    end
    last_progress = cycle;
    if ((line.ptr != exp.ptr) || (line.start_va != exp.start_va) || (line.pred != exp.pred) ||
        (line.line_va != exp.line_va) || (line.first_offset != exp.first_offset) ||
        (line.last_offset != exp.last_offset) || (line.last_access != exp.last_access) ||
        (line.exc != exp.exc)) begin
      tb_error($sformatf(
               {
                 "line access mismatch: got ptr %0d va %h line %h offsets %0d..%0d ",
                 "last %0d exc %0d, expected ptr %0d va %h line %h offsets %0d..%0d ",
                 "last %0d exc %0d"
               },
               line.ptr,
               line.start_va,
               line.line_va,
               line.first_offset,
               line.last_offset,
               line.last_access,
               int'(line.exc),
               exp.ptr,
               exp.start_va,
               exp.line_va,
               exp.first_offset,
               exp.last_offset,
               exp.last_access,
               int'(exp.exc)
               ));
      return;
    end
    if (exp.exc != EXC_NONE) begin
      if (line.installed) tb_error("faulting access marked installed");
      return;
    end
    if (line.installed) line_way[line.line_va] = int'(line.way);
    if (line.installed && ((line.poison != '0) || (line.set != line.line_va[7:0]))) begin
      tb_error($sformatf(
               "installed access with poison %b or set %h for line %h",
               line.poison,
               line.set,
               line.line_va
               ));
    end

    // Each beat's bytes come from one version between the floor and now
    line_base  = {line.line_va, 6'b0};
    first_byte = int'(line.start_va + VA_W'(line.first_offset) - line_base);
    end_byte   = int'(line.start_va + VA_W'(line.last_offset) - line_base);
    if ((first_byte < 0) || (end_byte > 64) || (first_byte >= end_byte)) begin
      tb_error($sformatf("access bytes %0d..%0d outside line %h", first_byte, end_byte, line.line_va
               ));
      return;
    end
    for (int b = 0; b < 2; b++) begin
      low = (first_byte > 32 * b) ? first_byte : 32 * b;
      top = (end_byte < 32 * (b + 1)) ? end_byte : 32 * (b + 1);
      if (low >= top) continue;
      if (line.poison[b]) begin
        if (!poison_sent[exp.pa_index][b]) begin
          tb_error($sformatf(
                   "poison on beat %0d of line %h that the L2 never poisoned", b, line.line_va));
        end
        continue;
      end
      found   = 1'b0;
      current = 1'b0;
      for (int v = int'(exp.min_version); v <= int'(memory_version[exp.pa_index]); v++) begin
        bit same;
        same = 1'b1;
        for (int k = low; k < top; k++) begin
          if (line.data[8*k+:8] != memory_byte(exp.pa_index, v, k)) same = 1'b0;
        end
        if (same) found = 1'b1;
        if (same && (v >= int'(present_floor))) current = 1'b1;
      end
      // An access first presented after the acknowledge of an invalidation
      // of its line may still carry the old bytes, but not as installed
      if (found && line.installed && !current) begin
        tb_error($sformatf(
                 {
                   "installed access with data from before an acknowledged invalidation: ",
                   "ptr %0d line %h beat %0d, floor %0d when presented"
                 },
                 line.ptr,
                 line.line_va,
                 b,
                 present_floor
                 ));
      end
      if (!found) begin
        tb_error($sformatf(
                 "stale or wrong data: ptr %0d line %h beat %0d bytes %0d..%0d, versions %0d..%0d",
                 line.ptr,
                 line.line_va,
                 b,
                 low,
                 top,
                 exp.min_version,
                 memory_version[exp.pa_index]
                 ));
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Cycle process: checks first, then models, then the next inputs
  // ---------------------------------------------------------------------

  bit first_cycle = 1'b0;
  bit expect_first_accept = 1'b0;
  bit expect_first_inv = 1'b0;

  // Last block taken in a squash cycle, and when its first access came out
  bit bypass_taken = 1'b0;
  lth_fetch_pos_t bypass_pos;
  int unsigned bypass_accept_cycle = 0;
  int unsigned bypass_line_cycle = 0;

  always @(posedge clk) begin
    logic next_valid;
    lth_fetch_req_t next_req;
    logic resp_valid_d;
    lth_l2_resp_t resp_d;
    lth_fetch_pos_t pos;
    invalidation_t inv;
    bit restart;
    cycle++;
    if (rst_n && poison_fill) poison_fill_pulses++;
    if (!rst_n) begin
      first_cycle <= 1'b1;
    end else begin
      // First cycle after reset: a request and an invalidation are taken
      if (first_cycle && expect_first_accept) begin
        if (!(ftq_valid && ftq_ready)) tb_error("FTQ request not taken in the first cycle");
        expect_first_accept = 1'b0;
      end
      if (first_cycle && expect_first_inv) begin
        if (!(inv_valid && inv_ready)) tb_error("invalidation not taken in the first cycle");
        expect_first_inv = 1'b0;
      end
      first_cycle <= 1'b0;
      if (!l2_resp_ready) tb_error("L2 response channel not ready");

      // Invalidation acknowledges, then new invalidations
      if (inv_ack) inv_acknowledged();
      if (inv_valid && inv_ready) begin
        inv = inv_pending.pop_front();
        inv.taken_cycle = cycle;
        inv_taken.push_back(inv);
      end
      if ((inv_taken.size() != 0) && (cycle - inv_taken[0].taken_cycle > inv_limit)) begin
        tb_error($sformatf(
                 "invalidation taken at cycle %0d not acknowledged within %0d cycles",
                 inv_taken[0].taken_cycle,
                 inv_limit
                 ));
        inv_taken[0].taken_cycle = cycle;
      end

      if (bypass_taken && line_valid && (bypass_line_cycle == 0) && (line.ptr == bypass_pos.ptr) &&
          (line.first_offset == bypass_pos.offset)) begin
        bypass_line_cycle = cycle;
      end

      // Every access still to come must be at or after the oldest one the
      // cache reports, because predecode keeps its squash points by it
      check_oldest();

      if (line_valid && !(present_held && (line.ptr == present_ptr) &&
                          (line.first_offset == present_offset))) begin
        int index;
        present_ptr = line.ptr;
        present_offset = line.first_offset;
        index = pa_index_of_va_line(line.line_va);
        present_floor = (index >= 0) ? floor_version[index] : 0;
      end
      present_held = line_valid && !predecode_ready;

      // Take of this cycle, then line accesses unless squashed in this cycle
      if (uc_take_valid) mark_taken(take_id_driven);
      if (line_valid && predecode_ready) begin
        pos.ptr = line.ptr;
        pos.offset = line.first_offset;
        if (!(squash_valid && pos_squashed(pos, squash.pos))) check_line();
        count_handoff();
      end

      // L2 and ITLB
      if (l2_req_valid && l2_req_ready) l2_accept();
      tlb_step();

      // Squash and fence.i of this cycle
      if (squash_valid) apply_squash();
      if (fencei_valid) begin
        fences++;
        for (int i = 0; i < int'(PA_LINES); i++) floor_version[i] = memory_version[i];
      end

      // FTQ handshake. A block taken in a squash cycle is the first one after
      // the squash, so it is expected in full and after the fence.i.
      if (ftq_valid && ftq_ready) begin
        if (trace) begin
          $display("%0d: block ptr %0d va %h begin %0d end %0d exc %0d", cycle, ftq_req.ptr,
                   ftq_req.start_va, ftq_req.begin_offset, ftq_req.pred.end_offset,
                   int'(ftq_req.addr_exc));
        end
        expect_block(ftq_req);
        if ((take_next_delay >= 2) && (ftq_req.begin_offset == '0)) begin
          take_plan_t plan;
          plan.ptr = ftq_req.ptr;
          plan.block_id = block_id_next;
          plan.cycle = cycle + take_next_delay;
          if (plan.cycle <= last_take_cycle) plan.cycle = last_take_cycle + 1;
          last_take_cycle = plan.cycle;
          take_plans.push_back(plan);
          take_next_delay = -1;
        end else if ((take_percent != 0) && (ftq_req.begin_offset == '0) &&
            (ftq_req.addr_exc == EXC_NONE) && ($urandom_range(
                99, 0
            ) < take_percent)) begin
          take_plan_t plan;
          plan.ptr = ftq_req.ptr;
          plan.block_id = block_id_next;
          plan.cycle = cycle + 2 + $urandom_range(2, 0);
          if (plan.cycle <= last_take_cycle) plan.cycle = last_take_cycle + 1;
          last_take_cycle = plan.cycle;
          take_plans.push_back(plan);
        end
        block_id_next++;
        accepted_block[ftq_req.ptr] = ftq_req;
        next_ptr = ftq_req.ptr + 1'b1;
        blocks++;
        if (squash_valid) begin
          bypass_taken = 1'b1;
          bypass_pos.ptr = ftq_req.ptr;
          bypass_pos.offset = ftq_req.begin_offset;
          bypass_accept_cycle = cycle;
          bypass_line_cycle = 0;
        end
      end

      if (line_valid || (expected_required() == 0)) last_progress = cycle;
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        tb_error("watchdog: no line access for too long");
        $display("FAIL: watchdog");
        $fatal(1, "watchdog");
      end
    end

    // Next inputs
    restart = 1'b0;
    while ((take_plans.size() != 0) && (take_plans[0].cycle <= cycle)) begin
      void'(take_plans.pop_front());
    end
    uc_take_valid <= 1'b0;
    if (rst_n && (take_plans.size() != 0) && (take_plans[0].cycle == cycle + 1)) begin
      uc_take_valid <= 1'b1;
      uc_take_ptr   <= take_plans[0].ptr;
      take_id_driven = take_plans[0].block_id;
      void'(take_plans.pop_front());
    end
    if (!rst_n) begin
      l2_resp_valid <= 1'b0;
      squash_valid  <= 1'b0;
      fencei_valid  <= 1'b0;
    end else begin
      l2_step(resp_valid_d, resp_d);
      l2_resp_valid <= resp_valid_d;
      l2_resp <= resp_d;
      squash_valid <= command_squash;
      squash.pos <= command_pos;
      squash.delivery_only <= command_delivery_only;
      fencei_valid <= command_fencei;
      if (command_squash) begin
        restart = 1'b1;
        ftq_restart(command_pos, command_delivery_only);
      end
      command_squash = 1'b0;
      command_fencei = 1'b0;
    end

    // FTQ: hold the block until taken, withdraw it before a squash that
    // covers it
    pos.ptr = ftq_req.ptr;
    pos.offset = ftq_req.begin_offset;
    if (!ftq_valid || (rst_n && ftq_ready) || (restart && pos_squashed(pos, command_pos))) begin
      next_block(next_valid, next_req);
      ftq_valid <= next_valid;
      ftq_req   <= next_req;
    end
    predecode_ready <= $urandom_range(99, 0) < ready_percent;
    l2_req_ready <= $urandom_range(99, 0) < l2_ready_percent;
    // Invalidations: taken ones were popped above, so the head is next
    if (!rst_n || !inv_valid || inv_ready) begin
      if (!inv_paused && (inv_pending.size() != 0)) begin
        inv_valid <= 1'b1;
        inv_line  <= PA_BASE_LINE + LINE_ADDR_W'(inv_pending[0].pa_index);
      end else begin
        inv_valid <= 1'b0;
      end
    end

    // FTQ prefetch: a fixed line, or lines just ahead of the stream
    if (!prefetch_valid || prefetch_ready || ($urandom_range(3, 0) == 0)) begin
      if (prefetch_fixed) begin
        prefetch_valid <= 1'b1;
        prefetch_va <= prefetch_fixed_va;
      end else begin
        prefetch_valid <= stream_enable && ($urandom_range(99, 0) < prefetch_percent);
        prefetch_va <= stream_pc + VA_W'(64 * $urandom_range(4, 1));
      end
    end
  end

  // ---------------------------------------------------------------------
  // Coverage of internal events, read from the design for reporting only
  // ---------------------------------------------------------------------

  typedef enum int {
    COVER_REPLAY,
    COVER_YOUNGER_SENT_BACK,
    COVER_TRANSLATE_WAIT,
    COVER_MSHR_WAIT,
    COVER_ATTACH,
    COVER_DEMAND_ALLOCATE,
    COVER_PREFETCH_ALLOCATE,
    COVER_INSTALL,
    COVER_EVICTION,
    COVER_PROBE_CLEAR,
    COVER_MARKED_TAKE,
    COVER_WAITER_DROPPED,
    COVER_SECOND_DROPPED,
    COVER_OUTPUT_FULL,
    COVER_NOT_INSTALLED,
    COVER_FILL_HELD,
    COVER_SQUASH_TAKE,
    COVER_SQUASH_STRAIGHT,
    COVER_SQUASH_REWIND,
    COVER_PARITY_TAG,
    COVER_PARITY_DATA,
    COVER_PARITY_PROBE,
    COVER_PARITY_PREFETCH,
    COVER_PARITY_SQUASH,
    COVER_PARITY_HOLD,
    COVER_TAKE_INFLIGHT,
    COVER_TAKE_SECOND_ISSUED,
    COVER_TAKE_SKIPPED,
    COVER_TAKE_FILL_WAIT,
    COVER_TAKE_TRANSLATE,
    COVER_PURGE_INTO_SECOND,
    COVER_PURGE_SECOND_CLEAR,
    COVER_PURGE_SECOND_FILL,
    COVER_COUNT
  } cover_e;

  int unsigned cover_count[COVER_COUNT];
  string cover_name[COVER_COUNT] = '{
      "replay after a fill into the set",
      "younger access sent back",
      "f2 waiting for the ITLB",
      "f2 waiting for an MSHR",
      "miss joined an MSHR",
      "demand MSHR allocated",
      "prefetch MSHR allocated",
      "fill installed",
      "valid line evicted",
      "invalidation cleared a way",
      "waiter took a marked line",
      "waiting fetch squashed",
      "second access squashed alone",
      "output queue full",
      "line handed on not installed",
      "filled line held at f2",
      "block taken in a squash cycle",
      "that block issued in the same cycle",
      "rewind taken in its squash cycle",
      "tag error reported",
      "data error reported",
      "error found by a probe read",
      "error found by a prefetch read",
      "error found in a squash cycle",
      "reads held for error reports",
      "taken block dropped in f1 or f2",
      "issued second access of a taken block dropped",
      "taken block passed over at the issue pointer",
      "taken block dropped while waiting for a fill",
      "walk of a taken block dropped, next at f1",
      "hit queued second as its way clears",
      "way of the second entry cleared",
      "way of the second entry refilled"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_lookup.replay) cover_count[COVER_REPLAY]++;
      if (dut.u_lookup.r1_flush) cover_count[COVER_YOUNGER_SENT_BACK]++;
      if (dut.u_lookup.r2_valid_q && (dut.u_lookup.r2_state_q == lth_icache_pkg::F2_TRANSLATE)) begin
        cover_count[COVER_TRANSLATE_WAIT]++;
      end
      if (dut.u_lookup.r2_valid_q && (dut.u_lookup.r2_state_q == lth_icache_pkg::F2_ALLOCATE)) begin
        cover_count[COVER_MSHR_WAIT]++;
      end
      if (dut.lookup_mshr_attach_f2) cover_count[COVER_ATTACH]++;
      if (dut.lookup_mshr_allocate_f2) cover_count[COVER_DEMAND_ALLOCATE]++;
      if (dut.u_mshr.allocate_prefetch != '0) cover_count[COVER_PREFETCH_ALLOCATE]++;
      if (dut.mshr_all_install_valid) cover_count[COVER_INSTALL]++;
      if (dut.arrays_all_evict_valid) cover_count[COVER_EVICTION]++;
      if (dut.probe_parity_clear_valid) cover_count[COVER_PROBE_CLEAR]++;
      if (dut.mshr_lookup_ready_f2 && !dut.lookup_mshr_drop_f2 &&
          dut.u_mshr.marked_q[dut.u_mshr.waiter_index]) begin
        cover_count[COVER_MARKED_TAKE]++;
      end
      if (dut.lookup_mshr_drop_f2) cover_count[COVER_WAITER_DROPPED]++;
      if (dut.u_fetch_queue.entry_kill_second != '0) cover_count[COVER_SECOND_DROPPED]++;
      if (dut.u_lookup.out_valid_q[1]) cover_count[COVER_OUTPUT_FULL]++;
      if (line_valid && predecode_ready && !line.installed && (line.exc == EXC_NONE)) begin
        cover_count[COVER_NOT_INSTALLED]++;
      end
      if (dut.u_lookup.fill_capture) cover_count[COVER_FILL_HELD]++;
      if (squash_valid && ftq_valid && ftq_ready) begin
        cover_count[COVER_SQUASH_TAKE]++;
        if (squash.delivery_only && (ftq_req.ptr == squash.pos.ptr) &&
            (ftq_req.begin_offset == squash.pos.offset) && (squash.pos.offset != '0)) begin
          cover_count[COVER_SQUASH_REWIND]++;
        end
      end
      if (squash_valid && dut.u_fetch_queue.incoming_issue) cover_count[COVER_SQUASH_STRAIGHT]++;
      if (tag_err_valid) cover_count[COVER_PARITY_TAG]++;
      if (data_err_valid) cover_count[COVER_PARITY_DATA]++;
      if (dut.parity_all_fail_ways != '0) begin
        if (dut.u_inv_probe.compare_valid_q) cover_count[COVER_PARITY_PROBE]++;
        if (dut.u_prefetch.compare_valid_q) cover_count[COVER_PARITY_PREFETCH]++;
        if (squash_valid) cover_count[COVER_PARITY_SQUASH]++;
      end
      if (dut.parity_arrays_read_hold) cover_count[COVER_PARITY_HOLD]++;
      if ((dut.u_lookup.r1_valid_q &&
           dut.queue_lookup_drop[dut.u_lookup.r1_access_q.slot[lth_icache_pkg::IC_BQ_IDX_W-1:0]]) ||
          (dut.u_lookup.r2_valid_q &&
           dut.queue_lookup_drop[dut.u_lookup.r2_access_q.slot[lth_icache_pkg::IC_BQ_IDX_W-1:0]])) begin
        cover_count[COVER_TAKE_INFLIGHT]++;
        if ((dut.u_lookup.r1_valid_q && dut.u_lookup.r1_access_q.second &&
             dut.queue_lookup_drop[dut.u_lookup.r1_access_q.slot[lth_icache_pkg::IC_BQ_IDX_W-1:0]]) ||
            (dut.u_lookup.r2_valid_q && dut.u_lookup.r2_access_q.second &&
             dut.queue_lookup_drop[dut.u_lookup.r2_access_q.slot[lth_icache_pkg::IC_BQ_IDX_W-1:0]])) begin
          cover_count[COVER_TAKE_SECOND_ISSUED]++;
        end
      end
      if (dut.u_lookup.r2_valid_q && (dut.u_lookup.r2_state_q == lth_icache_pkg::F2_FILL) &&
          dut.queue_lookup_drop[dut.u_lookup.r2_access_q.slot[lth_icache_pkg::IC_BQ_IDX_W-1:0]]) begin
        cover_count[COVER_TAKE_FILL_WAIT]++;
      end
      if (dut.u_lookup.r2_valid_q && (dut.u_lookup.r2_state_q == lth_icache_pkg::F2_TRANSLATE) &&
          dut.queue_lookup_drop[dut.u_lookup.r2_access_q.slot[lth_icache_pkg::IC_BQ_IDX_W-1:0]] &&
          dut.u_lookup.r1_valid_q && !dut.u_lookup.r1_kill) begin
        cover_count[COVER_TAKE_TRANSLATE]++;
      end
      if (dut.u_fetch_queue.issue_pending &&
          (dut.u_fetch_queue.issue_at != dut.u_fetch_queue.issue_q)) begin
        cover_count[COVER_TAKE_SKIPPED]++;
      end
      if (dut.u_lookup.deliver_hit && dut.u_lookup.out_load[1] && dut.parity_all_clear_valid &&
          (dut.parity_all_clear_set == dut.u_lookup.r2_set) &&
          ((dut.parity_all_clear_ways & dut.u_lookup.way_hit) != '0)) begin
        cover_count[COVER_PURGE_INTO_SECOND]++;
      end
      if (dut.u_lookup.out_valid_q[1] && dut.u_lookup.out_line_q[1].installed) begin
        if (dut.parity_all_clear_valid &&
            (dut.parity_all_clear_set == dut.u_lookup.out_line_q[1].set) &&
            dut.parity_all_clear_ways[dut.u_lookup.out_line_q[1].way]) begin
          cover_count[COVER_PURGE_SECOND_CLEAR]++;
        end
        if (dut.mshr_all_install_valid &&
            (dut.mshr_all_install_set == dut.u_lookup.out_line_q[1].set) &&
            (dut.arrays_mshr_install_way == dut.u_lookup.out_line_q[1].way)) begin
          cover_count[COVER_PURGE_SECOND_FILL]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Parity model: flips made through the RAM backdoor or by injection, each
  // to be reported once with its class, set and way
  // ---------------------------------------------------------------------

  // Stored tag word: spare bits 11:0, data parity 27:12, tag 63:28 and the
  // word's own parity bit 64. Data bit b of a line sits in half b / 256.
  localparam int unsigned TAG_STORED_BITS = 65;
  localparam int unsigned HALF_BITS = 256;
  localparam int unsigned REPORT_GRACE = 2;

  typedef struct {
    lth_array_e  array;
    int unsigned set;
    int unsigned way;
    int unsigned made_cycle;
    int unsigned overwritten_cycle;
  } flip_t;

  flip_t flips[$];
  int unsigned flips_made = 0;
  int unsigned tag_reports = 0;
  int unsigned data_reports = 0;
  int unsigned last_report_cycle = 0;
  int unsigned tag_done_pulses = 0;
  int unsigned data_done_pulses = 0;
  int unsigned random_flip_permille = 0;
  int line_way[logic [VA_W-LINE_OFFSET_W-1:0]];

  task automatic take_report(lth_array_e array, lth_err_report_t report);
    int unsigned set;
    int unsigned way;
    int found;
    set = int'(report.location[9:2]);
    way = int'(report.location[1:0]);
    if ((report.array != array) || !report.corrected || (report.location[15:10] != '0)) begin
      tb_error($sformatf(
               "malformed report: class %0d location %h corrected %0d",
               int'(report.array),
               report.location,
               report.corrected
               ));
    end
    found = -1;
    foreach (flips[i]) begin
      if ((found < 0) && (flips[i].array == array) && (flips[i].set == set) &&
          (flips[i].way == way)) begin
        found = i;
      end
    end
    if (trace) $display("%0d: report class %0d set %h way %0d", cycle, int'(array), set, way);
    if (found < 0) begin
      tb_error(
          $sformatf(
          "report of class %0d for set %h way %0d, where nothing was flipped", int'(array), set, way
          ));
    end else begin
      flips.delete(found);
    end
    last_report_cycle = cycle;
    if (array == ARRAY_IC_TAG) tag_reports++;
    else data_reports++;
  endtask

  // A fill rewrites the word, so its flip may only be reported by a read
  // that came before
  always @(posedge clk) begin
    if (rst_n) begin
      if (tag_err_valid) take_report(ARRAY_IC_TAG, tag_err);
      if (data_err_valid) take_report(ARRAY_IC_DATA, data_err);
      if (tag_inject_done) tag_done_pulses++;
      if (data_inject_done) data_done_pulses++;
      for (int i = flips.size() - 1; i >= 0; i--) begin
        if ((flips[i].overwritten_cycle != 0) &&
            (cycle > flips[i].overwritten_cycle + REPORT_GRACE)) begin
          flips.delete(i);
        end
      end
      if (dut.mshr_all_install_valid) begin
        foreach (flips[i]) begin
          if ((flips[i].set == int'(dut.mshr_all_install_set)) &&
              (flips[i].way == int'(dut.arrays_mshr_install_way)) &&
              (flips[i].overwritten_cycle == 0)) begin
            flips[i].overwritten_cycle = cycle;
          end
        end
      end
    end
  end

  task automatic flip_tag(int unsigned set, int unsigned way, int unsigned bit_index);
    case (way)
      0: dut.u_arrays.g_way[0].u_tag_ram.backdoor_flip(set, bit_index);
      1: dut.u_arrays.g_way[1].u_tag_ram.backdoor_flip(set, bit_index);
      2: dut.u_arrays.g_way[2].u_tag_ram.backdoor_flip(set, bit_index);
      default: dut.u_arrays.g_way[3].u_tag_ram.backdoor_flip(set, bit_index);
    endcase
  endtask

  task automatic flip_data(int unsigned set, int unsigned way, int unsigned bit_index);
    int unsigned b;
    b = bit_index % HALF_BITS;
    case (way * 2 + bit_index / HALF_BITS)
      0: dut.u_arrays.g_way[0].g_half[0].u_data_ram.backdoor_flip(set, b);
      1: dut.u_arrays.g_way[0].g_half[1].u_data_ram.backdoor_flip(set, b);
      2: dut.u_arrays.g_way[1].g_half[0].u_data_ram.backdoor_flip(set, b);
      3: dut.u_arrays.g_way[1].g_half[1].u_data_ram.backdoor_flip(set, b);
      4: dut.u_arrays.g_way[2].g_half[0].u_data_ram.backdoor_flip(set, b);
      5: dut.u_arrays.g_way[2].g_half[1].u_data_ram.backdoor_flip(set, b);
      6: dut.u_arrays.g_way[3].g_half[0].u_data_ram.backdoor_flip(set, b);
      default: dut.u_arrays.g_way[3].g_half[1].u_data_ram.backdoor_flip(set, b);
    endcase
  endtask

  function automatic bit flip_pending(int unsigned set, int unsigned way);
    foreach (flips[i]) begin
      if ((flips[i].set == set) && (flips[i].way == way)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A flip the cache must report, once a read of the word finds it
  task automatic expect_flip(lth_array_e array, int unsigned set, int unsigned way);
    flip_t flip;
    flip.array = array;
    flip.set = set;
    flip.way = way;
    flip.made_cycle = cycle;
    flip.overwritten_cycle = 0;
    flips.push_back(flip);
    flips_made++;
  endtask

  task automatic make_flip(lth_array_e array, int unsigned set, int unsigned way,
                           int unsigned bit_index);
    if (trace) begin
      $display("%0d: flip class %0d set %h way %0d bit %0d", cycle, int'(array), set, way,
               bit_index);
    end
    if (array == ARRAY_IC_TAG) flip_tag(set, way, bit_index);
    else flip_data(set, way, bit_index);
    expect_flip(array, set, way);
  endtask

  // Random traffic: a flip in a valid way of one of a few random sets, with
  // no flip pending in that way
  always @(negedge clk) begin
    if (rst_n && (random_flip_permille != 0) && ($urandom_range(
            999, 0
        ) < random_flip_permille)) begin
      int unsigned set;
      int unsigned way;
      bit chosen;
      chosen = 1'b0;
      for (int k = 0; k < 16 && !chosen; k++) begin
        set = $urandom_range(IC_SETS - 1, 0);
        way = $urandom_range(IC_WAYS - 1, 0);
        chosen = dut.u_arrays.valid_q[set][way] && !flip_pending(set, way);
      end
      if (chosen) begin
        if ($urandom_range(1, 0) == 0) begin
          make_flip(ARRAY_IC_TAG, set, way, $urandom_range(TAG_STORED_BITS - 1, 0));
        end else begin
          make_flip(ARRAY_IC_DATA, set, way, $urandom_range(LINE_BITS - 1, 0));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && trace) begin
      $display(
          "%s",
          $sformatf(
              {"%0d: queue head %0d issue %0d.%0d tail %0d rw %0d:%0d.%0d dn %0d:%0d.%0d",
               " | f0 %0d/%0d ptr %0d.%0d | f1 %0d ptr %0d.%0d | f2 %0d st %0d ptr %0d.%0d | out %b",
               " | fill %0d probe %0d"}, cycle, dut.u_fetch_queue.head_q, dut.u_fetch_queue.issue_q,
                dut.u_fetch_queue.issue_second_q, dut.u_fetch_queue.tail_q,
                dut.lookup_queue_rewind_valid, dut.lookup_queue_rewind_slot,
                dut.lookup_queue_rewind_second, dut.lookup_queue_done_valid,
                dut.lookup_queue_done_slot, dut.lookup_queue_done_second, dut.queue_lookup_valid_f0,
                dut.arrays_lookup_grant_f0, dut.queue_lookup_access_f0.ptr,
                dut.queue_lookup_access_f0.first_offset, dut.u_lookup.r1_valid_q,
                dut.u_lookup.r1_access_q.ptr, dut.u_lookup.r1_access_q.first_offset,
                dut.u_lookup.r2_valid_q, dut.u_lookup.r2_state_q, dut.u_lookup.r2_access_q.ptr,
                dut.u_lookup.r2_access_q.first_offset, dut.u_lookup.out_valid_q,
                dut.mshr_all_install_valid, dut.probe_arrays_read_request));
    end
  end

  // ---------------------------------------------------------------------
  // Sequencer helpers (run at the falling edge)
  // ---------------------------------------------------------------------

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_quiet();
    int unsigned start;
    start = cycle;
    while (ftq_valid || (directed.size() != 0) || (expected_required() != 0) || !l2_idle() ||
           (inv_pending.size() != 0) || (inv_taken.size() != 0) || inv_valid || line_valid ||
           (take_plans.size() != 0)) begin
      @(negedge clk);
      if (cycle - start > 20 * WATCHDOG_CYCLES) begin
        $display("FAIL: drain did not finish (expected %0d, pending inv %0d)", expected.size(),
                 inv_pending.size());
        $fatal(1, "drain");
      end
    end
    wait_cycles(4);
    // Accesses of taken blocks that the cache left out
    foreach (expected[i]) if (expected[i].droppable) taken_lines_dropped++;
    expected.delete();
  endtask

  task automatic fetch_block(logic [VA_W-1:0] start_va, int unsigned begin_offset,
                             int unsigned end_offset, lth_exc_e addr_exc = EXC_NONE);
    block_spec_t spec;
    spec.start_va = start_va;
    spec.begin_offset = BLOCK_OFFSET_W'(begin_offset);
    spec.end_offset = BLOCK_OFFSET_W'(end_offset);
    spec.addr_exc = addr_exc;
    directed.push_back(spec);
  endtask

  // Expected accesses that the squash of this cycle, if any, leaves. A new
  // squash is placed among these, as the back end never names a position
  // that was already squashed.
  function automatic void live_accesses(ref expected_access_t live[$]);
    lth_fetch_pos_t pos;
    live.delete();
    foreach (expected[i]) begin
      pos.ptr = expected[i].ptr;
      pos.offset = expected[i].first_offset;
      if (!(squash_valid && pos_squashed(pos, squash.pos))) live.push_back(expected[i]);
    end
  endfunction

  // Squash everything in flight, optionally with fence.i
  task automatic squash_all(bit with_fencei);
    lth_fetch_pos_t   pos;
    expected_access_t live[$];
    live_accesses(live);
    if (live.size() != 0) begin
      pos.ptr = live[0].ptr;
    end else if (ftq_valid) begin
      pos.ptr = ftq_req.ptr;
    end else begin
      pos.ptr = next_ptr;
    end
    pos.offset = '0;
    command_pos = pos;
    command_delivery_only = 1'b0;
    command_squash = 1'b1;
    command_fencei = with_fencei;
    wait_cycles(2);
  endtask

  task automatic random_squash();
    lth_fetch_pos_t pos;
    expected_access_t live[$];
    int pick;
    live_accesses(live);
    if (live.size() != 0) begin
      pick = $urandom_range(live.size() - 1, 0);
      pos.ptr = live[pick].ptr;
      pos.offset = BLOCK_OFFSET_W'(2 * $urandom_range(17, 0));
    end else begin
      pos.ptr = next_ptr;
      pos.offset = '0;
    end
    command_pos = pos;
    command_delivery_only = $urandom_range(1, 0) == 1;
    command_squash = 1'b1;
    command_fencei = $urandom_range(19, 0) == 0;
  endtask

  task automatic apply_reset(bit first_cycle_traffic);
    resets++;
    @(negedge clk);
    rst_n = 1'b0;
    // Models restart with the cache: nothing in flight, memory kept
    expected.delete();
    directed.delete();
    take_plans.delete();
    l2_reset();
    inv_pending.delete();
    inv_taken.delete();
    rewind_pending = 1'b0;
    tlb_walk = '{default: 0};
    tlb_fault_ready = '0;
    for (int i = 0; i < int'(PA_LINES); i++) floor_version[i] = memory_version[i];
    flips.delete();
    wait_cycles(3);
    poison_fills_sent  = 0;
    poison_fill_pulses = 0;
    if (first_cycle_traffic) begin
      fetch_block(page_va(1, 0), 0, 32);
      store_line(64, 1'b1);
      expect_first_accept = 1'b1;
      expect_first_inv = 1'b1;
      wait_cycles(1);
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Directed scenarios
  // ---------------------------------------------------------------------

  // Warm a few pages, then fetch them again: no L2 request the second time
  task automatic test_hits();
    int unsigned requests_before;
    $display("test: hits and misses");
    for (int pass = 0; pass < 2; pass++) begin
      requests_before = l2_requests;
      for (int page = 2; page < 4; page++) begin
        for (int offset = 0; offset < 4096; offset += 32) fetch_block(page_va(page, offset), 0, 32);
      end
      wait_quiet();
      if ((pass == 1) && (l2_requests != requests_before)) begin
        tb_error($sformatf(
                 "second pass over warm lines made %0d L2 requests", l2_requests - requests_before
                 ));
      end
    end
  endtask

  // Hit latency from the FTQ handshake to the output, and hit throughput
  int unsigned first_accept_cycle = 0;
  int unsigned first_line_cycle = 0;
  int unsigned last_line_cycle = 0;
  bit measure = 1'b0;

  always @(posedge clk) begin
    if (rst_n && measure) begin
      if (ftq_valid && ftq_ready && (first_accept_cycle == 0)) first_accept_cycle = cycle;
      if (line_valid && (first_line_cycle == 0)) first_line_cycle = cycle;
      if (line_valid && predecode_ready) last_line_cycle = cycle;
    end
  end

  task automatic test_pipeline();
    int unsigned saved_ready;
    int unsigned span;
    $display("test: hit latency and throughput");
    for (int offset = 0; offset < 2048; offset += 32) fetch_block(page_va(3, offset), 0, 32);
    wait_quiet();
    saved_ready   = ready_percent;
    ready_percent = 100;
    wait_cycles(2);
    first_accept_cycle = 0;
    first_line_cycle = 0;
    measure = 1'b1;
    for (int offset = 0; offset < 2048; offset += 32) fetch_block(page_va(3, offset), 0, 32);
    wait_quiet();
    measure = 1'b0;
    ready_percent = saved_ready;
    span = last_line_cycle - first_line_cycle + 1;
    $display("measure: hit latency %0d cycles from the FTQ handshake, 64 hits in %0d cycles",
             first_line_cycle - first_accept_cycle, span);
    if (first_line_cycle - first_accept_cycle != 3) tb_error("hit latency is not 3 cycles");
    if (span > 66) tb_error("hits are not handed on one a cycle");
  endtask

  int unsigned bypass_cases = 0;

  // Wrong-path blocks in flight (hits, or a miss waiting at f2 with hits
  // behind it, up to a full fetch queue), predecode stalled or not, then a
  // squash whose first block is presented in the squash cycle. That block
  // must be taken and issued at once, so its first line access is out 3
  // cycles later like any hit. The missing line is the last of its page, so
  // no next-line prefetch fill takes the RAM port. With probe set, an
  // invalidation is taken in the cycle before the squash, so its first tag
  // read meets the first access.
  task automatic bypass_case(string name, bit stall, bit wrong_miss, int unsigned wrong_hits,
                             int unsigned squash_offset, bit delivery_only, block_spec_t next,
                             bit probe = 1'b0);
    int unsigned saved_ready;
    lth_fetch_pos_t pos;
    int unsigned start;
    logic [VA_W-1:0] probe_va;
    saved_ready   = ready_percent;
    ready_percent = stall ? 0 : 100;
    if (wrong_miss) begin
      fetch_block(page_va(27, 4096 - 64 * (bypass_cases + 1)), 0, 32);
    end
    for (int k = 0; k < int'(wrong_hits); k++) fetch_block(page_va(26, 32 * k), 0, 32);
    start = cycle;
    while ((cycle - start < 8) || (!wrong_miss && (directed.size() != 0))) @(negedge clk);
    if (expected.size() == 0) begin
      tb_error($sformatf("bypass case %s: nothing left in flight to squash", name));
      ready_percent = saved_ready;
      return;
    end
    if (probe) begin
      probe_va = page_va(30, 64 * bypass_cases);
      store_line(pa_index_of_va_line(probe_va[VA_W-1:6]), 1'b1);
      @(negedge clk);
    end
    pos.ptr = expected[0].ptr;
    pos.offset = BLOCK_OFFSET_W'(squash_offset);
    bypass_taken = 1'b0;
    command_pos = pos;
    command_delivery_only = delivery_only;
    command_block = next;
    command_block_valid = !delivery_only;
    command_squash = 1'b1;
    command_fencei = 1'b0;
    @(negedge clk);
    @(negedge clk);
    ready_percent = 100;
    wait_quiet();
    ready_percent = saved_ready;
    bypass_cases++;
    if (!bypass_taken) begin
      tb_error($sformatf("bypass case %s: no block taken in the squash cycle", name));
    end else if (bypass_line_cycle == 0) begin
      tb_error($sformatf("bypass case %s: the block taken in the squash cycle never came out", name
               ));
    end else if (bypass_line_cycle - bypass_accept_cycle != 3) begin
      tb_error($sformatf(
               "bypass case %s: first line access %0d cycles after the squash, not 3",
               name,
               bypass_line_cycle - bypass_accept_cycle
               ));
    end
  endtask

  task automatic test_squash_bypass();
    block_spec_t next;
    $display("test: first block after a squash, in the squash cycle");
    for (int offset = 0; offset < 512; offset += 32) fetch_block(page_va(26, offset), 0, 32);
    wait_quiet();
    next.start_va = page_va(26, 256);
    next.begin_offset = '0;
    next.end_offset = BLOCK_OFFSET_W'(32);
    next.addr_exc = EXC_NONE;
    // Squash at offset 0: the new block reuses the squashed entry
    bypass_case("whole entry", 1'b0, 1'b0, 5, 0, 1'b0, next);
    bypass_case("whole entry, stalled", 1'b1, 1'b0, 5, 0, 1'b0, next);
    bypass_case("whole entry, miss at f2", 1'b0, 1'b1, 2, 0, 1'b0, next);
    bypass_case("fetch queue full of wrong path", 1'b0, 1'b1, 6, 0, 1'b0, next);
    bypass_case("mid-block, stalled", 1'b1, 1'b0, 5, 10, 1'b0, next);
    // Delivery-only squash: the same entry again from the squash offset
    bypass_case("rewind", 1'b0, 1'b0, 5, 12, 1'b1, next);
    bypass_case("rewind, stalled", 1'b1, 1'b0, 5, 12, 1'b1, next);
    bypass_case("whole entry, stalled, probe reading", 1'b1, 1'b0, 5, 0, 1'b0, next, 1'b1);
    next.start_va = page_va(26, 64 - 12);
    bypass_case("line crossing", 1'b1, 1'b0, 5, 0, 1'b0, next);
    bypass_case("line crossing, probe reading", 1'b1, 1'b0, 5, 0, 1'b0, next, 1'b1);
    next.start_va = page_va(26, 300);
    next.addr_exc = EXC_PAGE_FAULT;
    bypass_case("address fault", 1'b0, 1'b1, 2, 0, 1'b0, next);
  endtask

  // Wrong-path misses whose fills complete around a redirect to a warm line.
  // The last miss is in the redirect line's set, and its install can land
  // while the redirect's access is in f1 or f2. The redirect's block is taken
  // in the squash cycle, and its line must still come out 3 cycles later.
  logic [IC_SET_W-1:0] watch_set = '0;
  int unsigned watch_install_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && dut.mshr_all_install_valid && (dut.mshr_all_install_set == watch_set)) begin
      watch_install_cycle = cycle;
    end
  end

  task automatic test_redirect_fills();
    int unsigned saved_ready;
    int unsigned start;
    int unsigned reached;
    int index;
    logic [VA_W-1:0] target_va;
    logic [VA_W-1:0] wrong_va[3];
    block_spec_t next;
    lth_fetch_pos_t pos;
    $display("test: redirect to a hit as wrong-path fills complete");
    saved_ready = ready_percent;
    ready_percent = 100;
    reached = 0;
    for (int round = 0; round < 12; round++) begin
      // Pages 42 and 46 share their set bits
      target_va   = page_va(42, 128 * round);
      wrong_va[0] = page_va(43, 2048 + 128 * round);
      wrong_va[1] = page_va(44, 2048 + 128 * round);
      wrong_va[2] = page_va(46, 128 * round);
      fetch_block(target_va, 0, 32);
      wait_quiet();

      // Each miss is held at the L2 and squashed once it is sent
      for (int k = 0; k < 3; k++) begin
        index = pa_index_of_va_line(wrong_va[k][VA_W-1:6]);
        l2_hold_index = index;
        fetch_block(wrong_va[k], 0, 32);
        start = cycle;
        while ((l2_hold_index >= 0) && (cycle - start < 200)) @(negedge clk);
        if (l2_hold_index >= 0) begin
          tb_error($sformatf("redirect fills round %0d: miss %0d never sent", round, k));
          l2_hold_index = -1;
        end
        squash_all(1'b0);
      end
      wait_cycles(l2_latency + 20);

      // Release the beats, then redirect a few cycles later
      watch_set = lth_icache_pkg::line_set(target_va[VA_W-1:6]);
      watch_install_cycle = 0;
      l2_release = 1'b1;
      wait_cycles(round % 6);
      pos.ptr = ftq_valid ? ftq_req.ptr : next_ptr;
      pos.offset = '0;
      next.start_va = target_va;
      next.begin_offset = '0;
      next.end_offset = BLOCK_OFFSET_W'(32);
      next.addr_exc = EXC_NONE;
      bypass_taken = 1'b0;
      command_pos = pos;
      command_delivery_only = 1'b0;
      command_block = next;
      command_block_valid = 1'b1;
      command_squash = 1'b1;
      command_fencei = 1'b0;
      @(negedge clk);
      @(negedge clk);
      wait_quiet();

      if ((watch_install_cycle > bypass_accept_cycle) &&
          (watch_install_cycle - bypass_accept_cycle <= 2)) begin
        reached++;
      end
      if (!bypass_taken || (bypass_line_cycle == 0)) begin
        tb_error($sformatf("redirect fills round %0d: the redirect's block never came out", round));
      end else if (bypass_line_cycle - bypass_accept_cycle != 3) begin
        tb_error($sformatf(
                 "redirect fills round %0d: first line access %0d cycles after the squash, not 3",
                 round,
                 bypass_line_cycle - bypass_accept_cycle
                 ));
      end
    end
    ready_percent = saved_ready;
    $display("stats: %0d of 12 redirects met an install into their set in f1 or f2", reached);
    if (reached == 0) tb_error("no redirect met an install into its set in f1 or f2");
  endtask

  // A squash every other cycle while invalidations keep arriving. Each
  // squash's first accesses go ahead of the probe's tag reads, but the
  // acknowledge must still come within the specification's bound.
  task automatic test_probe_squash_storm();
    int unsigned stop;
    int unsigned acks_before;
    int unsigned squashes_before;
    logic [VA_W-1:0] va;
    $display("test: invalidations under a squash every other cycle");
    for (int page = 20; page < 22; page++) begin
      for (int offset = 0; offset < 4096; offset += 32) fetch_block(page_va(page, offset), 0, 32);
    end
    wait_quiet();
    stream_pages.delete();
    stream_pages.push_back(20);
    stream_pages.push_back(21);
    stream_pc = page_va(20, 0);
    stream_enable = 1'b1;
    ready_percent = 100;
    inv_limit = INV_ACK_LIMIT;
    inv_ack_max = 0;
    acks_before = inv_acks;
    squashes_before = squashes;
    stop = cycle + 2000;
    while (cycle < stop) begin
      @(negedge clk);
      if (cycle % 2 == 0) begin
        random_squash();
        command_fencei = 1'b0;
      end
      if (inv_pending.size() == 0) begin
        va = page_va(20 + $urandom_range(1, 0), 64 * $urandom_range(63, 0));
        store_line(pa_index_of_va_line(va[VA_W-1:6]), 1'b1);
      end
    end
    stream_enable = 1'b0;
    wait_quiet();
    inv_limit = ACK_BOUND;
    ready_percent = 85;
    $display("stats: %0d squashes, %0d invalidations, acknowledge at most %0d cycles",
             squashes - squashes_before, inv_acks - acks_before, inv_ack_max);
    if (inv_acks - acks_before < 50) tb_error("too few invalidations under the squashes");
  endtask

  // Micro-op cache touches that meet a fill or a fetch hit of one set. While
  // enabled, both touches name touch_meet_set with the ways the sequencer
  // chose, in exactly the cycles in which a fill installs into that set or a
  // fetch hits in it.
  bit touch_meet = 1'b0;
  logic [IC_SET_W-1:0] touch_meet_set = '0;
  logic [IC_WAY_W-1:0] touch_meet_way[2];
  int unsigned touch_meets = 0;
  logic touch_event;

  assign touch_event = touch_meet &&
      ((dut.mshr_all_install_valid && (dut.mshr_all_install_set == touch_meet_set)) ||
       (dut.lookup_arrays_touch_f2 && (dut.lookup_arrays_set_f2 == touch_meet_set)));
  assign uc_touch_valid = {2{touch_event}};
  assign uc_touch_set[0] = touch_meet_set;
  assign uc_touch_set[1] = touch_meet_set;
  assign uc_touch_way[0] = touch_meet_way[0];
  assign uc_touch_way[1] = touch_meet_way[1];

  always @(posedge clk) begin
    if (rst_n && touch_event) touch_meets++;
  end

  // Tree pseudo-LRU of one set: bit 0 points at the older pair, bits 1 and
  // 2 at the older way of pairs 0 and 1
  function automatic logic [2:0] model_touch(logic [2:0] state, int way);
    logic [2:0] next;
    next = state;
    next[0] = way < 2;
    if (way < 2) next[1] = way == 0;
    else next[2] = way == 2;
    return next;
  endfunction

  function automatic int model_victim(logic [2:0] state);
    if (state[0]) return state[2] ? 3 : 2;
    return state[1] ? 1 : 0;
  endfunction

  // One fill or hit of way in the touch set, met by the two micro-op cache
  // touches of the ways in the other pair. The model applies the micro-op
  // cache's start line, then its spill line, then the fill or hit.
  task automatic touch_step(logic [VA_W-1:0] va, int way, ref logic [2:0] state);
    int unsigned meets_before;
    touch_meet_way[0] = IC_WAY_W'(way ^ 2);
    touch_meet_way[1] = IC_WAY_W'(way ^ 3);
    meets_before = touch_meets;
    touch_meet = 1'b1;
    fetch_block(va, 0, 32);
    wait_quiet();
    touch_meet = 1'b0;
    if (touch_meets != meets_before + 1) begin
      tb_error($sformatf(
               "touch step at %h: %0d meeting cycles, not 1", va, touch_meets - meets_before));
    end
    state = model_touch(model_touch(model_touch(state, way ^ 2), way ^ 3), way);
  endtask

  // Six lines of one set: four fill the empty set, a fifth and a sixth
  // evict the ways the model picks, with a hit in between. Which four lines
  // stay tells the order in which the touches were applied.
  task automatic test_plru_touches();
    logic [VA_W-1:0] va[6];
    int way_line[4];
    int victim;
    int index;
    int unsigned requests_before;
    bit present;
    logic [2:0] state;
    $display("test: micro-op cache touches meeting fills and hits in one set");
    for (int k = 0; k < 6; k++) va[k] = page_va(16 + 4 * k, 2048);
    touch_meet_set = va[0][13:6];
    squash_all(1'b1);
    wait_quiet();
    state = '0;
    for (int k = 0; k < 4; k++) begin
      touch_step(va[k], k, state);
      way_line[k] = k;
    end
    victim = model_victim(state);
    touch_step(va[4], victim, state);
    way_line[victim] = 4;
    index = pa_index_of_va_line(va[way_line[3]][VA_W-1:6]);
    requests_before = request_count[index];
    touch_step(va[way_line[3]], 3, state);
    if (request_count[index] != requests_before) tb_error("touch step hit missed");
    victim = model_victim(state);
    touch_step(va[5], victim, state);
    way_line[victim] = 5;
    $display("model: set %0d holds lines %0d %0d %0d %0d", touch_meet_set, way_line[0],
             way_line[1], way_line[2], way_line[3]);
    // Lines the model keeps first, since their hits evict nothing
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < 6; k++) begin
        present = 1'b0;
        foreach (way_line[w]) if (way_line[w] == k) present = 1'b1;
        if (present != (pass == 0)) continue;
        index = pa_index_of_va_line(va[k][VA_W-1:6]);
        requests_before = request_count[index];
        fetch_block(va[k], 0, 32);
        wait_quiet();
        if (present && (request_count[index] != requests_before)) begin
          tb_error($sformatf("line %0d of the touch set was evicted", k));
        end
        if (!present && (request_count[index] == requests_before)) begin
          tb_error($sformatf("line %0d of the touch set was kept", k));
        end
      end
    end
  endtask

  // Blocks across lines and pages, including into a faulting page
  task automatic test_crossing();
    $display("test: line and page crossings");
    for (int k = 0; k < 40; k++) begin
      fetch_block(page_va(5, 64 * $urandom_range(62, 0) + 2 * $urandom_range(31, 16)), 0,
                  2 * $urandom_range(17, 1));
    end
    fetch_block(page_va(6, 4096 - 20), 0, 34);
    fetch_block(page_va(6, 4096 - 2), 0, 32);
    fetch_block(page_va(PAGE_FAULT_PAGE - 1, 4096 - 16), 0, 32);
    fetch_block(page_va(PAGE_FAULT_PAGE - 1, 4096 - 30), 4, 34);
    fetch_block(page_va(ACCESS_FAULT_PAGE, 4096 - 10), 0, 20);
    fetch_block(page_va(7, 100), 0, 32, EXC_PAGE_FAULT);
    fetch_block(page_va(7, 4096 - 8), 2, 30, EXC_ACCESS_FAULT);
    wait_quiet();
  endtask

  // A fetch waits on a fill whose beats were read before a store; the
  // invalidation marks it, the waiter takes the old line once, and the
  // next fetch after the acknowledge gets the new line
  task automatic test_invalidation_race();
    int index;
    int unsigned requests_before;
    int unsigned acks;
    logic [VA_W-1:0] va;
    $display("test: invalidation racing a fill");
    va = page_va(9, 128);
    index = pa_index_of_va_line(va[VA_W-1:6]);
    l2_hold_index = index;
    fetch_block(va, 0, 32);
    while (!l2_held_captured()) @(negedge clk);
    acks = inv_acks;
    store_line(index, 1'b1);
    while (inv_acks == acks) @(negedge clk);
    wait_cycles(5);
    l2_release = 1'b1;
    wait_quiet();
    requests_before = request_count[index];
    fetch_block(page_va(9, 128), 0, 32);
    wait_quiet();
    if (request_count[index] != requests_before + 1) begin
      tb_error("a marked fill was installed");
    end
  endtask

  // One physical line in three alias sets, then an invalidation
  task automatic test_alias_invalidation();
    int index;
    logic [VA_W-1:0] va;
    $display("test: invalidation of a line in several alias sets");
    va = page_va(ALIAS_TARGET, 512);
    index = pa_index_of_va_line(va[VA_W-1:6]);
    fetch_block(page_va(ALIAS_TARGET, 512), 0, 32);
    fetch_block(page_va(ALIAS_FIRST + 1, 512), 0, 32);
    fetch_block(page_va(ALIAS_FIRST + 2, 512), 0, 32);
    fetch_block(page_va(ALIAS_FIRST + 3, 512), 0, 32);
    wait_quiet();
    fetch_block(page_va(ALIAS_FIRST + 1, 512), 0, 32);
    fetch_block(page_va(ALIAS_FIRST + 2, 512), 0, 32);
    wait_quiet();
    store_line(index, 1'b1);
    wait_quiet();
    fetch_block(page_va(ALIAS_TARGET, 512), 0, 32);
    fetch_block(page_va(ALIAS_FIRST + 1, 512), 0, 32);
    fetch_block(page_va(ALIAS_FIRST + 2, 512), 0, 32);
    fetch_block(page_va(ALIAS_FIRST + 3, 512), 0, 32);
    wait_quiet();
  endtask

  // Prefetch of X outstanding with old data, invalidation marks it, fence.i,
  // then a fetch of X: it must not join the marked MSHR
  task automatic test_marked_prefetch();
    int index;
    logic [VA_W-1:0] va;
    int unsigned requests_before;
    $display("test: late miss after a marked prefetch and fence.i");
    va = page_va(11, 1024);
    index = pa_index_of_va_line(va[VA_W-1:6]);
    fetch_block(page_va(11, 0), 0, 32);
    wait_quiet();
    l2_hold_index = index;
    prefetch_fixed_va = va;
    prefetch_fixed = 1'b1;
    while (!l2_held_captured()) @(negedge clk);
    prefetch_fixed = 1'b0;
    wait_cycles(20);
    store_line(index, 1'b1);
    while (inv_pending.size() != 0 || inv_taken.size() != 0) @(negedge clk);
    squash_all(1'b1);
    // Old beats are released after a while, so a fetch that wrongly joined
    // the marked MSHR shows up as stale data rather than a hang
    requests_before = request_count[index];
    fetch_block(va, 0, 32);
    wait_cycles(80);
    l2_release = 1'b1;
    wait_quiet();
    if (request_count[index] != requests_before + 1)
      tb_error("late miss did not send a fresh request");
    requests_before = request_count[index];
    fetch_block(va, 0, 32);
    wait_quiet();
    if (request_count[index] != requests_before) tb_error("fresh fill was not installed");
  endtask

  // Demand fill in flight with old data, store without invalidation yet,
  // fence.i, then a fetch of the same line needs the new data
  task automatic test_fencei_fill();
    int index;
    logic [VA_W-1:0] va;
    $display("test: fence.i with a fill in flight");
    va = page_va(12, 2048);
    index = pa_index_of_va_line(va[VA_W-1:6]);
    l2_hold_index = index;
    fetch_block(va, 0, 32);
    while (!l2_held_captured()) @(negedge clk);
    inv_paused = 1'b1;
    store_line(index, 1'b1);
    squash_all(1'b1);
    fetch_block(va, 0, 32);
    fetch_block(va + VA_W'(32), 0, 32);
    wait_cycles(80);
    l2_release = 1'b1;
    inv_paused = 1'b0;
    wait_quiet();
    fetch_block(va, 0, 32);
    wait_quiet();
  endtask

  // Poisoned beat: reported with the line, never installed
  task automatic test_poison();
    int index;
    logic [VA_W-1:0] va;
    int unsigned requests_before;
    $display("test: poisoned fill");
    va = page_va(13, 256);
    index = pa_index_of_va_line(va[VA_W-1:6]);
    l2_force_poison_index = index;
    l2_force_poison = 2'b10;
    fetch_block(va + VA_W'(16), 0, 32);
    wait_quiet();
    if (poison_sent[index] != 2'b10) tb_error("forced poison was not sent");
    requests_before = request_count[index];
    fetch_block(va, 0, 32);
    wait_quiet();
    if (request_count[index] != requests_before + 1) tb_error("poisoned line was installed");
    requests_before = request_count[index];
    fetch_block(va, 0, 32);
    wait_quiet();
    if (request_count[index] != requests_before) tb_error("clean refill was not installed");
  endtask

  // A block waiting at f2 for its walk is taken while the next block, on a
  // resident page, sits at f1. The f1 access had no ITLB answer of its own in
  // that cycle, so it must go back to the queue rather than move on with the
  // empty answer, which names physical page 0.
  task automatic test_take_translate();
    logic [VA_W-1:0] va;
    $display("test: take of a block waiting for its walk");
    fetch_block(page_va(5, 0), 0, 32);
    wait_quiet();
    for (int delay = 2; delay < 5; delay++) begin
      for (int page = 20; page < 24; page++) begin
        va = page_va(page, 64 * delay);
        tlb_resident[page] = 1'b0;
        take_next_delay = delay;
        fetch_block(va, 0, 32);
        fetch_block(page_va(5, 64 * delay), 0, 32);
        fetch_block(page_va(5, 64 * delay + 32), 0, 32);
        wait_quiet();
      end
    end
  endtask

  // Squash a fetch that waits on its MSHR, go on, and find the line filled
  task automatic test_squash_miss();
    int index;
    logic [VA_W-1:0] va;
    int unsigned requests_before;
    $display("test: squash in mid-miss");
    va = page_va(14, 3072);
    index = pa_index_of_va_line(va[VA_W-1:6]);
    fetch_block(page_va(2, 0), 0, 32);
    wait_quiet();
    l2_hold_index = index;
    fetch_block(va, 0, 32);
    while (!l2_held_captured()) @(negedge clk);
    squash_all(1'b0);
    fetch_block(page_va(2, 0), 0, 32);
    fetch_block(page_va(2, 32), 0, 32);
    while (expected.size() != 0 || directed.size() != 0 || ftq_valid) @(negedge clk);
    l2_release = 1'b1;
    wait_quiet();
    requests_before = request_count[index];
    fetch_block(va, 0, 32);
    wait_quiet();
    if (request_count[index] != requests_before) tb_error("squashed miss did not install its line");
  endtask

  // A miss in another alias set reaches f2 in the completion cycle of a
  // prefetch of its line: it may not join that MSHR, so it sends a fresh
  // request. The held beats are released so that beat 1 arrives just as the
  // demand access, issued in the same cycle, gets to f2.
  task automatic test_fill_cycle_miss();
    int index;
    logic [VA_W-1:0] va;
    int unsigned requests_before;
    $display("test: miss in the completion cycle of a fill of its line");
    fetch_block(page_va(ALIAS_FIRST + 1, 0), 0, 32);
    fetch_block(page_va(ALIAS_FIRST + 2, 0), 0, 32);
    wait_quiet();
    va = page_va(ALIAS_FIRST + 1, 1600);
    index = pa_index_of_va_line(va[VA_W-1:6]);
    l2_hold_index = index;
    prefetch_fixed_va = va;
    prefetch_fixed = 1'b1;
    while (!l2_held_captured()) @(negedge clk);
    prefetch_fixed = 1'b0;
    wait_cycles(20);
    requests_before = request_count[index];
    fetch_block(page_va(ALIAS_FIRST + 2, 1600), 0, 32);
    l2_release = 1'b1;
    wait_quiet();
    if (request_count[index] != requests_before + 1) begin
      tb_error("a miss in a fill's completion cycle did not send a fresh request");
    end
  endtask

  // The output queue is full when a fill completes, so f2 keeps the line
  task automatic test_fill_backpressure();
    int unsigned saved_ready;
    $display("test: fill completing into a full output");
    fetch_block(page_va(2, 256), 0, 32);
    wait_quiet();
    saved_ready   = ready_percent;
    ready_percent = 0;
    wait_cycles(2);
    fetch_block(page_va(2, 256), 0, 32);
    fetch_block(page_va(2, 288), 0, 32);
    fetch_block(page_va(24, 512), 0, 32);
    wait_cycles(l2_latency + 60);
    ready_percent = saved_ready;
    wait_quiet();
  endtask

  // A hit waits in the second entry of the output queue behind a stalled
  // head while an invalidation of its line is taken and acknowledged.
  // Predecode sees it only after the acknowledge, so it must not be
  // installed. The fetch is started from 7 cycles before the store to 3
  // after it, so that the hit is queued in the cycle its way clears or waits
  // there when the clear comes. Its set is the first that the probe reads.
  task automatic test_purge_held_probe();
    int unsigned saved_ready;
    int unsigned set;
    int way;
    int index;
    int unsigned acks;
    logic [VA_W-1:0] head_va;
    logic [VA_W-1:0] held_va;
    int unsigned into_before;
    int unsigned clear_before;
    $display("test: invalidation of an access held behind the head");
    into_before = cover_count[COVER_PURGE_INTO_SECOND];
    clear_before = cover_count[COVER_PURGE_SECOND_CLEAR];
    head_va = page_va(3, 2048);
    held_va = page_va(4, 768);
    index = pa_index_of_va_line(held_va[VA_W-1:6]);
    saved_ready = ready_percent;
    for (int lead = 7; lead >= -3; lead--) begin
      warm_line(head_va, set, way);
      warm_line(held_va, set, way);
      ready_percent = 0;
      wait_cycles(2);
      fetch_block(head_va, 0, 32);
      while (!line_valid) @(negedge clk);
      acks = inv_acks;
      if (lead >= 0) begin
        fetch_block(held_va, 0, 32);
        wait_cycles(lead);
        store_line(index, 1'b1);
      end else begin
        store_line(index, 1'b1);
        wait_cycles(-lead);
        fetch_block(held_va, 0, 32);
      end
      while (inv_acks == acks) @(negedge clk);
      wait_cycles(8);
      ready_percent = 100;
      wait_quiet();
    end
    ready_percent = saved_ready;
    if ((cover_count[COVER_PURGE_INTO_SECOND] == into_before) ||
        (cover_count[COVER_PURGE_SECOND_CLEAR] == clear_before)) begin
      tb_error("the sweep missed a clear of the held access's way");
    end
  endtask

  // The same with the held line's way refilled: prefetches of seven other
  // lines of its set fill every way, then its line is invalidated, which
  // finds no copy left to clear
  task automatic test_purge_held_fill();
    int unsigned saved_ready;
    int unsigned set;
    int way;
    int index;
    int fill_index;
    int unsigned acks;
    logic [VA_W-1:0] head_va;
    logic [VA_W-1:0] held_va;
    logic [VA_W-1:0] fill_va;
    int unsigned fill_before;
    $display("test: eviction of an access held behind the head");
    fill_before = cover_count[COVER_PURGE_SECOND_FILL];
    head_va = page_va(3, 2048);
    held_va = page_va(16, 1536);
    index = pa_index_of_va_line(held_va[VA_W-1:6]);
    saved_ready = ready_percent;
    warm_line(head_va, set, way);
    warm_line(held_va, set, way);
    ready_percent = 0;
    wait_cycles(2);
    fetch_block(head_va, 0, 32);
    fetch_block(held_va, 0, 32);
    wait_cycles(12);
    for (int k = 1; k <= 7; k++) begin
      int unsigned requests_before;
      fill_va = page_va(16 + 4 * k, 1536);
      fill_index = pa_index_of_va_line(fill_va[VA_W-1:6]);
      acks = inv_acks;
      store_line(fill_index, 1'b1);
      while (inv_acks == acks) @(negedge clk);
      requests_before = request_count[fill_index];
      tlb_resident[16+4*k] = 1'b1;
      prefetch_fixed_va = fill_va;
      prefetch_fixed = 1'b1;
      for (int t = 0; (t < 500) && (request_count[fill_index] == requests_before); t++) begin
        @(negedge clk);
      end
      prefetch_fixed = 1'b0;
      if (request_count[fill_index] == requests_before) begin
        tb_error($sformatf("prefetch of line %h made no request", fill_va[VA_W-1:6]));
      end
      while (!l2_idle()) @(negedge clk);
      wait_cycles(4);
    end
    acks = inv_acks;
    store_line(index, 1'b1);
    while (inv_acks == acks) @(negedge clk);
    wait_cycles(8);
    ready_percent = 100;
    wait_quiet();
    ready_percent = saved_ready;
    if (cover_count[COVER_PURGE_SECOND_FILL] == fill_before) begin
      tb_error("no fill took the held access's way");
    end
  endtask

  // Six lines of one set, twice round: every fill after the fourth evicts
  task automatic test_evictions();
    $display("test: evictions from one set");
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < 6; k++) fetch_block(page_va(16 + 4 * k, 1024 + 8), 0, 32);
      wait_quiet();
    end
  endtask

  // Three prefetches and a squashed demand miss hold every MSHR, so the
  // next miss has to wait for one to free
  task automatic test_mshr_full();
    int index;
    logic [VA_W-1:0] va;
    int unsigned saved_latency;
    $display("test: miss with every MSHR busy");
    fetch_block(page_va(4, 0), 0, 32);
    wait_quiet();
    saved_latency = l2_latency;
    l2_latency = 150;
    for (int k = 1; k <= 3; k++) begin
      va = page_va(4, 1024 * k);
      index = pa_index_of_va_line(va[VA_W-1:6]);
      prefetch_fixed_va = va;
      prefetch_fixed = 1'b1;
      while (request_count[index] == 0) @(negedge clk);
      prefetch_fixed = 1'b0;
      wait_cycles(4);
    end
    va = page_va(15, 64);
    index = pa_index_of_va_line(va[VA_W-1:6]);
    fetch_block(va, 0, 32);
    while (request_count[index] == 0) @(negedge clk);
    wait_cycles(2);
    squash_all(1'b0);
    l2_latency = saved_latency;
    fetch_block(page_va(15, 2048), 0, 32);
    wait_quiet();
  endtask

  // Fetch a line twice, so that the second access hits and names its way
  task automatic warm_line(logic [VA_W-1:0] va, output int unsigned set, output int way);
    logic [VA_W-LINE_OFFSET_W-1:0] line_va;
    line_va = va[VA_W-1:LINE_OFFSET_W];
    line_way.delete(line_va);
    fetch_block({line_va, 6'b0}, 0, 32);
    fetch_block({line_va, 6'b0}, 0, 32);
    wait_quiet();
    set = int'(line_va[IC_SET_W-1:0]);
    way = line_way.exists(line_va) ? line_way[line_va] : -1;
    if (way < 0) tb_error($sformatf("line %h was never handed on as installed", line_va));
  endtask

  // Reports and L2 requests that a step must add, and every flip answered
  task automatic expect_counts(string name, int unsigned tag_before, int unsigned data_before,
                               int unsigned tag_added, int unsigned data_added, int index,
                               int unsigned requests_before, int unsigned requests_added);
    if ((tag_reports != tag_before + tag_added) || (data_reports != data_before + data_added)) begin
      tb_error($sformatf(
               "%s: %0d tag and %0d data reports, expected %0d and %0d",
               name,
               tag_reports - tag_before,
               data_reports - data_before,
               tag_added,
               data_added
               ));
    end
    if ((index >= 0) && (request_count[index] != requests_before + requests_added)) begin
      tb_error($sformatf(
               "%s: %0d L2 requests for the line, expected %0d",
               name,
               request_count[index] - requests_before,
               requests_added
               ));
    end
  endtask

  task automatic expect_no_flips(string name);
    if (flips.size() != 0) begin
      tb_error($sformatf(
               "%s: %0d flips never reported, the first at set %h way %0d",
               name,
               flips.size(),
               flips[0].set,
               flips[0].way
               ));
      flips.delete();
    end
  endtask

  // One flip in a warm line, then a fetch of the bytes given: a flip the
  // read covers is reported, the line refetched and the refill hit again
  task automatic fetch_flip_case(string name, logic [VA_W-1:0] line_base, lth_array_e array,
                                 int unsigned bit_index, int unsigned first_byte,
                                 int unsigned end_byte, bit covered);
    int unsigned set;
    int way;
    int index;
    int unsigned tag_before;
    int unsigned data_before;
    int unsigned requests_before;
    warm_line(line_base, set, way);
    if (way < 0) return;
    index = pa_index_of_va_line(line_base[VA_W-1:LINE_OFFSET_W]);
    @(negedge clk);
    make_flip(array, set, way, bit_index);
    tag_before = tag_reports;
    data_before = data_reports;
    requests_before = request_count[index];
    fetch_block(line_base + VA_W'(first_byte), 0, end_byte - first_byte);
    wait_quiet();
    expect_counts(name, tag_before, data_before, covered && (array == ARRAY_IC_TAG),
                  covered && (array == ARRAY_IC_DATA), index, requests_before, covered);
    if (!covered) begin
      flips.delete();
      squash_all(1'b1);
      return;
    end
    expect_no_flips(name);
    requests_before = request_count[index];
    fetch_block(line_base, 0, 32);
    fetch_block(line_base + VA_W'(32), 0, 32);
    wait_quiet();
    expect_counts({name, ", refill"}, tag_before, data_before, array == ARRAY_IC_TAG,
                  array == ARRAY_IC_DATA, index, requests_before, 0);
  endtask

  task automatic test_parity_fetch();
    int unsigned tag_bits[6] = '{0, 12, 27, 28, 63, 64};
    $display("test: parity errors found by fetch lookups");
    foreach (tag_bits[k]) begin
      fetch_flip_case($sformatf("tag bit %0d", tag_bits[k]), page_va(30, 64 * k), ARRAY_IC_TAG,
                      tag_bits[k], 0, 32, 1'b1);
    end
    for (int k = 0; k < 6; k++) begin
      int unsigned bit_index;
      bit_index = (k < 3) ? $urandom_range(HALF_BITS - 1, 0) :
          HALF_BITS + $urandom_range(HALF_BITS - 1, 0);
      fetch_flip_case($sformatf("data bit %0d", bit_index), page_va(31, 64 * k), ARRAY_IC_DATA,
                      bit_index, (k < 3) ? 0 : 32, (k < 3) ? 32 : 64, 1'b1);
    end
    // Both halves by an access that crosses the middle of the line
    fetch_flip_case("data bit 300, crossing access", page_va(31, 64 * 6), ARRAY_IC_DATA, 300, 20,
                    44, 1'b1);
    // A half the access does not read is not checked, and the line hits
    fetch_flip_case("data bit in the other half", page_va(31, 64 * 7), ARRAY_IC_DATA,
                    HALF_BITS + 17, 0, 32, 1'b0);
    fetch_flip_case("data bit in the other half", page_va(31, 64 * 8), ARRAY_IC_DATA, 40, 32, 64,
                    1'b0);
  endtask

  // Several failing ways of one set in one read, each reported in turn while
  // the reads wait
  task automatic test_parity_ways();
    int unsigned set;
    int way[4];
    int index;
    int unsigned tag_before;
    int unsigned data_before;
    int unsigned requests_before;
    $display("test: several failing ways in one set");
    squash_all(1'b1);
    for (int k = 0; k < 4; k++) warm_line(page_va(32 + 4 * k, 512), set, way[k]);
    for (int k = 0; k < 4; k++) if (way[k] < 0) return;
    @(negedge clk);
    make_flip(ARRAY_IC_TAG, set, way[1], 40);
    make_flip(ARRAY_IC_TAG, set, way[2], 64);
    make_flip(ARRAY_IC_DATA, set, way[3], 7);
    make_flip(ARRAY_IC_DATA, set, way[0], 9);
    tag_before = tag_reports;
    data_before = data_reports;
    index = pa_index_of_va_line(page_va(32, 512) >> LINE_OFFSET_W);
    requests_before = request_count[index];
    // A fetch of way 0's line reads every way of the set
    fetch_block(page_va(32, 512), 0, 32);
    for (int k = 0; k < 12; k++) fetch_block(page_va(3, 32 * k), 0, 32);
    wait_quiet();
    expect_counts("four failing ways", tag_before, data_before, 2, 2, index, requests_before, 1);
    expect_no_flips("four failing ways");

    // Two failing ways in each of the four alias sets of a line, which an
    // invalidation probe reads back to back
    squash_all(1'b1);
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < 2; j++) begin
        warm_line(page_va(40 + k + 4 * j, 128), set, way[j]);
        if (way[j] < 0) return;
      end
      @(negedge clk);
      make_flip(ARRAY_IC_TAG, set, way[0], 29);
      make_flip(ARRAY_IC_TAG, set, way[1], 64);
    end
    tag_before  = tag_reports;
    data_before = data_reports;
    store_line(pa_index_of_va_line(page_va(20, 128) >> LINE_OFFSET_W), 1'b1);
    wait_quiet();
    expect_counts("four alias sets of two failing ways", tag_before, data_before, 8, 0, -1, 0, 0);
    expect_no_flips("four alias sets of two failing ways");
  endtask

  // Tag errors found by the invalidation probe and by a prefetch tag read
  task automatic test_parity_probe_prefetch();
    int unsigned set;
    int way;
    int index;
    int other;
    int unsigned tag_before;
    int unsigned requests_before;
    logic [VA_W-1:0] va;
    $display("test: parity errors found by probes and prefetches");
    // An invalidation of another line whose alias sets include this one
    va = page_va(33, 1024);
    warm_line(va, set, way);
    if (way < 0) return;
    index = pa_index_of_va_line(va[VA_W-1:LINE_OFFSET_W]);
    other = pa_index_of_va_line(page_va(41, 1024) >> LINE_OFFSET_W);
    @(negedge clk);
    make_flip(ARRAY_IC_TAG, set, way, 50);
    tag_before = tag_reports;
    store_line(other, 1'b1);
    wait_quiet();
    expect_counts("probe", tag_before, data_reports, 1, 0, -1, 0, 0);
    expect_no_flips("probe");
    requests_before = request_count[index];
    fetch_block(va, 0, 32);
    wait_quiet();
    expect_counts("probe, refetch", tag_before, data_reports, 1, 0, index, requests_before, 1);

    // A prefetch of the failing line itself sends its request at once
    va = page_va(34, 1024);
    warm_line(va, set, way);
    if (way < 0) return;
    index = pa_index_of_va_line(va[VA_W-1:LINE_OFFSET_W]);
    @(negedge clk);
    make_flip(ARRAY_IC_TAG, set, way, 30);
    tag_before = tag_reports;
    requests_before = request_count[index];
    prefetch_fixed_va = va;
    prefetch_fixed = 1'b1;
    while (request_count[index] == requests_before) @(negedge clk);
    prefetch_fixed = 1'b0;
    wait_quiet();
    expect_counts("prefetch", tag_before, data_reports, 1, 0, index, requests_before, 1);
    expect_no_flips("prefetch");
    fetch_block(va, 0, 32);
    wait_quiet();
    expect_counts("prefetch, fetch", tag_before, data_reports, 1, 0, index, requests_before, 1);
  endtask

  // A squash at every distance from the fetch of a failing line, among
  // them one in the cycle the error is found: the error is reported once,
  // and the line is refetched by the next fetch after the squash or by the
  // one that found it
  task automatic test_parity_squash();
    int unsigned set;
    int way;
    int index;
    int unsigned tag_before;
    int unsigned data_before;
    int unsigned requests_before;
    logic [VA_W-1:0] va;
    lth_array_e array;
    $display("test: parity errors around a squash");
    for (int k = 0; k < 12; k++) begin
      va = page_va(35 + k / 6, 64 * (k % 6) + 2048);
      array = (k % 2 == 0) ? ARRAY_IC_TAG : ARRAY_IC_DATA;
      warm_line(va, set, way);
      if (way < 0) return;
      index = pa_index_of_va_line(va[VA_W-1:LINE_OFFSET_W]);
      @(negedge clk);
      make_flip(array, set, way, (array == ARRAY_IC_TAG) ? 33 : 3);
      tag_before = tag_reports;
      data_before = data_reports;
      requests_before = request_count[index];
      fetch_block(va, 0, 32);
      for (int j = 1; j < 4; j++) fetch_block(page_va(3, 32 * j), 0, 32);
      wait_cycles(k / 2);
      squash_all(1'b0);
      fetch_block(va, 0, 32);
      wait_quiet();
      expect_counts($sformatf("squash %0d cycles after the fetch", k / 2), tag_before, data_before,
                    array == ARRAY_IC_TAG, array == ARRAY_IC_DATA, -1, 0, 0);
      expect_no_flips("squash");
      if (request_count[index] == requests_before) begin
        tb_error("squash case: the failing line was never refetched");
      end
    end
  endtask

  // Recovery time: from the cycle the error is found (the cycle before its
  // report) to the refetched line at the output, with three prefetches
  // holding their MSHRs and a squashed demand miss holding the fourth
  int unsigned recovery_max = 0;

  task automatic recovery_case(string name, bit mshrs_busy);
    int unsigned set;
    int way;
    int index;
    int unsigned found_cycle;
    int unsigned line_cycle;
    int unsigned saved_jitter;
    int unsigned saved_transit;
    int unsigned saved_ready;
    int unsigned saved_latency;
    int unsigned data_before;
    logic [VA_W-1:0] va;
    logic [VA_W-1:0] target_va;
    va = page_va(37, 4096 - 64);
    warm_line(va, set, way);
    if (way < 0) return;
    index = pa_index_of_va_line(va[VA_W-1:LINE_OFFSET_W]);
    saved_jitter = l2_jitter;
    saved_transit = l2_transit_max;
    saved_ready = ready_percent;
    l2_jitter = 0;
    l2_transit_max = 0;
    ready_percent = 100;
    saved_latency = l2_latency;
    if (mshrs_busy) begin
      // Prefetches translate only pages the ITLB holds
      fetch_block(page_va(38, 0), 0, 32);
      wait_quiet();
      l2_latency = 150;
      for (int k = 1; k <= 3; k++) begin
        target_va = page_va(38, 1024 * k);
        prefetch_fixed_va = target_va;
        prefetch_fixed = 1'b1;
        while (request_count[pa_index_of_va_line(
            target_va>>LINE_OFFSET_W
        )] == 0) begin
          @(negedge clk);
        end
        prefetch_fixed = 1'b0;
        wait_cycles(4);
      end
      l2_latency = saved_latency;
      fetch_block(page_va(39, 4096 - 64), 0, 32);
      while (request_count[pa_index_of_va_line(
          page_va(39, 4096-64)>>LINE_OFFSET_W
      )] == 0) begin
        @(negedge clk);
      end
      wait_cycles(2);
      squash_all(1'b0);
    end
    data_before = data_reports;
    make_flip(ARRAY_IC_DATA, set, way, 200);
    fetch_block(va, 0, 32);
    while (data_reports == data_before) @(negedge clk);
    found_cycle = last_report_cycle - 1;
    while (!(line_valid && (line.line_va == va[VA_W-1:LINE_OFFSET_W]))) @(negedge clk);
    line_cycle = cycle;
    wait_quiet();
    l2_jitter = saved_jitter;
    l2_transit_max = saved_transit;
    ready_percent = saved_ready;
    $display("measure: recovery %s, %0d cycles from detection to the refetched line", name,
             line_cycle - found_cycle);
    if (line_cycle - found_cycle > recovery_max) recovery_max = line_cycle - found_cycle;
    if (line_cycle - found_cycle > RECOVERY_LIMIT) begin
      tb_error(
          $sformatf(
          "recovery %s took %0d cycles, over %0d", name, line_cycle - found_cycle, RECOVERY_LIMIT));
    end
  endtask

  // Injection through the RAS port: arm is held until done, as the register
  // bank does. One flip per arm, done once, and nothing when arm falls first.
  task automatic inject_arm(lth_array_e array, int unsigned bit_index);
    @(negedge clk);
    inject.arm = 1'b1;
    inject.array = array;
    inject.bit_index = 10'(bit_index);
  endtask

  task automatic injection_case(string name, lth_array_e array, int unsigned bit_index,
                                bit flips_word, int page);
    logic [VA_W-1:0] va;
    int index;
    int unsigned done_before;
    int unsigned tag_before;
    int unsigned data_before;
    int unsigned requests_before;
    int unsigned start;
    // The last line of a page, so no next-line prefetch fills first
    va = page_va(page, 4096 - 64);
    index = pa_index_of_va_line(va[VA_W-1:LINE_OFFSET_W]);
    done_before = (array == ARRAY_IC_TAG) ? tag_done_pulses : data_done_pulses;
    inject_arm(array, bit_index);
    wait_cycles(3);
    if (((array == ARRAY_IC_TAG) ? tag_done_pulses : data_done_pulses) != done_before) begin
      tb_error($sformatf("%s: done before any fill", name));
    end
    // Done follows the fill's write, and arm falls the cycle after, as the
    // bank drops it
    fetch_block(va, 0, 32);
    start = cycle;
    while (((array == ARRAY_IC_TAG) ? tag_done_pulses : data_done_pulses) == done_before) begin
      @(negedge clk);
      if (cycle - start > 400) begin
        tb_error($sformatf("%s: no done pulse", name));
        break;
      end
    end
    inject = '0;
    if (flips_word) expect_flip(array, int'(va[LINE_OFFSET_W+IC_SET_W-1:LINE_OFFSET_W]), 0);
    wait_quiet();
    if (((array == ARRAY_IC_TAG) ? tag_done_pulses : data_done_pulses) != done_before + 1) begin
      tb_error($sformatf(
               "%s: %0d done pulses",
               name,
               ((array == ARRAY_IC_TAG) ? tag_done_pulses : data_done_pulses) - done_before
               ));
    end
    tag_before = tag_reports;
    data_before = data_reports;
    requests_before = request_count[index];
    fetch_block(va, 0, 32);
    fetch_block(va + VA_W'(32), 0, 32);
    wait_quiet();
    expect_counts(name, tag_before, data_before, flips_word && (array == ARRAY_IC_TAG),
                  flips_word && (array == ARRAY_IC_DATA), index, requests_before, flips_word);
    expect_no_flips(name);
  endtask

  task automatic test_injection();
    int unsigned done_before;
    $display("test: error injection");
    // The victim is way 0 of an empty set after a fence.i
    squash_all(1'b1);
    injection_case("tag parity bit", ARRAY_IC_TAG, TAG_STORED_BITS - 1, 1'b1, 20);
    squash_all(1'b1);
    injection_case("tag bit", ARRAY_IC_TAG, 45, 1'b1, 21);
    squash_all(1'b1);
    injection_case("data bit in half 0", ARRAY_IC_DATA, 5, 1'b1, 22);
    squash_all(1'b1);
    injection_case("data bit in half 1", ARRAY_IC_DATA, 511, 1'b1, 23);
    squash_all(1'b1);
    injection_case("tag bit past the word", ARRAY_IC_TAG, TAG_STORED_BITS, 1'b0, 24);
    squash_all(1'b1);
    injection_case("data bit past the line", ARRAY_IC_DATA, LINE_BITS, 1'b0, 25);
    // Arm cancelled before any fill: no done, and the next fill is clean
    done_before = tag_done_pulses;
    inject_arm(ARRAY_IC_TAG, 40);
    wait_cycles(5);
    inject = '0;
    wait_cycles(2);
    squash_all(1'b1);
    injection_case("after a cancelled arm", ARRAY_IC_DATA, LINE_BITS + 1, 1'b0, 26);
    if (tag_done_pulses != done_before) tb_error("done pulse for a cancelled injection");
    // Another class armed: no flip here
    squash_all(1'b1);
    inject_arm(ARRAY_ITLB, 3);
    fetch_block(page_va(29, 4096 - 128), 0, 32);
    wait_quiet();
    inject = '0;
    fetch_block(page_va(29, 4096 - 128), 0, 32);
    wait_quiet();
    if (tag_done_pulses != done_before) tb_error("done pulse for another class");
    expect_no_flips("another class");
  endtask

  function automatic bit flip_listed(flip_t flip);
    foreach (flips[i]) begin
      if ((flips[i].array == flip.array) && (flips[i].set == flip.set) &&
          (flips[i].way == flip.way)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Flips left after random traffic whose way is still valid must be found
  // by the next read that checks them: an invalidation probe of another line
  // with the same alias sets for a tag flip, a fetch of both halves of the
  // line for a data flip (its tag word is intact and names the line)
  task automatic sweep_flips();
    flip_t left[$];
    bit listed[$];
    int unsigned tag_before;
    int unsigned data_before;
    int unsigned expected_tag;
    int unsigned expected_data;
    logic [TAG_STORED_BITS-1:0] word;
    logic [PPN_W-1:0] ppn;
    int page;
    logic [VA_W-1:0] va;
    foreach (flips[i]) begin
      if ((flips[i].overwritten_cycle == 0) && dut.u_arrays.valid_q[flips[i].set][flips[i].way]) begin
        left.push_back(flips[i]);
      end
    end
    flips.delete();
    tag_before = tag_reports;
    data_before = data_reports;
    expected_tag = 0;
    expected_data = 0;
    foreach (left[i]) listed.push_back(1'b0);
    foreach (left[i]) begin
      // A flip expected earlier is done once reported, and its way may
      // already hold a new line
      if (listed[i] ? !flip_listed(left[i]) : !dut.u_arrays.valid_q[left[i].set][left[i].way]) begin
        continue;
      end
      // One read of the set can find every flip left in it, so they are all
      // expected before the first read
      foreach (left[j]) begin
        if (listed[j] || (left[j].set != left[i].set)) continue;
        if (!dut.u_arrays.valid_q[left[j].set][left[j].way]) continue;
        listed[j] = 1'b1;
        flips.push_back(left[j]);
        if (left[j].array == ARRAY_IC_TAG) expected_tag++;
        else expected_data++;
      end
      if (left[i].array == ARRAY_IC_TAG) begin
        store_line(int'(left[i].set % LINES_PER_PAGE), 1'b1);
      end else begin
        case (left[i].way)
          0: word = dut.u_arrays.g_way[0].u_tag_ram.backdoor_read(left[i].set);
          1: word = dut.u_arrays.g_way[1].u_tag_ram.backdoor_read(left[i].set);
          2: word = dut.u_arrays.g_way[2].u_tag_ram.backdoor_read(left[i].set);
          default: word = dut.u_arrays.g_way[3].u_tag_ram.backdoor_read(left[i].set);
        endcase
        ppn  = PPN_W'(word[63:28]);
        page = int'(ppn) - int'(VPN_BASE);
        // Identity pages keep the set's two alias bits, and the aliased page
        // is reached through the alias page that has them
        if (page == int'(ALIAS_TARGET)) page = int'(ALIAS_FIRST) + int'(left[i].set / 64);
        va = page_va(page, 64 * (left[i].set % 64));
        fetch_block(va, 0, 32);
        fetch_block(va + VA_W'(32), 0, 32);
      end
      wait_quiet();
    end
    expect_counts("flips left after random traffic", tag_before, data_before, expected_tag,
                  expected_data, -1, 0, 0);
    expect_no_flips("flips left after random traffic");
    $display("stats: %0d tag and %0d data flips left in valid ways after random traffic",
             expected_tag, expected_data);
  endtask

  // Random traffic with squashes, fence.i, stores, backpressure and resets
  task automatic test_random(int unsigned length, bit with_resets);
    int unsigned stop;
    $display("test: random traffic for %0d cycles", length);
    stream_pages.delete();
    // The last page is left out, so no block runs past the window
    for (int page = 0; page < int'(PAGES) - 1; page++) begin
      if ((page != int'(PAGE_FAULT_PAGE)) && (page != int'(ACCESS_FAULT_PAGE)) && ($urandom_range(
              2, 0
          ) == 0)) begin
        stream_pages.push_back(page);
      end
    end
    stream_pages.push_back(ALIAS_FIRST);
    stream_pages.push_back(ALIAS_FIRST + 3);
    stream_pages.push_back(PAGE_FAULT_PAGE - 1);
    stream_pages.push_back(ALIAS_TARGET);
    stream_pc = page_va(int'(stream_pages[0]), 0);
    stream_enable = 1'b1;
    prefetch_percent = 20;
    l2_poison_permille = 20;
    random_flip_permille = 4;
    tlb_evict_permille = 2;
    take_percent = 40;
    stop = cycle + length;
    while (cycle < stop) begin
      @(negedge clk);
      if ($urandom_range(99, 0) == 0) ready_percent = $urandom_range(100, 20);
      if ($urandom_range(59, 0) == 0) random_squash();
      if (($urandom_range(29, 0) == 0) && (inv_pending.size() < 2) && (expected.size() != 0)) begin
        store_line(int'(expected[$urandom_range(expected.size()-1, 0)].pa_index), $urandom_range(
                   9, 0) != 0);
      end
      if (($urandom_range(39, 0) == 0) && (inv_pending.size() < 2)) begin
        store_line(int'($urandom_range(PA_LINES - 1, 0)), 1'b1);
      end
      if (with_resets && ($urandom_range(2999, 0) == 0)) begin
        apply_reset($urandom_range(1, 0) == 1);
      end
    end
    stream_enable = 1'b0;
    take_percent = 0;
    prefetch_percent = 0;
    l2_poison_permille = 0;
    random_flip_permille = 0;
    tlb_evict_permille = 0;
    ready_percent = 85;
    wait_quiet();
    sweep_flips();
  endtask

  // ---------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    if ($value$plusargs("cycles=%d", run_cycles)) begin
    end
    if ($value$plusargs("l2_latency=%d", l2_latency)) begin
    end
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_lth_icache: seed %0d, random phase %0d cycles, L2 latency %0d", seed, run_cycles,
             l2_latency);
    recovery_ctx = '0;
    recovery_ctx.priv = PRIV_S;
    recovery_ctx.mode = SATP_SV48;
    squash_valid = 1'b0;
    squash = '0;
    fencei_valid = 1'b0;
    ftq_valid = 1'b0;
    ftq_req = '0;
    prefetch_valid = 1'b0;
    prefetch_va = '0;
    predecode_ready = 1'b0;
    l2_req_ready = 1'b0;
    l2_resp_valid = 1'b0;
    l2_resp = '0;
    inv_valid = 1'b0;
    inv_line = '0;
    inject = '0;
    command_pos = '0;
    uc_take_valid = 1'b0;
    uc_take_ptr = '0;
    tlb_resident = '0;
    tlb_fault_ready = '0;
    tlb_walk = '{default: 0};
    for (int i = 0; i < int'(PA_LINES); i++) begin
      memory_version[i] = 0;
      floor_version[i] = 0;
      poison_sent[i] = '0;
      request_count[i] = 0;
    end
    for (int i = 0; i < 64; i++) accepted_block[i] = '0;
    l2_reset();

    // Reset with a request and an invalidation waiting for its release
    wait_cycles(3);
    fetch_block(page_va(1, 0), 0, 32);
    store_line(64, 1'b1);
    expect_first_accept = 1'b1;
    expect_first_inv = 1'b1;
    wait_cycles(1);
    rst_n = 1'b1;
    wait_quiet();

    test_hits();
    test_pipeline();
    test_crossing();
    test_squash_bypass();
    test_redirect_fills();
    test_probe_squash_storm();
    test_invalidation_race();
    test_alias_invalidation();
    test_marked_prefetch();
    test_fencei_fill();
    test_poison();
    test_squash_miss();
    test_take_translate();
    test_evictions();
    test_plru_touches();
    test_fill_backpressure();
    test_purge_held_probe();
    test_purge_held_fill();
    test_fill_cycle_miss();
    test_mshr_full();
    test_injection();
    test_parity_fetch();
    test_parity_ways();
    test_parity_probe_prefetch();
    test_parity_squash();
    recovery_case("with idle MSHRs", 1'b0);
    recovery_case("with every MSHR busy", 1'b1);
    test_random(run_cycles / 2, 1'b0);
    apply_reset(1'b1);
    wait_quiet();
    test_random(run_cycles / 2, 1'b1);

    $display("stats: %0d blocks, %0d line accesses, %0d L2 requests, %0d poisoned beats", blocks,
             delivered, l2_requests, l2_beats_poisoned);
    $display("stats: %0d poisoned fills since the last reset, %0d counted", poison_fills_sent,
             poison_fill_pulses);
    if (poison_fill_pulses != poison_fills_sent) tb_error("poisoned-fill pulses miscounted");
    $display("stats: %0d squashes, %0d fence.i, %0d invalidations, %0d resets", squashes, fences,
             inv_acks, resets);
    $display("stats: %0d blocks taken by the micro-op cache model, %0d of their accesses left out",
             takes, taken_lines_dropped);
    $display("stats: %0d flips, %0d tag and %0d data reports, recovery at most %0d cycles",
             flips_made, tag_reports, data_reports, recovery_max);
    for (int c = 0; c < int'(COVER_COUNT); c++) begin
      $display("cover: %-34s %0d", cover_name[c], cover_count[c]);
      if (cover_count[c] == 0) tb_error($sformatf("never covered: %s", cover_name[c]));
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "FAIL");
    end
    $display("PASS: tb_lth_icache seed %0d", seed);
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $display("FAIL: time limit");
    $fatal(1, "time limit");
  end

endmodule

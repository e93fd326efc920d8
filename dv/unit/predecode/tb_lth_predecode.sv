// Random testbench for lth_predecode. The testbench plays the FTQ, the
// I-cache, recovery and decode: it predicts blocks, splits them into line
// accesses with faults, poison and delays, reacts to corrections like
// recovery does, and squashes like the back end. Every instruction, correction
// and block summary is compared in order with the reference model.
module tb_lth_predecode;
  import lth_pkg::*;
  import lth_predecode_ref_pkg::*;

  localparam int unsigned FTQ_LIMIT = 20;
  localparam int unsigned ICACHE_SLOTS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 3000;
  localparam int unsigned DRAIN_CYCLES = 6000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam logic [VA_W-1:0] CODE_BASE = 48'h0000_4000_0000;

  typedef enum int {
    EV_FIX,
    EV_EXCEPTION,
    EV_MISPREDICT,
    EV_TRAP,
    EV_REWIND
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    lth_fetch_pos_t pos;
    int due;
    lth_fetch_fix_t fix;
  } event_t;

  typedef struct {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    lth_block_pred_t pred;
    lth_exc_e addr_exc;
    held_t held;
  } block_t;

  typedef struct {
    lth_fetch_line_t line;
    int ready_cycle;
  } icache_item_t;

  typedef struct {
    lth_fetch_fix_t fix;
    lth_fetch_pos_t at;
  } expected_fix_t;

  typedef struct {
    lth_block_info_t info;
    lth_fetch_pos_t  at;
  } expected_info_t;

  typedef struct {
    lth_fetch_pos_t pos;
    int size;
  } delivered_t;

  // DUT ports
  logic clk;
  logic rst_n;
  logic squash_valid;
  lth_squash_t squash;
  logic rewind_valid;
  lth_block_prior_t rewind_prior;
  logic line_valid;
  lth_fetch_line_t line;
  logic oldest_valid;
  lth_ftq_ptr_t oldest_ptr;
  logic line_ready;
  logic fix_valid;
  lth_fetch_fix_t fix;
  logic info_valid;
  lth_block_info_t info;
  logic [DECODE_WIDTH-1:0] out_valid;
  lth_fetch_inst_t [DECODE_WIDTH-1:0] out_inst;
  logic out_ready;

  lth_predecode dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .recovery_predecode_squash_valid(squash_valid),
      .recovery_predecode_squash      (squash),
      .uc_predecode_cut_skip          (1'b0),
      .uc_predecode_take_valid        (1'b0),
      .uc_predecode_take_ptr          ('0),
      .icache_predecode_oldest_valid  (oldest_valid),
      .icache_predecode_oldest_ptr    (oldest_ptr),
      .recovery_predecode_cut_fetched (1'b1),
      .recovery_predecode_cut_valid   (1'b0),
      .recovery_predecode_cut_pred    ('0),
      .recovery_predecode_rewind_valid(rewind_valid),
      .recovery_predecode_rewind_pos  (squash.pos),
      .recovery_predecode_rewind_prior(rewind_prior),
      .icache_predecode_valid_f2      (line_valid),
      .icache_predecode_line_f2       (line),
      .predecode_icache_ready_f2      (line_ready),
      .predecode_recovery_fix_valid_f4(fix_valid),
      .predecode_recovery_fix_f4      (fix),
      .predecode_ftq_info_valid_f4    (info_valid),
      .predecode_ftq_info_f4          (info),
      .predecode_decode_valid_f4      (out_valid),
      .predecode_decode_inst_f4       (out_inst),
      .decode_predecode_ready_f4      (out_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Models
  block_t ftq[$];
  int fetch_index;
  int fetch_begin;
  bit fetch_continued;
  bit fetch_rewound;
  held_t fetch_prior;
  bit no_rewind_record;
  lth_ftq_ptr_t tail_ptr;
  logic [VA_W-1:0] predict_va;
  bit predict_stopped;
  bit draining;
  icache_item_t icache_q[$];
  int icache_last_ready;
  lth_fetch_inst_t expected_q[$];
  expected_fix_t expected_fix_q[$];
  expected_info_t expected_info_q[$];
  event_t event_q[$];
  event_t squash_event;
  delivered_t recent_q[$];

  // Run control
  int cycle;
  int cycles;
  int seed;
  int errors;
  int last_progress;
  int ready_percent;
  int reset_cycles[$];
  bit in_reset;
  int probe_state;
  int probe_line_cycle;
  bit verbose;

  // Coverage
  int n_instructions;
  int n_compressed;
  int n_illegal;
  int n_accesses;
  int n_fault_first;
  int n_fault_second;
  int n_poison;
  int n_fix_extend;
  int n_fix_shrink;
  int n_fix_jump;
  int n_fix_fall_through;
  int n_continued;
  int n_infos;
  int n_squash[event_kind_e];
  int n_resets;
  int n_stall_cycles;
  int n_latency_probes;
  int n_ahead;
  int n_trained;
  int n_full_cycles;
  int n_rewind_counted;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL: too many errors");
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic bit pos_before(lth_fetch_pos_t a, lth_fetch_pos_t b);
    return !pos_squashed(a, b);
  endfunction

  //--------------------------------------------------------------------------
  // Program memory: a random instruction stream with plenty of jumps and
  // branches, some reserved compressed encodings and some arbitrary bits

  function automatic bit [15:0] random_compressed();
    bit [15:0] c;
    int pick;
    pick = $urandom_range(99);
    c = 16'($urandom());
    if (c[1:0] == 2'b11) c[1:0] = 2'($urandom_range(2));
    if (pick < 8) begin
      c[15:13] = 3'b101;
      c[1:0]   = 2'b01;
    end else if (pick < 16) begin
      c[15:14] = 2'b11;
      c[1:0]   = 2'b01;
    end else if (pick < 22) begin
      c[15:12] = 4'b1000;
      c[6:0]   = 7'b0000010;
      c[11:7]  = chance(50) ? 5'd1 : 5'($urandom_range(31));
    end else if (pick < 25) begin
      c[15:12] = 4'b1001;
      c[6:0]   = 7'b0000010;
    end else if (pick < 27) begin
      c = 16'h0000;
    end
    return c;
  endfunction

  function automatic bit [31:0] random_wide();
    bit [31:0] w;
    int pick;
    pick = $urandom_range(99);
    w = $urandom();
    w[1:0] = 2'b11;
    if (pick < 8) begin
      w[6:0]  = 7'b1101111;
      w[11:7] = chance(40) ? (chance(50) ? 5'd1 : 5'd5) : 5'($urandom_range(31));
      if (chance(60)) w[31:20] = {w[31], 11'($urandom_range(255))};
    end else if (pick < 18) begin
      w[6:0] = 7'b1100011;
    end else if (pick < 24) begin
      w[6:0]   = 7'b1100111;
      w[14:12] = chance(90) ? 3'b000 : w[14:12];
      if (chance(30)) w[11:7] = 5'd0;
      if (chance(40)) w[19:15] = chance(50) ? 5'd1 : 5'd5;
    end else if (pick < 60) begin
      w[6:0] = 7'b0010011;
    end else if (pick < 75) begin
      w[6:0] = 7'b0110011;
    end
    return w;
  endfunction

  task automatic fill_memory();
    int h;
    h = 0;
    while (h < MEM_HALFWORDS) begin
      if (chance(55)) begin
        mem_half[h] = random_compressed();
        h++;
      end else begin
        bit [31:0] w;
        w = random_wide();
        mem_half[h] = w[15:0];
        if (h + 1 < MEM_HALFWORDS) mem_half[h+1] = w[31:16];
        h += 2;
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // FTQ model

  function automatic int ftq_find(lth_ftq_ptr_t ptr);
    foreach (ftq[i]) begin
      if (ftq[i].ptr == ptr) return i;
    end
    return -1;
  endfunction

  function automatic logic [VA_W-1:0] random_target();
    return CODE_BASE + VA_W'($urandom_range(MEM_HALFWORDS * 4 - 1) * 2);
  endfunction

  // A prediction as a trained BTB would give it: taken at a control transfer
  // of the block, mostly with the right target
  function automatic void trained_prediction(ref block_t b);
    int offset;
    int found[$];
    bit [15:0] low;
    bit [31:0] word;
    bit illegal;
    offset = 0;
    for (int n = 0; (n < BLOCK_MAX_INSTS) && (offset < BLOCK_WINDOW_BYTES); n++) begin
      low = mem_read(b.start_va + VA_W'(offset));
      if (low[1:0] == 2'b11) begin
        word = {mem_read(b.start_va + VA_W'(offset + 2)), low};
        if (ref_br_type(word) != BR_NONE) found.push_back(offset);
        offset += 4;
      end else begin
        word = ref_expand(low, illegal);
        if (!illegal && (ref_br_type(word) != BR_NONE)) found.push_back(offset);
        offset += 2;
      end
    end
    if (found.size() == 0) return;
    offset = chance(70) ? found[0] : found[$urandom_range(found.size()-1)];
    low = mem_read(b.start_va + VA_W'(offset));
    if (low[1:0] == 2'b11) begin
      word = {mem_read(b.start_va + VA_W'(offset + 2)), low};
      b.pred.end_offset = BLOCK_OFFSET_W'(offset + 4);
    end else begin
      word = ref_expand(low, illegal);
      b.pred.end_offset = BLOCK_OFFSET_W'(offset + 2);
    end
    b.pred.taken   = 1'b1;
    b.pred.br_type = ref_br_type(word);
    if ((b.pred.br_type inside {BR_JAL, BR_CALL, BR_COND}) && chance(75)) begin
      b.pred.next_va = b.start_va + VA_W'(offset + ref_direct_offset(word));
    end else begin
      b.pred.next_va = random_target();
    end
    n_trained++;
  endfunction

  function automatic void predict_block();
    block_t b;
    int pick;
    b.ptr = tail_ptr;
    b.start_va = predict_va;
    b.addr_exc = EXC_NONE;
    b.held = '{default: 0};
    pick = (probe_state == 1) ? 0 : $urandom_range(99);
    b.pred.br_type = BR_NONE;
    b.pred.taken = 1'b0;
    if (pick < 62) begin
      b.pred.end_offset = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES);
    end else if (pick < 80) begin
      b.pred.end_offset = BLOCK_OFFSET_W'(2 * $urandom_range(1, 17));
    end else if (pick < 94) begin
      b.pred.end_offset = BLOCK_OFFSET_W'(2 * $urandom_range(1, 17));
      b.pred.taken = 1'b1;
      b.pred.br_type = lth_br_type_e'($urandom_range(1, 6));
    end else if (pick < 97) begin
      b.pred.end_offset = BLOCK_OFFSET_W'(BLOCK_WINDOW_BYTES + 2);
    end else begin
      b.pred.end_offset = BLOCK_OFFSET_W'(2);
      b.addr_exc = chance(50) ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
    end
    b.pred.next_va = b.pred.taken ? random_target() : b.start_va + VA_W'(b.pred.end_offset);
    if ((probe_state != 1) && (b.addr_exc == EXC_NONE) && chance(25)) trained_prediction(b);
    ftq.push_back(b);
    tail_ptr   = tail_ptr + 1'b1;
    predict_va = b.pred.next_va;
    if (b.addr_exc != EXC_NONE) predict_stopped = 1;
  endfunction

  // Entries are freed once nothing refers to them any more
  function automatic void ftq_retire();
    while ((ftq.size() > FTQ_LIMIT) && (fetch_index > 0)) begin
      lth_ftq_ptr_t ptr;
      bit busy;
      ptr  = ftq[0].ptr;
      busy = 0;
      foreach (expected_q[i]) if (expected_q[i].pos.ptr == ptr) busy = 1;
      foreach (expected_fix_q[i]) if (expected_fix_q[i].fix.ptr == ptr) busy = 1;
      foreach (expected_info_q[i]) if (expected_info_q[i].info.ptr == ptr) busy = 1;
      foreach (event_q[i]) if (event_q[i].pos.ptr == ptr) busy = 1;
      foreach (icache_q[i]) if (icache_q[i].line.ptr == ptr) busy = 1;
      if (busy) break;
      for (int i = recent_q.size() - 1; i >= 0; i--) begin
        if (recent_q[i].pos.ptr == ptr) recent_q.delete(i);
      end
      void'(ftq.pop_front());
      fetch_index--;
    end
  endfunction

  //--------------------------------------------------------------------------
  // I-cache model: split the fetch into line accesses, attach faults and
  // delays, and compute what predecode must make of them

  function automatic void issue_fetch();
    block_t b;
    access_t acc[$];
    access_t a;
    outcome_t out;
    int begin_offset;
    int split;
    logic [VA_W-1:0] first_va;
    logic [VA_W-1:0] last_va;
    bit probe;

    b = ftq[fetch_index];
    begin_offset = fetch_begin;
    probe = (probe_state == 1);
    if (b.addr_exc != EXC_NONE) begin
      a = '{
          first: begin_offset,
          last: int'(b.pred.end_offset),
          exc: b.addr_exc,
          poison: '0,
          installed: 1'b0,
          last_access: 1'b1
      };
      acc.push_back(a);
    end else begin
      first_va = b.start_va + VA_W'(begin_offset);
      last_va  = b.start_va + VA_W'(b.pred.end_offset) - 1'b1;
      if (first_va[VA_W-1:LINE_OFFSET_W] == last_va[VA_W-1:LINE_OFFSET_W]) begin
        a.first = begin_offset;
        a.last = int'(b.pred.end_offset);
        a.last_access = 1;
        acc.push_back(a);
      end else begin
        split = begin_offset + (LINE_BYTES - int'(first_va[LINE_OFFSET_W-1:0]));
        a.first = begin_offset;
        a.last = split;
        a.last_access = 0;
        acc.push_back(a);
        a.first = split;
        a.last = int'(b.pred.end_offset);
        a.last_access = 1;
        acc.push_back(a);
      end
      foreach (acc[i]) begin
        acc[i].exc = EXC_NONE;
        if (!probe && chance(3)) acc[i].exc = chance(60) ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
        acc[i].poison[0] = !probe && chance(2);
        acc[i].poison[1] = !probe && chance(2);
        acc[i].installed = probe || chance(90);
        if (acc[i].poison != '0) n_poison++;
      end
    end

    // Expected instructions, correction and summary
    out = ref_fetch(b.ptr, b.start_va, b.pred, acc, begin_offset, fetch_continued, b.held,
                    fetch_rewound, fetch_prior);
    foreach (out.inst[i]) expected_q.push_back(out.inst[i]);
    if (out.fix_valid) begin
      expected_fix_q.push_back('{fix: out.fix,
                               at: '{ptr: b.ptr, offset: BLOCK_OFFSET_W'(out.fix_at)}});
    end
    if (out.info_valid) begin
      expected_info_q.push_back('{info: out.info,
                                at: '{ptr: b.ptr, offset: out.info.last_br_offset}});
    end
    if (out.extended) ftq[fetch_index].held = out.held;
    if (fetch_continued) n_continued++;

    // Line accesses in order, with random miss and translation delays
    foreach (acc[i]) begin
      icache_item_t item;
      int delay;
      logic [VA_W-1:0] va;
      va = b.start_va + VA_W'(acc[i].first);
      item.line = '0;
      item.line.ptr = b.ptr;
      item.line.start_va = b.start_va;
      item.line.pred = b.pred;
      item.line.line_va = va[VA_W-1:LINE_OFFSET_W];
      item.line.first_offset = BLOCK_OFFSET_W'(acc[i].first);
      item.line.last_offset = BLOCK_OFFSET_W'(acc[i].last);
      item.line.last_access = acc[i].last_access;
      item.line.exc = acc[i].exc;
      item.line.poison = acc[i].poison;
      item.line.installed = acc[i].installed;
      item.line.set = IC_SET_W'($urandom());
      item.line.way = IC_WAY_W'($urandom());
      delay = 0;
      if (!probe) begin
        if (chance(12)) delay = $urandom_range(1, 6);
        if (chance(4)) delay = $urandom_range(10, 40);
      end
      item.ready_cycle = cycle + 1 + delay;
      if (item.ready_cycle <= icache_last_ready) item.ready_cycle = icache_last_ready + 1;
      icache_last_ready = item.ready_cycle;
      icache_q.push_back(item);
      n_accesses++;
    end
    if (probe) begin
      probe_state = 2;
    end

    fetch_index++;
    fetch_begin = 0;
    fetch_continued = 0;
    fetch_rewound = 0;
  endfunction

  // Line data: the block's bytes from memory, garbage elsewhere
  function automatic lth_fetch_line_t line_data(lth_fetch_line_t l);
    lth_fetch_line_t out;
    logic [VA_W-1:0] base;
    logic [VA_W-1:0] lo;
    logic [VA_W-1:0] hi;
    out  = l;
    base = {l.line_va, 6'b0};
    lo   = l.start_va + VA_W'(l.first_offset);
    hi   = l.start_va + VA_W'(l.last_offset);
    for (int h = 0; h < LINE_HALFWORDS; h++) begin
      logic [VA_W-1:0] va;
      va = base + VA_W'(2 * h);
      if ((l.exc == EXC_NONE) && (va - lo < hi - lo)) begin
        out.data[16*h+:16] = mem_read(va);
      end else begin
        out.data[16*h+:16] = 16'($urandom());
      end
    end
    return out;
  endfunction

  //--------------------------------------------------------------------------
  // Recovery and back-end reactions

  function automatic void schedule(event_kind_e kind, lth_fetch_pos_t pos, int delay,
                                   lth_fetch_fix_t f);
    event_t e;
    e.kind = kind;
    e.pos  = pos;
    e.due  = cycle + delay;
    e.fix  = f;
    event_q.push_back(e);
  endfunction

  function automatic void apply_squash(event_t e);
    int i;
    lth_fetch_pos_t s;
    s = e.pos;
    n_squash[e.kind]++;
    if (verbose) begin
      $display("cycle %0d: squash %s at block %0d offset %0d, FTQ holds %0d blocks from %0d",
               cycle, e.kind.name(), s.ptr, s.offset, ftq.size(),
               (ftq.size() > 0) ? int'(ftq[0].ptr) : -1);
    end

    // Expectations and the I-cache pipeline
    for (int k = expected_q.size() - 1; k >= 0; k--) begin
      if (pos_squashed(expected_q[k].pos, s)) expected_q.delete(k);
    end
    for (int k = expected_fix_q.size() - 1; k >= 0; k--) begin
      if (pos_squashed(expected_fix_q[k].at, s)) expected_fix_q.delete(k);
    end
    for (int k = expected_info_q.size() - 1; k >= 0; k--) begin
      if (pos_squashed(expected_info_q[k].at, s)) expected_info_q.delete(k);
    end
    for (int k = icache_q.size() - 1; k >= 0; k--) begin
      if (pos_squashed(
              '{ptr: icache_q[k].line.ptr, offset: icache_q[k].line.first_offset}, s
          )) begin
        icache_q.delete(k);
      end
    end
    for (int k = event_q.size() - 1; k >= 0; k--) begin
      if (pos_squashed(event_q[k].pos, s)) event_q.delete(k);
    end
    recent_q.delete();

    // FTQ
    i = ftq_find(s.ptr);
    if (i < 0) begin
      fail($sformatf("squash names block %0d that the FTQ model does not hold", s.ptr));
      return;
    end
    case (e.kind)
      EV_FIX: begin
        ftq[i].pred = e.fix.pred;
        while (ftq.size() > i + 1) void'(ftq.pop_back());
        tail_ptr = s.ptr + 1'b1;
        predict_va = e.fix.pred.next_va;
        predict_stopped = 0;
        fetch_index = e.fix.extend ? i : i + 1;
        fetch_begin = e.fix.extend ? int'(e.fix.old_end_offset) : 0;
        fetch_continued = e.fix.extend;
        fetch_rewound = 0;
      end
      EV_REWIND: begin
        fetch_index = i;
        fetch_begin = int'(s.offset);
        fetch_continued = 0;
        fetch_rewound = 1;
        fetch_prior = ref_prior(ftq[i].start_va, int'(s.offset));
        if ((fetch_prior.cond_mask != 0) ||
            (s.offset != 0 && fetch_prior.count != ((s.offset / 2 > 7) ? 7 : s.offset / 2))) begin
          n_rewind_counted++;
        end
      end
      default: begin
        while (ftq.size() > i + 1) void'(ftq.pop_back());
        if (s.offset == 0) begin
          void'(ftq.pop_back());
          tail_ptr = s.ptr;
        end else begin
          ftq[i].pred.end_offset = s.offset;
          tail_ptr = s.ptr + 1'b1;
        end
        fetch_index = ftq.size();
        fetch_begin = 0;
        fetch_continued = 0;
        fetch_rewound = 0;
        predict_va = random_target();
        predict_stopped = 0;
      end
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // Checks on what the DUT presents in a cycle

  function automatic void check_lane(lth_fetch_inst_t got);
    lth_fetch_inst_t exp;
    if (expected_q.size() == 0) begin
      fail($sformatf("unexpected instruction at block %0d offset %0d", got.pos.ptr, got.pos.offset
           ));
      return;
    end
    exp = expected_q.pop_front();
    if ((got.pos != exp.pos) || (got.rvc != exp.rvc) || (got.raw != exp.raw) ||
        (got.end_of_block != exp.end_of_block) || (got.exc != exp.exc) ||
        (got.exc_second_half != exp.exc_second_half) || (got.installed != exp.installed) ||
        ((exp.exc == EXC_NONE) && (got.expanded != exp.expanded))) begin
      fail($sformatf(
           {
             "instruction mismatch\n  got  ptr %0d off %0d rvc %0d raw %h exp %h eob %0d ",
             "exc %0d second %0d inst %0d\n  want ptr %0d off %0d rvc %0d raw %h exp %h ",
             "eob %0d exc %0d second %0d inst %0d"
           },
           got.pos.ptr,
           got.pos.offset,
           got.rvc,
           got.raw,
           got.expanded,
           got.end_of_block,
           int'(got.exc),
           got.exc_second_half,
           got.installed,
           exp.pos.ptr,
           exp.pos.offset,
           exp.rvc,
           exp.raw,
           exp.expanded,
           exp.end_of_block,
           int'(exp.exc),
           exp.exc_second_half,
           exp.installed
           ));
    end
    n_instructions++;
    if (got.rvc) n_compressed++;
    if (got.exc == EXC_ILLEGAL) n_illegal++;
    if (got.exc_second_half) n_fault_second++;
    if ((got.exc == EXC_PAGE_FAULT) || (got.exc == EXC_ACCESS_FAULT)) begin
      if (!got.exc_second_half) n_fault_first++;
      schedule(EV_EXCEPTION, got.pos, $urandom_range(2, 6), '0);
    end
    recent_q.push_back('{pos: got.pos, size: got.rvc ? 2 : 4});
    last_progress = cycle;
    if (probe_state == 3) begin
      if (cycle - probe_line_cycle != 2) begin
        fail($sformatf(
             "first instruction %0d cycles after its line access, expected 2",
             cycle - probe_line_cycle
             ));
      end
      n_latency_probes++;
      probe_state = 0;
    end
  endfunction

  function automatic void check_fix(lth_fetch_fix_t got);
    int k;
    k = -1;
    foreach (expected_fix_q[i]) begin
      if ((k < 0) && (expected_fix_q[i].fix.ptr == got.ptr)) k = i;
    end
    if (k < 0) begin
      fail($sformatf(
           "unexpected correction for block %0d (end %0d extend %0d)",
           got.ptr,
           got.pred.end_offset,
           got.extend
           ));
      return;
    end
    if (got != expected_fix_q[k].fix) begin
      fail($sformatf(
           {
             "correction mismatch for block %0d\n  got  old %0d end %0d taken %0d br %0d ",
             "next %h ext %0d\n  want old %0d end %0d taken %0d br %0d next %h ext %0d"
           },
           got.ptr,
           got.old_end_offset,
           got.pred.end_offset,
           got.pred.taken,
           int'(got.pred.br_type),
           got.pred.next_va,
           got.extend,
           expected_fix_q[k].fix.old_end_offset,
           expected_fix_q[k].fix.pred.end_offset,
           expected_fix_q[k].fix.pred.taken,
           int'(expected_fix_q[k].fix.pred.br_type),
           expected_fix_q[k].fix.pred.next_va,
           expected_fix_q[k].fix.extend
           ));
    end
    expected_fix_q.delete(k);
    if (got.extend) n_fix_extend++;
    else if (got.pred.end_offset < got.old_end_offset) n_fix_shrink++;
    else if (got.pred.taken) n_fix_jump++;
    else n_fix_fall_through++;
  endfunction

  function automatic void check_info(lth_block_info_t got);
    int k;
    k = -1;
    foreach (expected_info_q[i]) begin
      if ((k < 0) && (expected_info_q[i].info.ptr == got.ptr)) k = i;
    end
    if (k < 0) begin
      fail($sformatf("unexpected block summary for block %0d", got.ptr));
      return;
    end
    if (got != expected_info_q[k].info) begin
      fail($sformatf(
           {
             "summary mismatch for block %0d\n  got  end %0d cond %h br %0d at %0d ",
             "target %h\n  want end %0d cond %h br %0d at %0d target %h"
           },
           got.ptr,
           got.end_offset,
           got.cond_mask,
           int'(got.last_br_type),
           got.last_br_offset,
           got.last_br_target,
           expected_info_q[k].info.end_offset,
           expected_info_q[k].info.cond_mask,
           int'(expected_info_q[k].info.last_br_type),
           expected_info_q[k].info.last_br_offset,
           expected_info_q[k].info.last_br_target
           ));
    end
    expected_info_q.delete(k);
    n_infos++;
  endfunction

  //--------------------------------------------------------------------------
  // Cycle loop

  function automatic void reset_models();
    ftq.delete();
    icache_q.delete();
    expected_q.delete();
    expected_fix_q.delete();
    expected_info_q.delete();
    event_q.delete();
    recent_q.delete();
    fetch_index = 0;
    fetch_begin = 0;
    fetch_continued = 0;
    fetch_rewound = 0;
    tail_ptr = '0;
    predict_va = CODE_BASE + VA_W'(LINE_BYTES * $urandom_range(MEM_HALFWORDS / 32 - 1));
    predict_stopped = 0;
    icache_last_ready = 0;
    probe_state = 1;
  endfunction

  // The cycle that just ended
  function automatic void observe();
    bit squash_now;
    squash_now = squash_valid;

    if (out_ready && (|out_valid)) begin
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        if (out_valid[k] && !(squash_now && pos_squashed(out_inst[k].pos, squash.pos))) begin
          check_lane(out_inst[k]);
        end
      end
    end
    if ((|out_valid) && !out_ready) n_stall_cycles++;
    if ((&out_valid) && out_ready) n_full_cycles++;

    if (fix_valid) begin
      check_fix(fix);
      if (!(squash_now && pos_squashed(
              '{ptr: fix.ptr, offset: fix.extend ? fix.old_end_offset : fix.pred.end_offset},
              squash.pos
          ))) begin
        schedule(EV_FIX,
                 '{ptr: fix.ptr, offset: fix.extend ? fix.old_end_offset : fix.pred.end_offset},
                 $urandom_range(1, 2), fix);
      end
    end
    if (info_valid) check_info(info);
    if (verbose) begin
      if (fix_valid)
        $display(
            "cycle %0d: fix block %0d end %0d ext %0d",
            cycle,
            fix.ptr,
            fix.pred.end_offset,
            fix.extend
        );
      if (info_valid)
        $display("cycle %0d: info block %0d end %0d", cycle, info.ptr, info.end_offset);
      for (int k = 0; k < DECODE_WIDTH; k++) begin
        if (out_valid[k] && out_ready)
          $display(
              "cycle %0d: lane %0d block %0d off %0d eob %0d",
              cycle,
              k,
              out_inst[k].pos.ptr,
              out_inst[k].pos.offset,
              out_inst[k].end_of_block
          );
      end
      if (line_valid && line_ready)
        $display(
            "cycle %0d: line block %0d %0d..%0d last %0d",
            cycle,
            line.ptr,
            line.first_offset,
            line.last_offset,
            line.last_access
        );
    end

    if (line_valid && line_ready && !(squash_now && pos_squashed(
            '{ptr: line.ptr, offset: line.first_offset}, squash.pos
        ))) begin
      if ((icache_q.size() == 0) || (icache_q[0].line.ptr != line.ptr) ||
          (icache_q[0].line.first_offset != line.first_offset)) begin
        fail("I-cache model out of step");
      end else begin
        void'(icache_q.pop_front());
      end
      if (probe_state == 2) begin
        probe_line_cycle = cycle;
        probe_state = 3;
      end
      last_progress = cycle;
    end

    if (squash_now) apply_squash(squash_event);
  endfunction

  // What the next cycle presents
  task automatic drive();
    event_t due[$];
    int pick;
    bit squash_next;

    ftq_retire();

    // Recovery: the oldest due event wins, the ones it squashes are dropped
    squash_next = 0;
    pick = -1;
    foreach (event_q[i]) begin
      if (event_q[i].due <= cycle + 1) begin
        if ((pick < 0) || pos_before(event_q[i].pos, event_q[pick].pos)) pick = i;
      end
    end
    // Back end: a redirect at a delivered instruction, or now and then at
    // one still on its way, which leaves line accesses that straddle the
    // squash point
    if ((pick < 0) && (event_q.size() == 0) && !draining && chance(2)) begin
      delivered_t d;
      event_kind_e kind;
      lth_fetch_pos_t p;
      bit found;
      bit ahead;
      found = 0;
      ahead = 0;
      if ((expected_q.size() > 0) && chance(30)) begin
        lth_fetch_inst_t x;
        x = expected_q[$urandom_range(expected_q.size()-1)];
        d = '{pos: x.pos, size: x.rvc ? 2 : 4};
        found = (ftq_find(x.pos.ptr) >= 0);
        ahead = found;
        if (found) n_ahead++;
      end else if (recent_q.size() > 0) begin
        d = recent_q[$urandom_range(recent_q.size()-1)];
        found = 1;
      end
      // A queue rewind restarts at a micro-op that left predecode, with
      // every older instruction gone before it
      if (found) begin
        case ($urandom_range(
            ahead ? 1 : 2
        ))
          0: begin
            kind = EV_MISPREDICT;
            p = '{ptr: d.pos.ptr, offset: d.pos.offset + BLOCK_OFFSET_W'(d.size)};
          end
          1: begin
            kind = EV_TRAP;
            p = d.pos;
          end
          default: begin
            kind = EV_REWIND;
            p = d.pos;
          end
        endcase
        schedule(kind, p, 1, '0);
        pick = event_q.size() - 1;
      end
    end
    if (pick >= 0) begin
      squash_event = event_q[pick];
      event_q.delete(pick);
      squash_next = 1;
    end
    squash_valid <= squash_next;
    squash.pos <= squash_event.pos;
    squash.delivery_only <= squash_next && (squash_event.kind == EV_REWIND);

    // The rewind record that recovery passes on from the queue
    rewind_valid <= squash_next && (squash_event.kind == EV_REWIND) && !no_rewind_record;
    rewind_prior <= '0;
    if (squash_next && (squash_event.kind == EV_REWIND)) begin
      int i;
      held_t prior;
      i = ftq_find(squash_event.pos.ptr);
      if (i >= 0) begin
        prior = ref_prior(ftq[i].start_va, int'(squash_event.pos.offset));
        rewind_prior.count <= BLOCK_SLOT_W'(prior.count);
        rewind_prior.cond_mask <= prior.cond_mask;
      end
    end

    // Prediction and fetch
    while (!predict_stopped && !draining && (ftq.size() < FTQ_LIMIT + 4)) predict_block();
    if ((icache_q.size() < ICACHE_SLOTS) && (fetch_index < ftq.size())) issue_fetch();

    // I-cache output
    if ((icache_q.size() > 0) && (icache_q[0].ready_cycle <= cycle + 1)) begin
      line_valid <= 1'b1;
      line <= line_data(icache_q[0].line);
    end else begin
      line_valid <= 1'b0;
      line <= (icache_q.size() > 0) ? line_data(icache_q[0].line) : '0;
    end
    oldest_valid <= icache_q.size() > 0;
    oldest_ptr <= (icache_q.size() > 0) ? icache_q[0].line.ptr : '0;

    // Decode backpressure in phases
    if ((cycle % 2000) == 0) begin
      case ($urandom_range(
          3
      ))
        0: ready_percent = 100;
        1: ready_percent = 85;
        2: ready_percent = 50;
        default: ready_percent = 20;
      endcase
    end
    out_ready <= (probe_state != 0) || chance(ready_percent);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!in_reset) begin
      observe();
      if (!in_reset) drive();
      if ((expected_q.size() > 0) && (cycle - last_progress > WATCHDOG_CYCLES)) begin
        $fatal(1, "FAIL: watchdog, no progress for %0d cycles with %0d instructions expected",
               WATCHDOG_CYCLES, expected_q.size());
      end
    end
  end

  task automatic hold_reset(int length);
    in_reset = 1;
    rst_n <= 1'b0;
    squash_valid <= 1'b0;
    rewind_valid <= 1'b0;
    line_valid <= 1'b0;
    oldest_valid <= 1'b0;
    out_ready <= 1'b0;
    repeat (length) @(posedge clk);
    reset_models();
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 0;
    last_progress = cycle;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 150000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    ready_percent = 100;
    draining = 0;
    in_reset = 1;
    rst_n = 1'b1;
    squash_valid = 1'b0;
    squash = '0;
    rewind_valid = 1'b0;
    rewind_prior = '0;
    no_rewind_record = $test$plusargs("no_rewind_record");
    line_valid = 1'b0;
    line = '0;
    oldest_valid = 1'b0;
    oldest_ptr = '0;
    out_ready = 1'b0;
    squash_event = '{kind: EV_FIX, pos: '0, due: 0, fix: '0};
    for (int k = 0; k < 3; k++)
    reset_cycles.push_back($urandom_range(cycles / 8, cycles - cycles / 4));
    fill_memory();
    $display("predecode testbench: seed %0d, %0d cycles", seed, cycles);
    #1 rst_n = 1'b0;

    hold_reset(4);
    while (cycle < cycles) begin
      @(posedge clk);
      foreach (reset_cycles[i]) begin
        if (reset_cycles[i] == cycle) begin
          n_resets++;
          hold_reset($urandom_range(1, 5));
        end
      end
    end

    // Drain: no new blocks, no new back-end events
    draining = 1;
    begin
      int start;
      start = cycle;
      while ((cycle - start < DRAIN_CYCLES) &&
             ((expected_q.size() > 0) || (icache_q.size() > 0) || (event_q.size() > 0) ||
              (fetch_index < ftq.size()) || (expected_fix_q.size() > 0) ||
              (expected_info_q.size() > 0))) begin
        @(posedge clk);
      end
    end
    repeat (20) @(posedge clk);
    if (expected_q.size() > 0)
      fail($sformatf("%0d instructions never delivered", expected_q.size()));
    if (expected_fix_q.size() > 0)
      fail($sformatf("%0d corrections never raised", expected_fix_q.size()));
    if (expected_info_q.size() > 0)
      fail($sformatf("%0d block summaries never sent", expected_info_q.size()));

    $display("instructions %0d (compressed %0d, reserved compressed %0d), line accesses %0d",
             n_instructions, n_compressed, n_illegal, n_accesses);
    $display("fetch faults: first half %0d, second half %0d; poisoned accesses %0d", n_fault_first,
             n_fault_second, n_poison);
    $display(
        "corrections: extend %0d, shrink %0d, jump %0d, fall through %0d; continuations %0d; summaries %0d",
        n_fix_extend, n_fix_shrink, n_fix_jump, n_fix_fall_through, n_continued, n_infos);
    $display(
        "squashes: fix %0d, exception %0d, mispredict %0d, trap %0d, rewind %0d; resets %0d; stall cycles %0d; latency probes %0d",
        n_squash[EV_FIX], n_squash[EV_EXCEPTION], n_squash[EV_MISPREDICT], n_squash[EV_TRAP],
        n_squash[EV_REWIND], n_resets, n_stall_cycles, n_latency_probes);
    $display(
        "squashes ahead of delivery %0d; cycles with four instructions taken %0d; trained predictions %0d",
        n_ahead, n_full_cycles, n_trained);
    $display("rewinds with instructions counted before the rewind point %0d", n_rewind_counted);

    // Every feature must have been exercised
    if ((n_fix_extend == 0) || (n_fix_shrink == 0) || (n_fix_jump == 0) || (n_fix_fall_through == 0) ||
        (n_continued == 0) || (n_fault_first == 0) || (n_fault_second == 0) || (n_illegal == 0) ||
        (n_squash[EV_REWIND] == 0) || (n_rewind_counted == 0) || (n_squash[EV_TRAP] == 0) || (n_squash[EV_MISPREDICT] == 0) ||
        (n_squash[EV_EXCEPTION] == 0) || (n_resets == 0) || (n_stall_cycles == 0) ||
        (n_latency_probes == 0) || (n_ahead == 0) || (n_full_cycles == 0)) begin
      fail("a feature was not exercised");
    end

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule

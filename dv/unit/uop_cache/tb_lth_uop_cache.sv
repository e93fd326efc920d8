// Unit testbench of lth_uop_cache: FTQ, fetch path, queue and RAS models around
// the cache, checked every cycle against lth_uop_cache_ref_pkg
module tb_lth_uop_cache;
  import lth_pkg::*;
  import lth_uop_cache_pkg::*;
  import lth_ref_model_pkg::*;
  import lth_uop_cache_ref_pkg::*;

  // The models update in a fixed order inside the cycle process with blocking
  // assignments; random words are wider than the fields they feed
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off ENUMVALUE */

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned WATCHDOG_CYCLES = 3000;
  localparam int unsigned MAX_ENTRIES = 24;
  localparam int unsigned PHASE_CYCLES = 1500;
  localparam int unsigned SWEEP_PERIOD = 97;

  // Code window: 16 pages of instructions from CODE_BASE
  localparam logic [VA_W-1:0] CODE_BASE = 48'h0000_4000_0000;
  localparam int unsigned CODE_BYTES = 65536;
  localparam int unsigned CODE_HALVES = CODE_BYTES / 2;
  localparam int unsigned POOL = 48;
  localparam int unsigned CONTEXTS = 6;

  typedef enum int {
    ST_WAIT,
    ST_LOOKUP,
    ST_HIT,
    ST_MISS,
    ST_REFUSED,
    ST_DONE
  } entry_state_e;

  typedef struct {
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start;
    lth_ctx_t ctx;
    lth_block_pred_t pred;
    bit guess;
    lth_exc_e addr_exc;
    logic [BLOCK_OFFSET_W-1:0] begin_offset;
    int n;
    lth_uq_entry_t uop[BLOCK_MAX_INSTS];
    int deliver_end;
    entry_state_e state;
    int next_uop;
    int accesses;
    int sent;
    int cut;
    bit poison;
    bit not_installed;
    bit access_fault;
    int uop_fault;
    int access_cycle;
  } entry_t;

  typedef enum int {
    PHASE_STREAM,
    PHASE_ENDS,
    PHASE_FILTER,
    PHASE_PURGE,
    PHASE_CLEAR,
    PHASE_PARITY,
    PHASE_MIX,
    PHASE_COUNT
  } phase_e;

  typedef struct {
    int hot;
    int guess;
    int cut_end;
    int fault;
    int evict_ways;
    int invalidate;
    int squash;
    int clear;
    int flip;
    int inject;
    int reset;
    int stall;
    int repeat_block;
  } knobs_t;

  typedef enum int {
    COV_HIT,
    COV_STREAM_RUN,
    COV_MISS_COVERED_END,
    COV_OVERWRITE,
    COV_GUESS_HIT,
    COV_GUESS_EIGHT,
    COV_GUESS_JUMP,
    COV_GUESS_MISS_COND,
    COV_GUESS_MISS_INDIRECT,
    COV_GUESS_MISS_OTHER,
    COV_GUESS_CUT,
    COV_GUESS_END_POINT,
    COV_GUESS_YIELD,
    COV_REFUSED,
    COV_FIX,
    COV_HELD_FOR_ORDER,
    COV_BUILD_WRITE,
    COV_VICTIM,
    COV_DUPLICATE,
    COV_SLOTS_FULL,
    COV_FILTER_POISON,
    COV_FILTER_NOT_INSTALLED,
    COV_FILTER_ACCESS_FAULT,
    COV_FILTER_UOP_FAULT,
    COV_PURGE_START,
    COV_PURGE_SPILL,
    COV_PURGE_SLOT,
    COV_SPILL_HIT,
    COV_CLEAR_WAITING,
    COV_CLEAR_COLLECTING,
    COV_CLEAR_WRITE,
    COV_SQUASH_KEEPS_SLOT,
    COV_SQUASH_CUT,
    COV_TAG_ERROR,
    COV_DATA_ERROR,
    COV_INJECT_TAG,
    COV_INJECT_DATA,
    COV_RESET,
    COV_MODE_ALIAS_HIT,
    COV_WRITE_FORWARD,
    COV_GUESS_EARLY_MISS,
    COV_GUESS_BOUNDARY_HIT,
    COV_GROWN_HELD,
    COV_GROWN_ENDS,
    COV_GROWN_TWICE,
    COV_INSIDE_HELD,
    COV_INSIDE_SENT,
    COV_CUT_FIX,
    COV_FIXED_RECORD,
    COV_GROWN_REFUSED,
    COV_COUNT
  } cov_e;

  // Clock and run control
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned seed = 1;
  int unsigned run_cycles = 30000;
  bit trace = 1'b0;
  int cov[COV_COUNT];

  // Stimulus that a known failure makes noisy can be left out while other
  // failures are looked for (+avoid=<mask>); the default run leaves out nothing
  localparam int unsigned AVOID_END_SQUASH = 1;
  localparam int unsigned AVOID_EMPTY_SLOT_SQUASH = 2;
  int unsigned avoid = 0;

  // DUT ports
  lth_ctx_t recovery_ctx;
  logic squash_valid;
  lth_squash_t squash;
  logic squash_continue;
  logic clear_valid;
  logic req_valid;
  lth_fetch_req_t req;
  logic req_guess;
  logic req_ready;
  logic take_valid;
  lth_ftq_ptr_t take_ptr;
  logic take_valid_u2;
  lth_ftq_ptr_t take_ptr_u2;
  // The model's take of the cycle before, which the I-cache gets from a flop
  bit take_before = 1'b0;
  lth_ftq_ptr_t take_ptr_before;
  logic decide_valid;
  lth_ftq_ptr_t decide_ptr;
  logic [BLOCK_OFFSET_W-1:0] decide_begin;
  logic [BLOCK_OFFSET_W-1:0] decide_end;
  logic [1:0] touch_valid;
  logic [IC_SET_W-1:0] touch_set[2];
  logic [IC_WAY_W-1:0] touch_way[2];
  logic [1:0] purge_valid;
  logic [1:0][IC_SET_W-1:0] purge_set;
  logic [1:0][IC_WAYS-1:0] purge_ways;
  logic line_valid;
  lth_fetch_line_t line;
  logic [DECODE_WIDTH-1:0] decode_valid;
  lth_uq_entry_t [DECODE_WIDTH-1:0] decode_entry;
  logic [UC_WIDTH-1:0] uq_valid;
  lth_uq_entry_t [UC_WIDTH-1:0] uq_entry;
  logic uq_ready;
  logic info_valid;
  lth_block_info_t info;
  logic fix_valid;
  lth_fetch_fix_t fix;
  logic ftq_fix_valid;
  lth_fetch_fix_t ftq_fix;
  logic ftq_fix_yield;
  logic refetch_valid;
  lth_fetch_pos_t refetch_pos;
  logic fixed_valid;
  lth_ftq_ptr_t fixed_ptr;
  lth_block_pred_t fixed_pred;
  logic tag_err_valid;
  lth_err_report_t tag_err;
  logic data_err_valid;
  lth_err_report_t data_err;
  lth_inject_t inject;
  logic inject_done;

  lth_uop_cache dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .recovery_uc_ctx          (recovery_ctx),
      .recovery_uc_squash_valid (squash_valid),
      .recovery_uc_squash       (squash),
      .recovery_uc_continue     (squash_continue),
      .recovery_uc_clear_valid  (clear_valid),
      .ftq_uc_req_valid_u0      (req_valid),
      .ftq_uc_req_u0            (req),
      .ftq_uc_req_guess_u0      (req_guess),
      .uc_ftq_req_ready_u0      (req_ready),
      .uc_icache_decide_valid_u1(decide_valid),
      .uc_icache_decide_ptr_u1  (decide_ptr),
      .uc_icache_decide_begin_u1(decide_begin),
      .uc_icache_decide_end_u1  (decide_end),
      .uc_icache_take_valid_u1  (take_valid),
      .uc_icache_take_ptr_u1    (take_ptr),
      .uc_icache_take_valid_u2  (take_valid_u2),
      .uc_icache_take_ptr_u2    (take_ptr_u2),
      .uc_icache_touch_valid    (touch_valid),
      .uc_icache_touch_set      (touch_set),
      .uc_icache_touch_way      (touch_way),
      .icache_uc_purge_valid    (purge_valid),
      .icache_uc_purge_set      (purge_set),
      .icache_uc_purge_ways     (purge_ways),
      .icache_uc_line_valid_f2  (line_valid),
      .icache_uc_line_f2        (line),
      .decode_uc_valid_d1       (decode_valid),
      .decode_uc_entry_d1       (decode_entry),
      .uc_uq_valid_u2           (uq_valid),
      .uc_uq_entry_u2           (uq_entry),
      .uq_uc_ready_u2           (uq_ready),
      .uc_ftq_info_valid        (info_valid),
      .uc_ftq_info              (info),
      .uc_ftq_fix_valid         (ftq_fix_valid),
      .uc_ftq_fix               (ftq_fix),
      .uc_ftq_fix_yield         (ftq_fix_yield),
      .uc_recovery_fix_valid    (fix_valid),
      .uc_recovery_fix          (fix),
      .uc_recovery_refetch_valid(refetch_valid),
      .uc_recovery_refetch_pos  (refetch_pos),
      .uc_recovery_fixed_valid  (fixed_valid),
      .uc_recovery_fixed_ptr    (fixed_ptr),
      .uc_recovery_fixed_pred   (fixed_pred),
      .uc_ras_tag_err_valid     (tag_err_valid),
      .uc_ras_tag_err           (tag_err),
      .uc_ras_data_err_valid    (data_err_valid),
      .uc_ras_data_err          (data_err),
      .ras_uc_inject            (inject),
      .uc_ras_inject_done       (inject_done)
  );

  uc_model model;

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors == MAX_ERRORS) begin
      $display("FAIL: %0d errors, seed %0d", errors, seed);
      $finish;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Code image
  // ---------------------------------------------------------------------------

  logic [15:0] code[CODE_HALVES];
  bit boundary[CODE_HALVES];

  function automatic logic [15:0] rvc_word(int kind);
    logic [4:0] rd;
    logic [5:0] imm6;
    logic [11:0] jimm;
    logic [8:0] bimm;
    rd = 5'($urandom_range(8, 15));
    imm6 = 6'($urandom_range(1, 31));
    jimm = {$urandom_range(0, 127), 1'b0};
    bimm = {$urandom_range(0, 60), 1'b0};
    case (kind)
      0: return {3'b000, imm6[5], rd, imm6[4:0], 2'b01};
      1: return {4'b1000, rd, 5'($urandom_range(8, 15)), 2'b10};
      2: return {4'b1001, rd, 5'($urandom_range(8, 15)), 2'b10};
      3: return {3'b101, jimm[11], jimm[4], jimm[9:8], jimm[10], jimm[6], jimm[7], jimm[3:1], jimm[5], 2'b01};
      4: return {3'b110, bimm[8], bimm[4:3], 3'($urandom_range(0, 7)), bimm[7:6], bimm[2:1], bimm[5], 2'b01};
      5: return {4'b1000, 5'd1, 5'd0, 2'b10};
      6: return {4'b1001, 5'd6, 5'd0, 2'b10};
      7: return 16'h0000;
      default: return 16'h0001;
    endcase
  endfunction

  function automatic logic [31:0] word32(int kind);
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    rd  = 5'($urandom_range(2, 31));
    rs1 = 5'($urandom_range(0, 31));
    rs2 = 5'($urandom_range(0, 31));
    case (kind)
      0: return enc_i(12'($urandom), rs1, 3'b000, rd, 7'b0010011);
      1: return enc_r(7'b0, rs2, rs1, 3'b000, rd, 7'b0110011);
      2: return enc_i(12'($urandom), rs1, 3'b010, rd, 7'b0000011);
      3: return enc_s(12'($urandom), rs2, rs1, 3'b011, 7'b0100011);
      4: return {20'($urandom), rd, 7'b0110111};
      5: return enc_b({$urandom_range(0, 2047), 1'b0}, rs2, rs1, 3'b001);
      6: return enc_j({$urandom_range(0, 1023), 1'b0}, 5'd0);
      7: return enc_j({$urandom_range(0, 1023), 1'b0}, 5'd1);
      8: return enc_i(12'd0, 5'd1, 3'b000, 5'd0, 7'b1100111);
      9: return enc_i(12'd0, 5'd6, 3'b000, 5'd1, 7'b1100111);
      10: return enc_i(12'd0, 5'd7, 3'b000, 5'd0, 7'b1100111);
      11: return enc_r(7'b0000001, rs2, rs1, 3'b000, rd, 7'b0110011);
      default: return enc_r(7'b0000001, rs2, rs1, 3'b111, rd, 7'b1010011);
    endcase
  endfunction

  // Straight-line code with a branch or jump every few instructions
  task automatic fill_code();
    int h = 0;
    while (h < CODE_HALVES - 2) begin
      int pick;
      pick = $urandom_range(0, 99);
      boundary[h] = 1'b1;
      if (pick < 35) begin
        int kind;
        kind = (pick < 20) ? $urandom_range(0, 2) : $urandom_range(3, 8);
        if ((kind == 7) && ($urandom_range(0, 3) != 0)) kind = 0;
        code[h] = rvc_word(kind);
        h += 1;
      end else begin
        logic [31:0] w;
        int kind;
        kind = (pick < 85) ? $urandom_range(0, 4) : ((pick < 95) ? $urandom_range(5, 10) : $urandom_range(11, 12));
        w = word32(kind);
        code[h] = w[15:0];
        code[h+1] = w[31:16];
        h += 2;
      end
    end
    code[CODE_HALVES-2] = 16'h0001;
    code[CODE_HALVES-1] = 16'h0001;
    place_early_branch_lines();
  endtask

  // Lines whose end would let a guess take them, each with a conditional
  // branch near the start: a bne at offset 0 before a jal, a c.beqz at
  // offset 2 in eight micro-ops, and a beq at offset 4 before a call. The
  // first two branches end within 4 bytes, so a guess must miss their lines.
  // The beq ends at byte 8 and its line still hits.
  localparam int unsigned EARLY_LINES = 3;
  logic [VA_W-1:0] early_start[EARLY_LINES];

  task automatic put_word(inout int h, input logic [31:0] w);
    boundary[h] = 1'b1;
    code[h] = w[15:0];
    boundary[h+1] = 1'b0;
    code[h+1] = w[31:16];
    h += 2;
  endtask

  task automatic put_half(inout int h, input logic [15:0] w);
    boundary[h] = 1'b1;
    code[h] = w;
    h += 1;
  endtask

  task automatic place_early_branch_lines();
    int h;
    for (int l = 0; l < EARLY_LINES; l++) begin
      early_start[l] = CODE_BASE + VA_W'((13 + l) * 4096 + (17 + l) * 64);
      h = half_index(early_start[l]);
      case (l)
        0: begin
          put_word(h, enc_b(13'd64, 5'd11, 5'd10, 3'b001));
          for (int k = 0; k < 4; k++) put_word(h, word32(0));
          put_word(h, enc_j(21'd256, 5'd0));
        end
        1: begin
          put_half(h, rvc_word(0));
          put_half(h, rvc_word(4));
          for (int k = 0; k < 6; k++) put_word(h, word32(1));
        end
        default: begin
          put_half(h, rvc_word(0));
          put_half(h, rvc_word(1));
          put_word(h, enc_b(13'd32, 5'd12, 5'd13, 3'b000));
          for (int k = 0; k < 3; k++) put_word(h, word32(0));
          put_word(h, enc_j(21'd128, 5'd1));
        end
      endcase
      // Pad to the next instruction of the random image
      while (!boundary[h]) begin
        code[h] = 16'h0001;
        boundary[h] = 1'b1;
        h++;
      end
    end
  endtask

  function automatic int half_index(logic [VA_W-1:0] va);
    return int'((va - CODE_BASE) >> 1);
  endfunction

  // Instructions of the block at start, as predecode and the decoder would give them
  function automatic int parse_block(logic [VA_W-1:0] start, output lth_uq_entry_t uop[BLOCK_MAX_INSTS]);
    int offset = 0;
    int n = 0;
    while ((n < BLOCK_MAX_INSTS) && (offset < BLOCK_WINDOW_BYTES)) begin
      int h;
      logic [15:0] lo;
      bit rvc;
      logic [31:0] raw;
      lth_decoded_t dec;
      lth_exc_e exc;
      lth_br_type_e br;
      h = half_index(start + VA_W'(offset));
      lo = code[h];
      rvc = (lo[1:0] != 2'b11);
      raw = rvc ? {16'h0, lo} : {code[h+1], lo};
      ref_decode(raw, rvc, dec, exc);
      uop[n] = '{pos: '{ptr: '0, offset: BLOCK_OFFSET_W'(offset)}, rvc: rvc, raw: raw,
                 end_of_block: 1'b0, dec: dec, exc: exc, exc_second_half: 1'b0};
      br = classify(dec);
      n++;
      offset += rvc ? 2 : 4;
      if ((br == BR_JAL) || (br == BR_CALL)) break;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Block pool and contexts
  // ---------------------------------------------------------------------------

  logic [VA_W-1:0] pool[POOL];
  lth_ctx_t contexts[CONTEXTS];
  int ctx_now;

  task automatic make_pool();
    int hot_sets[5];
    for (int k = 0; k < 5; k++) hot_sets[k] = $urandom_range(0, 63);
    for (int p = 0; p < POOL; p++) begin
      int page;
      int set;
      int offset;
      int h;
      page = $urandom_range(0, 15);
      set = ($urandom_range(0, 9) < 7) ? hot_sets[$urandom_range(0, 4)] : $urandom_range(0, 63);
      // A third of the blocks start late in their line so they spill
      offset = ($urandom_range(0, 2) == 0) ? $urandom_range(20, 31) * 2 : $urandom_range(0, 31) * 2;
      h = (page * 4096 + set * 64 + offset) / 2;
      while (!boundary[h]) h++;
      if (h > CODE_HALVES - 64) h = 0;
      pool[p] = CODE_BASE + VA_W'(h * 2);
    end
    // Same address in other contexts, and a pair that only differ above the UC index
    pool[1] = pool[0];
    pool[2] = pool[0];
    for (int l = 0; l < EARLY_LINES; l++) pool[3+l] = early_start[l];
    contexts[0] = '{priv: PRIV_S, mode: SATP_SV39, asid: 16'h0001};
    contexts[1] = '{priv: PRIV_S, mode: SATP_SV39, asid: 16'h0002};
    contexts[2] = '{priv: PRIV_U, mode: SATP_SV39, asid: 16'h0001};
    contexts[3] = '{priv: PRIV_S, mode: SATP_SV48, asid: 16'h0001};
    contexts[4] = '{priv: PRIV_M, mode: SATP_BARE, asid: 16'h0000};
    contexts[5] = '{priv: PRIV_M, mode: SATP_SV39, asid: 16'h0000};
  endtask

  // ---------------------------------------------------------------------------
  // FTQ model
  // ---------------------------------------------------------------------------

  entry_t entries[$];
  lth_ftq_ptr_t next_ptr;
  knobs_t knob;
  phase_e phase;
  int hot_base;
  logic [VA_W-1:0] last_start;
  bit last_ended_at_branch;
  int last_progress;

  function automatic int find_entry(lth_ftq_ptr_t ptr);
    for (int i = 0; i < entries.size(); i++) begin
      if ((entries[i].ptr == ptr) && (entries[i].state != ST_DONE)) return i;
    end
    return -1;
  endfunction

  function automatic int oldest_open();
    for (int i = 0; i < entries.size(); i++) begin
      if (entries[i].state != ST_DONE) return i;
    end
    return -1;
  endfunction

  task automatic new_entry();
    entry_t e;
    int n;
    int pick;
    bit follow;
    lth_uq_entry_t uops[BLOCK_MAX_INSTS];
    e = '{default: '0};
    e.ptr = next_ptr;
    next_ptr = next_ptr + 1'b1;
    // A guess of a block just built to end at a branch meets a line whose
    // end depends on a prediction
    follow = last_ended_at_branch && ($urandom_range(0, 1) == 0);
    if (follow) begin
      e.start = last_start;
    end else if (($urandom_range(0, 99) < knob.repeat_block) && (entries.size() != 0)) begin
      e.start = last_start;
    end else if ($urandom_range(0, 99) < 3) begin
      e.start = early_start[$urandom_range(0, EARLY_LINES - 1)];
    end else if ($urandom_range(0, 99) < 70) begin
      e.start = pool[(hot_base + $urandom_range(0, knob.hot - 1)) % POOL];
    end else begin
      e.start = pool[$urandom_range(0, POOL - 1)];
    end
    last_start = e.start;
    e.ctx = contexts[ctx_now];
    n = parse_block(e.start, uops);
    e.uop = uops;
    e.guess = ($urandom_range(0, 99) < knob.guess) || follow;
    last_ended_at_branch = 1'b0;
    e.cut = NO_CUT;
    e.state = ST_WAIT;
    e.uop_fault = -1;
    if (e.guess) begin
      e.pred = '{end_offset: 6'd32, taken: 1'b0, br_type: BR_NONE, next_va: e.start + 48'd32};
      e.n = n;
    end else begin
      int k;
      int end_offset;
      k = ($urandom_range(0, 1) == 0) ? n : $urandom_range(1, n);
      e.n = k;
      end_offset = int'(uops[k-1].pos.offset) + (uops[k-1].rvc ? 2 : 4);
      // An end two bytes into a 32-bit instruction
      if (!uops[k-1].rvc && ($urandom_range(0, 99) < knob.cut_end)) end_offset -= 2;
      e.pred = '{end_offset: BLOCK_OFFSET_W'(end_offset), taken: 1'b0, br_type: classify(uops[k-1].dec),
                 next_va: e.start + VA_W'(end_offset)};
      last_ended_at_branch = (k < n) && (e.pred.br_type != BR_NONE);
      if (e.pred.br_type != BR_NONE) begin
        e.pred.taken = ($urandom_range(0, 3) != 0);
        if (e.pred.taken) begin
          e.pred.next_va = ($urandom_range(0, 1) == 0) ?
              e.start + VA_W'(uops[k-1].pos.offset) + VA_W'(signed'(uops[k-1].dec.imm)) :
              pool[$urandom_range(0, POOL - 1)];
        end
      end
    end
    e.deliver_end = int'(e.uop[e.n-1].pos.offset) + (e.uop[e.n-1].rvc ? 2 : 4);
    for (int k = 0; k < e.n; k++) begin
      e.uop[k].end_of_block = (k == e.n - 1);
    end
    // Lookups that can never hit
    pick = $urandom_range(0, 99);
    if (pick < 2) begin
      e.addr_exc = EXC_PAGE_FAULT;
    end else if ((pick < 4) && (e.n > 1)) begin
      int first;
      first = $urandom_range(1, e.n - 1);
      e.begin_offset = e.uop[first].pos.offset;
      for (int k = 0; k < e.n - first; k++) e.uop[k] = e.uop[k+first];
      e.n -= first;
    end
    e.accesses = ((int'(e.start[5:0]) + e.deliver_end) > LINE_BYTES) ? 2 : 1;
    if ((int'(e.start[5:0]) + int'(e.begin_offset)) >= LINE_BYTES) e.accesses = 1;
    // Build filters
    pick = $urandom_range(0, 99);
    if (pick < knob.fault) begin
      case ($urandom_range(0, 3))
        0: e.poison = 1'b1;
        1: e.not_installed = 1'b1;
        2: e.access_fault = 1'b1;
        default: begin
          e.uop_fault = $urandom_range(0, e.n - 1);
          e.uop[e.uop_fault].exc = ($urandom_range(0, 1) == 0) ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
          e.uop[e.uop_fault].dec = '0;
        end
      endcase
    end
    for (int k = 0; k < e.n; k++) e.uop[k].pos.ptr = e.ptr;
    entries.push_back(e);
  endtask

  // ---------------------------------------------------------------------------
  // I-cache directory, as seen through fills, evictions and invalidations
  // ---------------------------------------------------------------------------

  bit dir_valid[IC_SETS][IC_WAYS];
  logic [VA_W-LINE_OFFSET_W-1:0] dir_line[IC_SETS][IC_WAYS];
  typedef struct packed {
    logic [IC_SET_W-1:0] set;
    logic [IC_WAY_W-1:0] way;
  } purge_t;
  purge_t purges[$];

  function automatic int dir_find(logic [VA_W-LINE_OFFSET_W-1:0] l);
    for (int w = 0; w < IC_WAYS; w++) begin
      if (dir_valid[l[7:0]][w] && (dir_line[l[7:0]][w] == l)) return w;
    end
    return -1;
  endfunction

  task automatic dir_fill(logic [VA_W-LINE_OFFSET_W-1:0] l);
    int way;
    int set;
    set = int'(l[7:0]);
    way = -1;
    for (int w = IC_WAYS - 1; w >= 0; w--) if (!dir_valid[set][w]) way = w;
    if ((way < 0) || ($urandom_range(0, 99) < knob.evict_ways)) way = $urandom_range(0, IC_WAYS - 1);
    if (dir_valid[set][way]) purges.push_back('{set: IC_SET_W'(set), way: IC_WAY_W'(way)});
    dir_valid[set][way] = 1'b1;
    dir_line[set][way] = l;
  endtask

  task automatic dir_invalidate();
    int set;
    int way;
    set = $urandom_range(0, IC_SETS - 1);
    // Aim at lines the code window uses
    if ($urandom_range(0, 1) == 0) set = int'(pool[$urandom_range(0, POOL - 1)][13:6]) + $urandom_range(0, 1);
    set = set % IC_SETS;
    way = $urandom_range(0, IC_WAYS - 1);
    if (dir_valid[set][way]) begin
      dir_valid[set][way] = 1'b0;
      purges.push_back('{set: IC_SET_W'(set), way: IC_WAY_W'(way)});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle stimulus, chosen at one edge for the next cycle
  // ---------------------------------------------------------------------------

  uc_in_t in_next;
  bit rewind_pending;
  lth_ftq_ptr_t rewind_ptr;
  int hit_run;
  int reset_left;

  function automatic bit pos_before(lth_ftq_ptr_t ptr, int offset, lth_fetch_pos_t point);
    return !pos_squashed('{ptr: ptr, offset: BLOCK_OFFSET_W'(offset)}, point);
  endfunction

  // Squash bookkeeping of the FTQ model: drop what the point removes
  task automatic apply_squash(lth_squash_t sq, bit rewind);
    entry_t kept[$];
    for (int i = 0; i < entries.size(); i++) begin
      entry_t e;
      e = entries[i];
      if (e.state == ST_DONE) begin
        kept.push_back(e);
        continue;
      end
      if (ftq_younger(e.ptr, sq.pos.ptr) || ((e.ptr == sq.pos.ptr) && (sq.pos.offset <= e.begin_offset))) begin
        if (rewind) begin
          lth_uq_entry_t uops[BLOCK_MAX_INSTS];
          e.state = ST_WAIT;
          e.next_uop = 0;
          e.sent = 0;
          kept.push_back(e);
        end
        continue;
      end
      if (e.ptr == sq.pos.ptr) begin
        if (int'(sq.pos.offset) < e.cut) e.cut = int'(sq.pos.offset);
        if ((e.state == ST_MISS) && (e.next_uop < e.n) && (int'(e.uop[e.next_uop].pos.offset) >= e.cut)) begin
          e.state = ST_DONE;
        end
      end
      kept.push_back(e);
    end
    entries = kept;
  endtask

  // Pick a squash point among the open entries
  function automatic bit pick_squash(output lth_squash_t sq, output bit cut_kind);
    int i;
    int open;
    entry_t e;
    open = oldest_open();
    sq = '0;
    cut_kind = 1'b0;
    if (open < 0) return 1'b0;
    i = $urandom_range(open, entries.size() - 1);
    e = entries[i];
    if (e.state == ST_DONE) return 1'b0;
    sq.pos.ptr = e.ptr;
    sq.pos.offset = e.begin_offset;
    if (avoid & AVOID_EMPTY_SLOT_SQUASH) begin
      for (int b = 0; b < BUILD_SLOTS; b++) begin
        if (model.build[b].busy && (model.build[b].ptr == e.ptr) && (model.build[b].count == 0)) return 1'b0;
      end
    end
    if ((e.state == ST_MISS) && (e.next_uop > 0)) begin
      int k;
      k = $urandom_range(e.next_uop, e.n);
      sq.pos.offset = (k == e.n) ? BLOCK_OFFSET_W'(e.deliver_end) : e.uop[k].pos.offset;
      cut_kind = 1'b1;
    end else if (((e.state == ST_MISS) || (e.state == ST_HIT)) && ($urandom_range(0, 1) == 0)) begin
      int k;
      k = $urandom_range(0, e.n);
      // A predictor answer that agrees with a guess hit's end
      if ((e.state == ST_HIT) && e.guess && ($urandom_range(0, 2) == 0)) k = e.n;
      if ((avoid & AVOID_END_SQUASH) && (e.state == ST_HIT)) k = $urandom_range(0, e.n - 1);
      sq.pos.offset = (k == e.n) ? BLOCK_OFFSET_W'(e.deliver_end) : e.uop[k].pos.offset;
      cut_kind = (sq.pos.offset > e.begin_offset);
    end
    return 1'b1;
  endfunction

  // A predictor answer for a guess hit still in flight: inside the block,
  // which cuts it, or at its end, which agrees with the line
  function automatic bit guess_squash(output lth_squash_t sq, output bit cut_kind);
    sq = '0;
    cut_kind = 1'b0;
    for (int i = 0; i < entries.size(); i++) begin
      int k;
      if ((entries[i].state != ST_HIT) || !entries[i].guess || (entries[i].n < 2)) continue;
      k = ($urandom_range(0, 1) == 0) ? entries[i].n : $urandom_range(1, entries[i].n - 1);
      if ((avoid & AVOID_END_SQUASH) && (k == entries[i].n)) return 1'b0;
      sq.pos.ptr = entries[i].ptr;
      sq.pos.offset = (k == entries[i].n) ? BLOCK_OFFSET_W'(entries[i].deliver_end) : entries[i].uop[k].pos.offset;
      cut_kind = (k != entries[i].n);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A refetch just past a block whose build is complete and not yet written
  function automatic bit end_squash(output lth_squash_t sq);
    sq = '0;
    for (int b = 0; b < BUILD_SLOTS; b++) begin
      int i;
      if (!model.build[b].busy || !model.build[b].done || model.build[b].reject) continue;
      i = -1;
      for (int k = 0; k < entries.size(); k++) if (entries[k].ptr == model.build[b].ptr) i = k;
      if ((i >= 0) && (entries[i].state != ST_DONE)) continue;
      sq.pos.ptr = model.build[b].ptr;
      sq.pos.offset = BLOCK_OFFSET_W'(model.build[b].covered_end);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // An entry that grows while its hit waits in the output register behind an
  // older block: a squash that continues the entry at the block end, then a
  // few cycles later, before the queue takes the block, one of
  //   a squash in a younger entry,
  //   a squash that ends the entry at the same point after all,
  //   a second continuing squash further into the entry.
  typedef enum int {
    GROW_YOUNGER,
    GROW_ENDS,
    GROW_FURTHER
  } grow_kind_e;

  bit grow_active;
  lth_ftq_ptr_t grow_ptr;
  int grow_end;
  int grow_wait;
  grow_kind_e grow_kind;

  function automatic bit grow_squash(output lth_squash_t sq, output bit goes_on);
    int open;
    int i;
    sq = '0;
    goes_on = 1'b1;
    open = oldest_open();
    if (!grow_active) begin
      if (!model.out_valid || (open < 0) || (entries[open].ptr == model.out_ptr) || ($urandom_range(0, 15) != 0)) begin
        return 1'b0;
      end
      i = find_entry(model.out_ptr);
      if ((i < 0) || (entries[i].state != ST_HIT)) return 1'b0;
      grow_active = 1'b1;
      grow_ptr = model.out_ptr;
      grow_end = entries[i].deliver_end;
      grow_wait = $urandom_range(2, 4);
      grow_kind = grow_kind_e'($urandom_range(0, 2));
      sq.pos.ptr = grow_ptr;
      sq.pos.offset = BLOCK_OFFSET_W'(grow_end);
      return 1'b1;
    end

    if (grow_wait > 0) begin
      grow_wait--;
      return 1'b0;
    end

    grow_active = 1'b0;
    if (!model.out_valid || (model.out_ptr != grow_ptr)) return 1'b0;
    if (grow_kind == GROW_ENDS) begin
      sq.pos.ptr = grow_ptr;
      sq.pos.offset = BLOCK_OFFSET_W'(grow_end);
      goes_on = 1'b0;
      cov[COV_GROWN_ENDS]++;
      return 1'b1;
    end
    if (grow_kind == GROW_FURTHER) begin
      sq.pos.ptr = grow_ptr;
      sq.pos.offset = BLOCK_OFFSET_W'(grow_end + 2 * $urandom_range(1, 4));
      cov[COV_GROWN_TWICE]++;
      return 1'b1;
    end
    for (i = 0; i < entries.size(); i++) begin
      entry_t e;
      e = entries[i];
      if (!ftq_younger(e.ptr, grow_ptr) || (e.state == ST_DONE)) continue;
      sq.pos.ptr = e.ptr;
      sq.pos.offset = e.begin_offset;
      // Points inside an entry only where the other squashes place them, not
      // during its lookup
      if (((e.state == ST_HIT) || ((e.state == ST_MISS) && (e.next_uop == 0))) && (e.n > 1) &&
          ($urandom_range(0, 1) == 0)) begin
        sq.pos.offset = e.uop[$urandom_range(1, e.n - 1)].pos.offset;
      end
      cov[COV_GROWN_HELD]++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A squash that ends an entry inside one of its 32-bit instructions, as an
  // override from an aliased BTB entry does, in a block that hit and is
  // still held here or in the block the queue took in the last cycle
  function automatic bit inside_squash(output lth_squash_t sq);
    int points[$];
    sq = '0;
    if (model.sent_valid && ($urandom_range(0, 1) == 0)) begin
      for (int k = 0; k < model.sent_count; k++) begin
        if (!model.sent_lane[k].rvc) points.push_back(int'(model.sent_lane[k].pos.offset) + 2);
      end
      if (points.size() != 0) begin
        sq.pos.ptr = model.sent_ptr;
        sq.pos.offset = BLOCK_OFFSET_W'(points[$urandom_range(0, points.size() - 1)]);
        cov[COV_INSIDE_SENT]++;
        return 1'b1;
      end
    end
    for (int i = 0; i < entries.size(); i++) begin
      if (entries[i].state != ST_HIT) continue;
      for (int k = 0; k < entries[i].n; k++) begin
        if (!entries[i].uop[k].rvc && (int'(entries[i].uop[k].pos.offset) + 2 < entries[i].deliver_end)) begin
          points.push_back(int'(entries[i].uop[k].pos.offset) + 2);
        end
      end
      if (points.size() == 0) continue;
      sq.pos.ptr = entries[i].ptr;
      sq.pos.offset = BLOCK_OFFSET_W'(points[$urandom_range(0, points.size() - 1)]);
      cov[COV_INSIDE_HELD]++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The first position nothing has been written at yet
  function automatic lth_squash_t first_undelivered();
    lth_squash_t sq;
    int open;
    sq = '0;
    open = oldest_open();
    if (open < 0) begin
      sq.pos.ptr = next_ptr;
      return sq;
    end
    sq.pos.ptr = entries[open].ptr;
    sq.pos.offset = entries[open].begin_offset;
    if ((entries[open].state == ST_MISS) && (entries[open].next_uop > 0)) begin
      sq.pos.offset = (entries[open].next_uop == entries[open].n) ?
          BLOCK_OFFSET_W'(entries[open].deliver_end) : entries[open].uop[entries[open].next_uop].pos.offset;
    end
    return sq;
  endfunction

  task automatic plan_cycle();
    uc_in_t n;
    int open;
    int lanes;
    bit squash_now;
    lth_squash_t sq;
    bit cut_kind;
    bit goes_on;
    n = '{default: '0};
    n.ctx = contexts[ctx_now];
    n.inject = in_next.inject;
    squash_now = 1'b0;
    goes_on = 1'b1;

    // Redirects: a refetch rewind first, then a clear, then a plain squash
    if (rewind_pending) begin
      sq = '0;
      sq.pos.ptr = rewind_ptr;
      sq.delivery_only = 1'b1;
      squash_now = 1'b1;
      rewind_pending = 1'b0;
      apply_squash(sq, 1'b1);
    end else if ($urandom_range(0, 999) < knob.clear) begin
      bit whole;
      sq = first_undelivered();
      squash_now = 1'b1;
      n.clear = 1'b1;
      if (model.busy_slots() != 0) cov[COV_CLEAR_COLLECTING]++;
      if (model.write_pending()) cov[COV_CLEAR_WAITING]++;
      whole = (sq.pos.offset <= find_begin(sq.pos.ptr));
      apply_squash(sq, 1'b0);
      next_ptr = whole ? sq.pos.ptr : sq.pos.ptr + 1'b1;
      if ($urandom_range(0, 1) == 0) ctx_now = $urandom_range(0, CONTEXTS - 1);
    end else if ((phase == PHASE_CLEAR) && model.ev.build_completed && !model.ev.build_dropped_bad &&
                 ($urandom_range(0, 1) == 0)) begin
      // Aim a clear at the cycle in which the block just completed can be written
      bit whole;
      sq = first_undelivered();
      squash_now = 1'b1;
      n.clear = 1'b1;
      cov[COV_CLEAR_WAITING]++;
      whole = (sq.pos.offset <= find_begin(sq.pos.ptr));
      apply_squash(sq, 1'b0);
      next_ptr = whole ? sq.pos.ptr : sq.pos.ptr + 1'b1;
    end else if (grow_squash(sq, goes_on)) begin
      bit whole;
      squash_now = 1'b1;
      whole = (sq.pos.offset <= find_begin(sq.pos.ptr));
      apply_squash(sq, 1'b0);
      next_ptr = whole ? sq.pos.ptr : sq.pos.ptr + 1'b1;
    end else if ((($urandom_range(0, 999) < knob.squash) || ((phase == PHASE_ENDS) && model.ev.build_completed)) &&
                 end_squash(sq)) begin
      squash_now = 1'b1;
      apply_squash(sq, 1'b0);
      next_ptr = sq.pos.ptr + 1'b1;
    end else if (($urandom_range(0, 999) < knob.squash / 2) && inside_squash(sq)) begin
      squash_now = 1'b1;
      goes_on = 1'b0;
      apply_squash(sq, 1'b0);
      next_ptr = sq.pos.ptr + 1'b1;
    end else if ((($urandom_range(0, 999) < knob.squash) && pick_squash(sq, cut_kind)) ||
                 (($urandom_range(0, 99) < knob.guess / 3) && guess_squash(sq, cut_kind))) begin
      bit whole;
      squash_now = 1'b1;
      if (cut_kind) cov[COV_SQUASH_CUT]++;
      begin
        int target;
        target = find_entry(sq.pos.ptr);
        if ((target >= 0) && (entries[target].state == ST_HIT) && entries[target].guess) begin
          if (int'(sq.pos.offset) == entries[target].deliver_end) cov[COV_GUESS_END_POINT]++;
          else if (cut_kind) cov[COV_GUESS_CUT]++;
        end
      end
      whole = (sq.pos.offset <= find_begin(sq.pos.ptr));
      apply_squash(sq, 1'b0);
      next_ptr = whole ? sq.pos.ptr : sq.pos.ptr + 1'b1;
      if ($urandom_range(0, 4) == 0) ctx_now = $urandom_range(0, CONTEXTS - 1);
    end
    n.squash_valid = squash_now;
    n.squash = sq;
    // Only the grown entry's own case ends an entry at its squash
    n.squash_continue = goes_on;
    n.ctx = contexts[ctx_now];

    // Purges: two ports, each one set with a mask of ways
    if ($urandom_range(0, 999) < knob.invalidate) dir_invalidate();
    if ($urandom_range(0, 999) < knob.invalidate / 2) dir_invalidate();
    for (int port = 0; port < 2; port++) begin
      purge_t left[$];
      if ((purges.size() == 0) || ($urandom_range(0, 3) == 0)) continue;
      n.purge_valid[port] = 1'b1;
      n.purge_set[port] = purges[0].set;
      n.purge_ways[port] = '0;
      foreach (purges[k]) begin
        if (purges[k].set == n.purge_set[port]) n.purge_ways[port][purges[k].way] = 1'b1;
        else left.push_back(purges[k]);
      end
      purges = left;
    end

    if (!squash_now) begin
      // Lookup, held until taken
      while ((entries.size() < MAX_ENTRIES) && ((entries.size() == 0) || (entries[entries.size()-1].state != ST_WAIT))) begin
        new_entry();
      end
      for (int i = 0; i < entries.size(); i++) begin
        if (entries[i].state == ST_WAIT) begin
          if (req_valid || ($urandom_range(0, 99) >= knob.stall)) begin
            n.req_valid = 1'b1;
            n.req = '{ptr: entries[i].ptr, start_va: entries[i].start, begin_offset: entries[i].begin_offset,
                      pred: entries[i].pred, addr_exc: entries[i].addr_exc};
            n.guess = entries[i].guess;
            n.ctx = entries[i].ctx;
          end
          break;
        end
      end

      // Fetch-path line accesses, oldest block first
      if ((purges.size() == 0) && (n.purge_valid == '0)) begin
        for (int i = 0; i < entries.size(); i++) begin
          entry_t e;
          logic [VA_W-LINE_OFFSET_W-1:0] l;
          int way;
          e = entries[i];
          if ((e.state != ST_MISS) || (e.sent >= e.accesses)) continue;
          l = e.start[VA_W-1:LINE_OFFSET_W] + VA_W'((int'(e.begin_offset) + int'(e.start[5:0])) >= LINE_BYTES) +
              VA_W'(e.sent);
          if (e.not_installed) begin
            way = $urandom_range(0, IC_WAYS - 1);
          end else begin
            way = dir_find(l);
            if (way < 0) begin
              dir_fill(l);
              break;
            end
          end
          n.line_valid = 1'b1;
          n.line = '0;
          n.line.ptr = e.ptr;
          n.line.start_va = e.start;
          n.line.line_va = l;
          n.line.installed = !e.not_installed;
          n.line.poison = e.poison ? 2'b01 << e.sent : '0;
          n.line.exc = e.access_fault ? EXC_ACCESS_FAULT : EXC_NONE;
          n.line.set = l[7:0];
          n.line.way = IC_WAY_W'(way);
          entries[i].sent++;
          entries[i].access_cycle = cycle;
          break;
        end
      end

      // Decoder lanes, only for the oldest open blocks and in order
      lanes = $urandom_range(0, 99) < knob.stall ? 0 : $urandom_range(1, DECODE_WIDTH);
      open = oldest_open();
      for (int lane = 0; (lane < lanes) && (open >= 0) && (open < entries.size()); ) begin
        entry_t e;
        e = entries[open];
        // Decode follows the last line access by at least three cycles, as f2 does d1
        if ((e.state != ST_MISS) || (e.sent < e.accesses) || (cycle < e.access_cycle + 3)) break;
        if ((e.next_uop >= e.n) || (int'(e.uop[e.next_uop].pos.offset) >= e.cut)) begin
          entries[open].state = ST_DONE;
          open++;
          continue;
        end
        n.dec_valid[lane] = 1'b1;
        n.dec_entry[lane] = e.uop[e.next_uop];
        entries[open].next_uop++;
        lane++;
        if ((entries[open].next_uop >= e.n) || (int'(e.uop[entries[open].next_uop].pos.offset) >= e.cut)) begin
          note_decode_end(entries[open]);
          entries[open].state = ST_DONE;
          open++;
        end
      end
    end

    // Queue: takes the held block once everything older is written
    open = oldest_open();
    n.uq_ready = ($urandom_range(0, 99) >= knob.stall);
    if (model.out_valid && !((open >= 0) && (entries[open].ptr == model.out_ptr))) n.uq_ready = 1'b0;
    // The queue takes one path a cycle
    if (n.dec_valid != '0) n.uq_ready = 1'b0;

    // Injection, held until done
    // The arm drops for at least a cycle between injections, because the unit arms on its rise
    if (!n.inject.arm && !in_now.inject.arm && ($urandom_range(0, 999) < knob.inject)) begin
      n.inject.arm = 1'b1;
      n.inject.array = ($urandom_range(0, 1) == 0) ? ARRAY_UC_TAG : ARRAY_UC_DATA;
      n.inject.bit_index = (n.inject.array == ARRAY_UC_TAG) ? $urandom_range(0, 63) : $urandom_range(0, 931);
    end

    in_next = n;
  endtask

  function automatic logic [BLOCK_OFFSET_W-1:0] find_begin(lth_ftq_ptr_t ptr);
    int i;
    i = find_entry(ptr);
    return (i < 0) ? '0 : entries[i].begin_offset;
  endfunction

  function automatic void note_decode_end(entry_t e);
    if (e.begin_offset != 0 || e.addr_exc != EXC_NONE || e.cut != NO_CUT) return;
    if (e.poison) cov[COV_FILTER_POISON]++;
    if (e.not_installed) cov[COV_FILTER_NOT_INSTALLED]++;
    if (e.access_fault) cov[COV_FILTER_ACCESS_FAULT]++;
    if (e.uop_fault >= 0) cov[COV_FILTER_UOP_FAULT]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic string entry_string(lth_uq_entry_t e);
    return $sformatf("ptr %0d.%0d off %0d rvc %0b raw %h eob %0b op %0d exc %0d", e.pos.ptr.wrap, e.pos.ptr.idx,
                     e.pos.offset, e.rvc, e.raw, e.end_of_block, e.dec.op, e.exc);
  endfunction

  task automatic check_outputs();
    uc_late_t x;
    x = model.late;

    // Output register
    for (int k = 0; k < UC_WIDTH; k++) begin
      bit want;
      want = model.out_valid && (k < model.out_count);
      if (uq_valid[k] !== want) begin
        fail($sformatf("uc_uq_valid_u2[%0d] is %0b, model %0b (dut lane %s)", k, uq_valid[k], want,
                       entry_string(uq_entry[k])));
      end else if (want && (uq_entry[k] !== model.out_lane[k])) begin
        fail($sformatf("lane %0d: dut %s / model %s", k, entry_string(uq_entry[k]), entry_string(model.out_lane[k])));
      end
    end

    // Registered reports
    if (touch_valid !== x.touch_valid) begin
      fail($sformatf("uc_icache_touch_valid %b, model %b", touch_valid, x.touch_valid));
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (x.touch_valid[k] && ((touch_set[k] !== x.touch_set[k]) || (touch_way[k] !== x.touch_way[k]))) begin
          fail($sformatf("touch %0d: set %0d way %0d, model set %0d way %0d", k, touch_set[k], touch_way[k],
                         x.touch_set[k], x.touch_way[k]));
        end
      end
    end
    if ((tag_err_valid !== x.tag_err_valid) || (x.tag_err_valid && (tag_err !== x.tag_err))) begin
      fail($sformatf("tag error report %0b %p, model %0b %p", tag_err_valid, tag_err, x.tag_err_valid, x.tag_err));
    end
    if ((data_err_valid !== x.data_err_valid) || (x.data_err_valid && (data_err !== x.data_err))) begin
      fail($sformatf("data error report %0b %p, model %0b %p", data_err_valid, data_err, x.data_err_valid,
                     x.data_err));
    end
    if ((refetch_valid !== x.refetch_valid) || (x.refetch_valid && (refetch_pos !== x.refetch_pos))) begin
      fail($sformatf("refetch %0b %p, model %0b %p", refetch_valid, refetch_pos, x.refetch_valid, x.refetch_pos));
    end
    if ((fix_valid !== x.fix_valid) || (x.fix_valid && (fix !== x.fix))) begin
      fail($sformatf("fix %0b %p, model %0b %p", fix_valid, fix, x.fix_valid, x.fix));
    end
    if ((info_valid !== x.info_valid) || (x.info_valid && (info !== x.info))) begin
      fail($sformatf("info %0b %p, model %0b %p", info_valid, info, x.info_valid, x.info));
    end
  endtask

  // Stored line against the model, through the backdoor
  task automatic check_line(int set, int way);
    lth_uc_line_view_t v;
    uc_line_t m;
    v = dut.backdoor_read_line(set, way);
    m = model.line[set][way];
    // The stored line against the code image, whatever the model holds
    if (v.valid && v.tag_parity_ok && v.data_parity_ok) begin
      lth_uq_entry_t uops[BLOCK_MAX_INSTS];
      int n;
      n = parse_block(v.start_va, uops);
      for (int k = 0; k < UC_WIDTH; k++) begin
        if (!v.slot[k].valid) break;
        if ((k >= n) || (v.slot[k].offset !== uops[k].pos.offset) || (v.slot[k].raw !== uops[k].raw)) begin
          fail($sformatf("stored line at set %0d way %0d (start %h) slot %0d holds %h at %0d, the code has %h at %0d",
                         set, way, v.start_va, k, v.slot[k].raw, v.slot[k].offset, uops[k].raw,
                         uops[k].pos.offset));
          break;
        end
      end
    end
    if (v.valid !== m.valid) begin
      fail($sformatf("set %0d way %0d valid %0b, model %0b", set, way, v.valid, m.valid));
      return;
    end
    if (!m.valid) return;
    if ((v.tag_parity_ok !== !m.tag_bad) || (v.data_parity_ok !== (m.data_bad == '0))) begin
      fail($sformatf("set %0d way %0d parity ok %0b/%0b, model %0b/%0b", set, way, v.tag_parity_ok,
                     v.data_parity_ok, !m.tag_bad, m.data_bad == '0));
    end
    if (m.tag_bad || (m.data_bad != '0)) return;
    if ((v.start_va !== m.start_va) || (v.priv !== m.priv) || (v.mode !== m.mode) || (v.asid !== m.asid) ||
        (int'(v.covered_end) != m.covered_end)) begin
      fail($sformatf("set %0d way %0d tag %h %0d %0d %h end %0d, model %h %0d %0d %h end %0d", set, way,
                     v.start_va, v.priv, v.mode, v.asid, v.covered_end, m.start_va, m.priv, m.mode, m.asid,
                     m.covered_end));
    end
    if ((v.start_key.set_high !== m.start_high) || (v.start_key.way !== m.start_way) ||
        (v.spill_key.valid !== m.spill) || (m.spill && (v.spill_key.way !== m.spill_way))) begin
      fail($sformatf("set %0d way %0d keys %p %p, model %0d/%0d spill %0b/%0d", set, way, v.start_key,
                     v.spill_key, m.start_high, m.start_way, m.spill, m.spill_way));
    end
    for (int k = 0; k < UC_WIDTH; k++) begin
      if (v.slot[k].valid !== m.slot[k].valid) begin
        fail($sformatf("set %0d way %0d slot %0d valid %0b, model %0b", set, way, k, v.slot[k].valid,
                       m.slot[k].valid));
      end else if (m.slot[k].valid && ((v.slot[k].offset !== m.slot[k].offset) || (v.slot[k].rvc !== m.slot[k].rvc) ||
                                       (v.slot[k].raw !== m.slot[k].raw) || (v.slot[k].dec !== m.slot[k].dec) ||
                                       (v.slot[k].exc !== m.slot[k].exc) ||
                                       (v.slot[k].br_type !== m.slot[k].br_type))) begin
        fail($sformatf("set %0d way %0d slot %0d differs (br_type %0d, model %0d)", set, way, k, v.slot[k].br_type,
                       m.slot[k].br_type));
      end
    end
  endtask

  // Every line the model holds must be the decode of the code image at its start
  task automatic check_line_memory(int set, int way);
    uc_line_t m;
    lth_uq_entry_t uops[BLOCK_MAX_INSTS];
    int n;
    m = model.line[set][way];
    if (!m.valid || m.tag_bad || (m.data_bad != '0)) return;
    n = parse_block(m.start_va, uops);
    for (int k = 0; k < UC_WIDTH; k++) begin
      if (!m.slot[k].valid) break;
      if ((k >= n) || (m.slot[k].offset !== uops[k].pos.offset) || (m.slot[k].raw !== uops[k].raw) ||
          (m.slot[k].dec !== uops[k].dec)) begin
        fail($sformatf("line at set %0d way %0d (start %h) slot %0d is not the code at its address", set, way,
                       m.start_va, k));
        return;
      end
    end
    // Inclusion: the start line and any spill line are in the I-cache where the keys say
    if (purge_pending({m.start_high, 6'(set)}, m.start_way)) return;
    if (!dir_valid[{m.start_high, 6'(set)}][m.start_way] ||
        (dir_line[{m.start_high, 6'(set)}][m.start_way] != m.start_va[VA_W-1:LINE_OFFSET_W])) begin
      fail($sformatf("line at set %0d way %0d (start %h) outlived its I-cache start line", set, way, m.start_va));
    end
  endtask

  // An eviction already taken from the directory whose purge has not reached the unit
  function automatic bit purge_pending(logic [IC_SET_W-1:0] set, logic [IC_WAY_W-1:0] way);
    foreach (purges[k]) if ((purges[k].set == set) && (purges[k].way == way)) return 1'b1;
    for (int p = 0; p < 2; p++) begin
      if (in_now.purge_valid[p] && (in_now.purge_set[p] == set) && in_now.purge_ways[p][way]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic sweep();
    for (int s = 0; s < UC_SETS; s++) begin
      for (int w = 0; w < UC_WAYS; w++) begin
        check_line(s, w);
        check_line_memory(s, w);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  function automatic knobs_t knobs_for(phase_e p);
    knobs_t k;
    k = '{hot: 6, guess: 10, cut_end: 3, fault: 4, evict_ways: 5, invalidate: 5, squash: 8, clear: 1, flip: 0,
          inject: 0, reset: 0, stall: 15, repeat_block: 5};
    case (p)
      PHASE_STREAM: begin
        k.hot = 4;
        k.stall = 5;
        k.squash = 2;
        k.fault = 0;
        k.invalidate = 0;
        k.clear = 0;
      end
      PHASE_ENDS: begin
        k.guess = 30;
        k.cut_end = 25;
      end
      PHASE_FILTER: begin
        k.fault = 40;
        k.repeat_block = 50;
        k.hot = 10;
      end
      PHASE_PURGE: begin
        k.evict_ways = 60;
        k.invalidate = 80;
        k.hot = 12;
      end
      PHASE_CLEAR: begin
        k.clear = 25;
        k.squash = 2;
      end
      PHASE_PARITY: begin
        k.flip = 40;
        k.inject = 20;
      end
      default: begin
        k.hot = 16;
        k.guess = 15;
        k.cut_end = 8;
        k.fault = 10;
        k.invalidate = 20;
        k.squash = 20;
        k.clear = 4;
        k.flip = 10;
        k.inject = 5;
        k.reset = 2;
        k.stall = 30;
      end
    endcase
    return k;
  endfunction

  // Backdoor flips on lines that no lookup is reading
  task automatic flip_bits();
    int set;
    int way;
    set = $urandom_range(0, UC_SETS - 1);
    way = $urandom_range(0, UC_WAYS - 1);
    if (!model.line[set][way].valid || model.line[set][way].tag_bad || (model.line[set][way].data_bad != '0) ||
        model.set_in_flight(set) || (req_valid && (int'(req.start_va[11:6]) == set))) begin
      return;
    end
    if ($urandom_range(0, 1) == 0) begin
      dut.backdoor_flip_tag(set, way, $urandom_range(0, TAG_WORD_BITS - 1));
      model.line[set][way].tag_bad = 1'b1;
    end else begin
      int b;
      int k;
      b = $urandom_range(0, ROW_BITS - 1);
      dut.backdoor_flip_data(set, way, b);
      k = (b >= ROW_PARITY_LSB) ? b - ROW_PARITY_LSB : b / SLOT_BITS;
      model.line[set][way].data_bad[k] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------

  uc_in_t in_now;
  bit arm_before;

  task automatic drive(uc_in_t n);
    recovery_ctx <= n.ctx;
    squash_valid <= n.squash_valid;
    squash <= n.squash;
    squash_continue <= n.squash_continue;
    clear_valid <= n.clear;
    req_valid <= n.req_valid;
    req <= n.req;
    req_guess <= n.guess;
    purge_valid <= n.purge_valid;
    purge_set[0] <= n.purge_set[0];
    purge_set[1] <= n.purge_set[1];
    purge_ways[0] <= n.purge_ways[0];
    purge_ways[1] <= n.purge_ways[1];
    line_valid <= n.line_valid;
    line <= n.line;
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      decode_valid[k] <= n.dec_valid[k];
      decode_entry[k] <= n.dec_entry[k];
    end
    uq_ready <= n.uq_ready;
    inject <= n.inject;
  endtask

  task automatic reset_testbench();
    entries.delete();
    purges.delete();
    for (int s = 0; s < IC_SETS; s++) for (int w = 0; w < IC_WAYS; w++) dir_valid[s][w] = 1'b0;
    next_ptr = '{wrap: 1'($urandom), idx: FTQ_IDX_W'($urandom)};
    rewind_pending = 1'b0;
    grow_active = 1'b0;
    data_writes.delete();
    tag_writes.delete();
    in_next = '{default: '0};
    in_next.ctx = contexts[ctx_now];
    model.reset();
  endtask

  task automatic update_entries();
    uc_event_t ev;
    int i;
    ev = model.ev;
    if (ev.decided) begin
      i = find_entry(ev.decided_ptr);
      if ((i >= 0) && (entries[i].state == ST_LOOKUP)) begin
        entries[i].state = ev.hit ? ST_HIT : ST_MISS;
        if (ev.hit && entries[i].guess && (int'(entries[i].pred.end_offset) > entries[i].deliver_end)) cov[COV_GUESS_HIT]++;
        if (ev.hit && entries[i].guess && (entries[i].start == early_start[EARLY_LINES-1])) cov[COV_GUESS_BOUNDARY_HIT]++;
        if (ev.hit && (entries[i].ctx.priv == PRIV_M) && (entries[i].ctx.mode != SATP_BARE)) cov[COV_MODE_ALIAS_HIT]++;
      end
    end
    if (ev.out_taken) begin
      i = find_entry(ev.out_ptr);
      if (i >= 0) begin
        entries[i].state = ST_DONE;
        hit_run++;
        if (hit_run >= 4) cov[COV_STREAM_RUN]++;
      end
    end else if (in_now.uq_ready) begin
      hit_run = 0;
    end
    if (model.late.refetch_valid) begin
      i = find_entry(model.late.refetch_pos.ptr);
      if (i >= 0) begin
        entries[i].state = ST_REFUSED;
        rewind_pending = 1'b1;
        rewind_ptr = entries[i].ptr;
      end
    end
    if (ev.hit) cov[COV_HIT]++;
    if (ev.refused) cov[COV_REFUSED]++;
    if (ev.grown_refused) cov[COV_GROWN_REFUSED]++;
    if (ev.build_duplicate) cov[COV_DUPLICATE]++;
    if (ev.build_full) cov[COV_SLOTS_FULL]++;
    if (ev.purged_lines != 0) cov[COV_PURGE_START]++;
    if (ev.purged_spill) cov[COV_PURGE_SPILL]++;
    if (ev.held_for_order) cov[COV_HELD_FOR_ORDER]++;
    if (ev.write_forwarded) cov[COV_WRITE_FORWARD]++;
    if (ev.guess_matched && ev.guess_early && (ev.guess_kind inside {END_EIGHT, END_JUMP}))
      cov[COV_GUESS_EARLY_MISS]++;
    if (ev.wrote) cov[COV_BUILD_WRITE]++;
    if (ev.write_overwrote) cov[COV_OVERWRITE]++;
    if (ev.write_victim) cov[COV_VICTIM]++;
    if (in_now.inject_done && (in_now.inject.array == ARRAY_UC_TAG)) cov[COV_INJECT_TAG]++;
    if (in_now.inject_done && (in_now.inject.array == ARRAY_UC_DATA)) cov[COV_INJECT_DATA]++;
    if (ev.tag_error) cov[COV_TAG_ERROR]++;
    if (ev.data_error) cov[COV_DATA_ERROR]++;
    if (model.late.fix_valid) cov[COV_FIX]++;
    if (model.late.fix_valid && model.late.fix_yield) cov[COV_GUESS_YIELD]++;
    if (ev.guess_matched) begin
      case (ev.guess_kind)
        END_EIGHT: cov[COV_GUESS_EIGHT]++;
        END_JUMP: cov[COV_GUESS_JUMP]++;
        END_COND: cov[COV_GUESS_MISS_COND]++;
        END_INDIRECT: cov[COV_GUESS_MISS_INDIRECT]++;
        default: cov[COV_GUESS_MISS_OTHER]++;
      endcase
    end
    if (model.late.touch_valid[1]) cov[COV_SPILL_HIT]++;
    if (ev.decided && !ev.hit && ev.build_started) begin
      for (int b = 0; b < BUILD_SLOTS; b++) begin
        if (model.build[b].busy && model.build[b].has_way && (model.build[b].ptr == ev.decided_ptr)) begin
          cov[COV_MISS_COVERED_END]++;
        end
      end
    end
    while ((entries.size() != 0) && (entries[0].state == ST_DONE)) begin
      void'(entries.pop_front());
      last_progress = cycle;
    end
  endtask

  int busy_before[BUILD_SLOTS];

  localparam int unsigned WRITE_BOUND = 300;
  int pend_age[BUILD_SLOTS];

  // A completed build must be written within a bound
  task automatic check_write_progress();
    for (int b = 0; b < BUILD_SLOTS; b++) begin
      if (model.build[b].busy && model.build[b].done && !model.build[b].reject) begin
        pend_age[b]++;
        if (pend_age[b] == WRITE_BOUND) begin
          fail($sformatf("build of %h (ptr %0d.%0d) completed but not written in %0d cycles", model.build[b].start_va,
                         model.build[b].ptr.wrap, model.build[b].ptr.idx, WRITE_BOUND));
        end
      end else begin
        pend_age[b] = 0;
      end
    end
  endtask


  bit dut_valid_seen[UC_SETS][UC_WAYS];

  int dump_set = -1;

  task automatic trace_cycle();
    string text;
    if (dump_set >= 0) begin
      for (int w = 0; w < UC_WAYS; w++) begin
        lth_uc_line_view_t v;
        v = dut.backdoor_read_line(dump_set, w);
        $display("   set %0d way %0d: valid %0b %h ctx %0d/%0d/%0d end %0d tag ok %0b / model %0b %h", dump_set, w,
                 v.valid, v.start_va, v.priv, v.mode, v.asid, v.covered_end, v.tag_parity_ok,
                 model.line[dump_set][w].valid, model.line[dump_set][w].start_va);
      end
    end
    for (int s = 0; s < UC_SETS; s++) begin
      for (int w = 0; w < UC_WAYS; w++) begin
        lth_uc_line_view_t v;
        v = dut.backdoor_read_line(s, w);
        if (v.valid != dut_valid_seen[s][w]) begin
          $display("   dut line %0d/%0d valid %0b %h end %0d", s, w, v.valid, v.start_va, v.covered_end);
        end
        dut_valid_seen[s][w] = v.valid;
      end
    end
    text = $sformatf("%0d:", cycle);
    if (in_now.req_valid) begin
      text = {text, $sformatf(" req %0d.%0d %h b%0d end %0d g%0d ctx %0d/%0d/%0d rdy %0b", in_now.req.ptr.wrap,
                              in_now.req.ptr.idx, in_now.req.start_va, in_now.req.begin_offset,
                              in_now.req.pred.end_offset, in_now.guess, in_now.ctx.priv, in_now.ctx.mode,
                              in_now.ctx.asid, req_ready)};
    end
    if (in_now.squash_valid) begin
      text = {text, $sformatf(" squash %0d.%0d+%0d%s", in_now.squash.pos.ptr.wrap, in_now.squash.pos.ptr.idx,
                              in_now.squash.pos.offset, in_now.clear ? " clear" : "")};
    end
    for (int p = 0; p < 2; p++) begin
      if (in_now.purge_valid[p]) text = {text, $sformatf(" purge %0d/%b", in_now.purge_set[p], in_now.purge_ways[p])};
    end
    if (in_now.line_valid) begin
      text = {text, $sformatf(" line %0d.%0d %h way %0d", in_now.line.ptr.wrap, in_now.line.ptr.idx,
                              in_now.line.line_va, in_now.line.way)};
    end
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      if (in_now.dec_valid[k]) begin
        text = {text, $sformatf(" d%0d.%0d+%0d%s", in_now.dec_entry[k].pos.ptr.wrap, in_now.dec_entry[k].pos.ptr.idx,
                                in_now.dec_entry[k].pos.offset, in_now.dec_entry[k].end_of_block ? "e" : "")};
      end
    end
    if (in_now.uq_ready) text = {text, " uq_ready"};
    if (in_now.inject.arm) text = {text, $sformatf(" inject %0d/%0d", in_now.inject.array, in_now.inject.bit_index)};
    if (inject_done) text = {text, " INJECT_DONE"};
    if (model.out_valid) text = {text, $sformatf(" out %0d.%0d x%0d", model.out_ptr.wrap, model.out_ptr.idx,
                                                 model.out_count)};
    if (take_valid) text = {text, $sformatf(" TAKE %0d.%0d", take_ptr.wrap, take_ptr.idx)};
    begin
      logic [BUILD_SLOTS-1:0] mask;
      for (int b = 0; b < BUILD_SLOTS; b++) mask[b] = model.build[b].busy;
      text = {text, $sformatf(" [dut slots %b model %b]", dut.build_busy, mask)};
    end
    $display("%s", text);
  endtask

  task automatic trace_events();
    uc_event_t ev;
    ev = model.ev;
    if (ev.decided) begin
      $display("   decided %0d.%0d hit %0b", ev.decided_ptr.wrap, ev.decided_ptr.idx, ev.hit);
      for (int w = 0; w < UC_WAYS; w++) begin
        uc_line_t l;
        l = model.line[ev.decided_set][w];
        if (l.valid) begin
          $display("     line %0d/%0d %h ctx %0d/%0d/%0d end %0d", ev.decided_set, w, l.start_va, l.priv, l.mode,
                   l.asid, l.covered_end);
        end
      end
    end
    if (ev.build_started || ev.build_duplicate || ev.build_full) begin
      $display("   build start %0b dup %0b full %0b", ev.build_started, ev.build_duplicate, ev.build_full);
    end
    if (ev.build_completed) $display("   build completed, dropped %0b", ev.build_dropped_bad);
    if (ev.purged_lines != 0) $display("   purged %0d lines", ev.purged_lines);
    for (int b = 0; b < BUILD_SLOTS; b++) begin
      if (model.build[b].busy) begin
        $display("   slot %0d ptr %0d.%0d %h n%0d done %0b start %0b spill %0b bad %0b way %0d", b, model.build[b].ptr.wrap,
                 model.build[b].ptr.idx, model.build[b].start_va, model.build[b].count, model.build[b].done,
                 model.build[b].start_seen, model.build[b].spill_seen, model.build[b].bad,
                 model.build[b].has_way ? model.build[b].way : -1);
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      take_before = 1'b0;
      if (req_ready || take_valid || take_valid_u2 || decide_valid || ftq_fix_valid || (touch_valid != '0) || (uq_valid != '0) || info_valid || fix_valid ||
          refetch_valid || tag_err_valid || data_err_valid || inject_done) begin
        fail("a ready or valid output is high in reset");
      end
      reset_left--;
      if (reset_left <= 0) begin
        // A lookup waits in the first cycle out of reset
        rst_n <= 1'b1;
        plan_cycle();
      end
      drive(in_next);
    end else begin
      // This cycle's inputs as the unit saw them
      in_now = in_next;
      in_now.req_ready = req_ready;
      if (in_now.req_valid && req_ready) begin
        int i;
        i = find_entry(in_now.req.ptr);
        if (i >= 0) entries[i].state = ST_LOOKUP;
      end

      in_now.inject_done = inject_done;
      // A write in the cycle the arm rises does not take the flip
      in_now.inject_rise = in_now.inject.arm && !arm_before;
      arm_before = in_now.inject.arm;
      in_now.write_valid = 1'b0;
      if (data_writes.size() > 1) fail("more than one data array write in a cycle");
      if (data_writes.size() != 0) begin
        int row;
        row = data_writes.pop_front();
        in_now.write_valid = 1'b1;
        in_now.write_set = row / UC_WAYS;
        in_now.write_way = row % UC_WAYS;
      end
      data_writes.delete();
      in_now.tag_valid = 1'b0;
      if (tag_writes.size() > 1) fail("more than one tag array write in a cycle");
      if (tag_writes.size() != 0) begin
        in_now.tag_valid = 1'b1;
        in_now.tag = tag_writes.pop_front();
      end
      tag_writes.delete();

      check_outputs();
      begin
        lth_ftq_ptr_t want_ptr;
        int want_end;
        bit want;
        want = model.fixed_record(want_ptr, want_end);
        if ((fixed_valid !== want) ||
            (want && ((fixed_ptr !== want_ptr) || (int'(fixed_pred.end_offset) != want_end)))) begin
          fail($sformatf("fixed end %0b %0d.%0d end %0d, model %0b %0d.%0d end %0d", fixed_valid,
                         fixed_ptr.wrap, fixed_ptr.idx, fixed_pred.end_offset, want, want_ptr.wrap,
                         want_ptr.idx, want_end));
        end
        if (want) cov[COV_FIXED_RECORD]++;
      end
      if (model.ev.wrote) begin
        check_line(model.ev.write_set, model.ev.write_way);
        check_line_memory(model.ev.write_set, model.ev.write_way);
      end
      if ((cycle % SWEEP_PERIOD) == 0) sweep();

      for (int b = 0; b < BUILD_SLOTS; b++) busy_before[b] = model.build[b].busy && model.build[b].done;
      // A clear in a cycle in which a completed build is free to be written
      if (in_now.clear && model.write_pending()) begin
        cov[COV_CLEAR_WRITE]++;
      end
      if (trace) trace_cycle();
      model.step(in_now);
      if (trace) trace_events();
      while (model.problems.size() != 0) fail(model.problems.pop_front());
      // The FTQ gets the block check's correction in the cycle the block is
      // loaded. A correction of a point inside a kept instruction comes a
      // cycle after its squash and goes first.
      begin
        bit want_valid;
        lth_fetch_fix_t want;
        bit want_yield;
        want_valid = model.cut_fix_valid || model.late.fix_valid;
        want = model.cut_fix_valid ? model.cut_fix : model.late.fix;
        want_yield = !model.cut_fix_valid && model.late.fix_yield;
        if (model.cut_fix_valid) cov[COV_CUT_FIX]++;
        if ((ftq_fix_valid !== want_valid) || (want_valid && (ftq_fix !== want))) begin
          fail($sformatf("uc_ftq_fix %0b %p, model %0b %p", ftq_fix_valid, ftq_fix, want_valid, want));
        end else if (ftq_fix_valid && (ftq_fix_yield !== want_yield)) begin
          fail($sformatf("uc_ftq_fix_yield %0b, model %0b", ftq_fix_yield, want_yield));
        end
      end
      if ((decide_valid !== model.ev.decided) ||
          (model.ev.decided && ((decide_ptr !== model.ev.decided_ptr) || (decide_begin !== model.ev.decided_begin) ||
                                (int'(decide_end) != model.ev.decided_end)))) begin
        fail($sformatf("decide %0b ptr %0d.%0d +%0d, model %0b ptr %0d.%0d +%0d", decide_valid, decide_ptr.wrap,
                       decide_ptr.idx, decide_begin, model.ev.decided, model.ev.decided_ptr.wrap,
                       model.ev.decided_ptr.idx, model.ev.decided_begin));
      end
      if ((take_valid !== model.take_valid) || (model.take_valid && (take_ptr !== model.take_ptr))) begin
        fail($sformatf("take %0b ptr %0d.%0d, model %0b ptr %0d.%0d", take_valid, take_ptr.wrap, take_ptr.idx,
                       model.take_valid, model.take_ptr.wrap, model.take_ptr.idx));
      end
      if ((take_valid_u2 !== take_before) || (take_before && (take_ptr_u2 !== take_ptr_before))) begin
        fail($sformatf("registered take %0b ptr %0d.%0d, model %0b ptr %0d.%0d a cycle before",
                       take_valid_u2, take_ptr_u2.wrap, take_ptr_u2.idx, take_before,
                       take_ptr_before.wrap, take_ptr_before.idx));
      end
      take_before = model.take_valid;
      take_ptr_before = model.take_ptr;
      if (in_now.squash_valid) begin
        for (int b = 0; b < BUILD_SLOTS; b++) begin
          if (busy_before[b] && (model.drop_cause[b] != DROP_SQUASH) &&
              (model.build[b].ptr == in_now.squash.pos.ptr)) begin
            cov[COV_SQUASH_KEEPS_SLOT]++;
          end
        end
      end
      for (int b = 0; b < BUILD_SLOTS; b++) begin
        if (model.drop_cause[b] == DROP_PURGE) cov[COV_PURGE_SLOT]++;
      end
      update_entries();
      check_write_progress();
      if (trace && model.ev.wrote) $display("   write set %0d way %0d", model.ev.write_set, model.ev.write_way);
      if (inject_done) in_next.inject.arm = 1'b0;

      // Next cycle
      if ((cycle % PHASE_CYCLES) == 0) begin
        phase = phase_e'((int'(phase) + 1) % int'(PHASE_COUNT));
        knob = knobs_for(phase);
        hot_base = $urandom_range(0, POOL - 1);
      end
      if ($urandom_range(0, 9999) < knob.reset * 10) begin
        rst_n <= 1'b0;
        reset_left = $urandom_range(1, 4);
        cov[COV_RESET]++;
        reset_testbench();
        drive(in_next);
      end else begin
        plan_cycle();
        drive(in_next);
      end
      if ((cycle - last_progress) > WATCHDOG_CYCLES) begin
        fail($sformatf("watchdog: no block finished for %0d cycles", WATCHDOG_CYCLES));
        $display("FAIL: watchdog, seed %0d", seed);
        $finish;
      end
    end
  end

  // Backdoor flips between edges, so they never race a read
  always @(negedge clk) begin
    if (rst_n && (knob.flip != 0) && ($urandom_range(0, 999) < knob.flip)) flip_bits();
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("avoid=%d", avoid));
    void'($value$plusargs("dump_set=%d", dump_set));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    model = new();
    fill_code();
    make_pool();
    ctx_now = 0;
    phase = PHASE_STREAM;
    knob = knobs_for(phase);
    hot_base = $urandom_range(0, POOL - 1);
    reset_testbench();
    drive(in_next);
    reset_left = 3;
    last_progress = 0;
    while (cycle < run_cycles) @(posedge clk);
    @(negedge clk);
    sweep();
    for (int c = 0; c < int'(COV_COUNT); c++) begin
      $display("cover %-24s %0d", cov_e'(c), cov[c]);
      if (cov[c] == 0) fail($sformatf("cover point %s never hit", cov_e'(c)));
    end
    if (errors == 0) $display("PASS: %0d cycles, seed %0d", cycle, seed);
    else $display("FAIL: %0d errors, seed %0d", errors, seed);
    $finish;
  end

endmodule

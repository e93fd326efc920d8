// Decode unit testbench: reference-checked micro-ops through the full handshake
module tb_lth_decode;
  import lth_pkg::*;
  import lth_decode_ref_pkg::*;

  localparam int unsigned LANES = DECODE_WIDTH;
  localparam int unsigned WATCHDOG_CYCLES = 2000;
  localparam int unsigned ROW_SAMPLES = 1000;
  localparam int unsigned MUTANT_SAMPLES = 300;
  localparam int unsigned RANDOM_LOW11_WORDS = 1000000;
  localparam int unsigned RANDOM_ANY_WORDS = 30000;
  localparam int unsigned FAULT_WORDS = 20000;
  localparam int unsigned TRAFFIC_CYCLES = 300000;

  // Stimulus classes, counted separately in the summary
  typedef enum int {
    CAT_ROW,
    CAT_MUTANT,
    CAT_RANDOM_LOW11,
    CAT_RANDOM_ANY,
    CAT_RVC,
    CAT_FAULT,
    CAT_TRAFFIC,
    CAT_COUNT
  } cat_e;

  typedef struct {
    lth_fetch_inst_t fi;
    bit rtl_expand;
    cat_e cat;
  } item_t;

  typedef struct {
    lth_uq_entry_t entry;
    cat_e cat;
    bit reported;
  } expect_t;

  // DUT connections
  logic clk;
  logic rst_n;
  logic recovery_decode_squash_valid;
  lth_squash_t recovery_decode_squash;
  logic [LANES-1:0] predecode_decode_valid_f4;
  lth_fetch_inst_t [LANES-1:0] predecode_decode_inst_f4;
  logic decode_predecode_ready_f4;
  logic [LANES-1:0] decode_uq_valid_d1;
  lth_uq_entry_t [LANES-1:0] decode_uq_entry_d1;
  logic uq_decode_ready_d1;

  lth_decode u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_decode_squash_valid(recovery_decode_squash_valid),
      .recovery_decode_squash      (recovery_decode_squash),
      .predecode_decode_valid_f4   (predecode_decode_valid_f4),
      .predecode_decode_inst_f4    (predecode_decode_inst_f4),
      .decode_predecode_ready_f4   (decode_predecode_ready_f4),
      .decode_uq_valid_d1          (decode_uq_valid_d1),
      .decode_uq_entry_d1          (decode_uq_entry_d1),
      .uq_decode_ready_d1          (uq_decode_ready_d1)
  );

  // Test state
  item_t stim_q[$];
  expect_t expect_q[$];
  item_t src_item[LANES];
  int src_count;

  lth_ftq_ptr_t gen_ptr;
  logic [BLOCK_OFFSET_W-1:0] gen_offset;
  int gen_in_block;

  int knob_ready_pct;
  int knob_squash_pct;
  bit knob_full_lanes;
  bit knob_random_traffic;
  bit knob_full_rate_check;

  bit mon_taken;
  bit mon_squash;
  lth_fetch_pos_t mon_squash_pos;
  bit reset_event;

  int errors;
  int cycles;
  int idle_cycles;
  longint compared[CAT_COUNT];
  longint mismatched[CAT_COUNT];
  longint illegal_seen;
  longint op_seen[lth_op_e];
  longint squashes;
  longint resets;
  longint stall_cycles;
  longint rvc_expansions;
  bit trace_on;
  initial trace_on = $test$plusargs("trace");

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Instruction words the RVC path hands to decode
  logic [LANES-1:0][INST_W-1:0] lane_expanded;
  logic [LANES-1:0] lane_rvc_illegal;

`ifdef LTH_HAVE_RVC_EXPAND
  localparam bit RVC_RTL = 1'b1;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_expand
    lth_rvc_expand u_expand (
        .rvc_expand_half   (src_item[lane].fi.raw[HALF_W-1:0]),
        .rvc_expand_inst   (lane_expanded[lane]),
        .rvc_expand_illegal(lane_rvc_illegal[lane])
    );
  end
`else
  localparam bit RVC_RTL = 1'b0;

  assign lane_expanded = '0;
  assign lane_rvc_illegal = '0;
`endif

  // Predecode lanes, with the RTL expander spliced in where asked
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      predecode_decode_valid_f4[lane] = rst_n && (lane < src_count);
      predecode_decode_inst_f4[lane]  = src_item[lane].fi;
      if (src_item[lane].rtl_expand) begin
        predecode_decode_inst_f4[lane].expanded = lane_expanded[lane];
        predecode_decode_inst_f4[lane].exc = lane_rvc_illegal[lane] ? EXC_ILLEGAL : EXC_NONE;
      end
    end
  end

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic string pos_text(lth_fetch_pos_t p);
    return $sformatf("%0d.%0d/%0d", p.ptr.wrap, p.ptr.idx, p.offset);
  endfunction

  function automatic string entry_text(lth_uq_entry_t e);
    string regs;
    string side;
    regs = $sformatf(
        "rd=%0b%0b:%0d rs1=%0b%0b:%0d rs2=%0b%0b:%0d rs3=%0b:%0d",
        e.dec.rd_valid,
        e.dec.rd_fp,
        e.dec.rd,
        e.dec.rs1_valid,
        e.dec.rs1_fp,
        e.dec.rs1,
        e.dec.rs2_valid,
        e.dec.rs2_fp,
        e.dec.rs2,
        e.dec.rs3_valid,
        e.dec.rs3
    );
    side = $sformatf(
        "rvc=%0b eob=%0b second=%0b pos=%s",
        e.rvc,
        e.end_of_block,
        e.exc_second_half,
        pos_text(
            e.pos
        )
    );
    return $sformatf(
        "%s exc=%0d %s imm=%08h rm=%0d %s", e.dec.op.name(), e.exc, regs, e.dec.imm, e.dec.rm, side
    );
  endfunction

  // Positions in program order: blocks of up to 8 instructions in a 32-byte window
  function automatic lth_fetch_inst_t place(lth_fetch_inst_t fi);
    int size;
    bit last;
    size = fi.rvc ? 2 : 4;
    fi.pos.ptr = gen_ptr;
    fi.pos.offset = gen_offset;
    gen_in_block++;
    last = (32'(gen_offset) + size > 30) || (gen_in_block == BLOCK_MAX_INSTS) || chance(8) ||
        (fi.exc inside {EXC_PAGE_FAULT, EXC_ACCESS_FAULT});
    fi.end_of_block = last;
    if (last) begin
      gen_ptr = gen_ptr + 1;
      gen_offset = chance(80) ? '0 : BLOCK_OFFSET_W'(2 * $urandom_range(3));
      gen_in_block = 0;
    end else begin
      gen_offset = gen_offset + BLOCK_OFFSET_W'(size);
    end
    return fi;
  endfunction

  // Base instruction with random side fields
  function automatic item_t make_item(cat_e cat, bit [31:0] word, bit rvc);
    item_t it;
    it.cat = cat;
    it.rtl_expand = 1'b0;
    it.fi = '0;
    it.fi.rvc = rvc;
    it.fi.installed = 1'($urandom());
    if (rvc) begin
      bit illegal;
      it.fi.raw = {16'h0, word[15:0]};
      it.fi.expanded = expand_rvc(word[15:0], illegal);
      it.fi.exc = illegal ? EXC_ILLEGAL : EXC_NONE;
      it.rtl_expand = RVC_RTL;
    end else begin
      it.fi.raw = word;
      it.fi.expanded = word;
      it.fi.exc = EXC_NONE;
    end
    return it;
  endfunction

  function automatic item_t make_fault(cat_e cat);
    item_t it;
    bit [31:0] word;
    word = chance(50) ? random_of_row($urandom_range(rows.size() - 1)) : $urandom();
    if (chance(30)) begin
      word[1:0] = 2'($urandom_range(2));
      it = make_item(cat, word, 1'b1);
      it.rtl_expand = 1'b0;
    end else begin
      word[1:0] = 2'b11;
      it = make_item(cat, word, 1'b0);
    end
    it.fi.exc = chance(50) ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
    it.fi.exc_second_half = !it.fi.rvc && chance(30);
    return it;
  endfunction

  // A covered instruction with random operands, x0 and reserved rm now and then
  function automatic bit [31:0] row_word(int r);
    bit [31:0] word;
    word = random_of_row(r);
    if (chance(10)) word = word & (rows[r].mask | ~32'h0000_0f80);
    if (chance(10)) word = word & (rows[r].mask | ~32'h000f_8000);
    return word;
  endfunction

  function automatic item_t random_traffic_item();
    int pick;
    pick = $urandom_range(99);
    if (pick < 60) return make_item(CAT_TRAFFIC, row_word($urandom_range(rows.size() - 1)), 1'b0);
    if (pick < 75) return make_item(CAT_TRAFFIC, $urandom() | 32'h3, 1'b0);
    if (pick < 93) begin
      bit [15:0] h;
      h = 16'($urandom());
      if (h[1:0] == 2'b11) h[1:0] = 2'($urandom_range(2));
      return make_item(CAT_TRAFFIC, {16'h0, h}, 1'b1);
    end
    return make_fault(CAT_TRAFFIC);
  endfunction

  // Squash point: mostly an instruction in flight, sometimes before or after all
  function automatic lth_fetch_pos_t pick_squash_pos();
    lth_fetch_pos_t cand[$];
    lth_fetch_pos_t p;
    foreach (expect_q[i]) cand.push_back(expect_q[i].entry.pos);
    for (int i = 0; i < src_count; i++) cand.push_back(src_item[i].fi.pos);
    if (cand.size() == 0 || chance(10)) begin
      p.ptr = gen_ptr;
      p.offset = gen_offset;
      return p;
    end
    if (chance(10)) begin
      p = cand[0];
      p.ptr = p.ptr - 1;
      p.offset = 6'($urandom_range(15) * 2);
      return p;
    end
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  // Scoreboard, sampled at the clock edge
  always @(posedge clk) begin
    mon_taken  = 1'b0;
    mon_squash = 1'b0;
    cycles++;

    if (!rst_n) begin
      if (decode_predecode_ready_f4 !== 1'b0) fail("ready high during reset");
      if (decode_uq_valid_d1 !== '0) fail("valid high during reset");
      expect_q.delete();
    end else begin
      int presented;
      presented = 0;

      // The decoder has one register stage, so the presented lanes must be
      // exactly what the scoreboard holds.
      for (int lane = 0; lane < LANES; lane++) begin
        if (decode_uq_valid_d1[lane]) begin
          if (lane != presented) fail($sformatf("output lane %0d valid above a gap", lane));
          presented++;
        end
      end
      if (presented != expect_q.size()) begin
        fail($sformatf("%0d lanes presented, %0d expected", presented, expect_q.size()));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (decode_uq_valid_d1[lane] && lane < expect_q.size() && !expect_q[lane].reported &&
            decode_uq_entry_d1[lane] !== expect_q[lane].entry) begin
          expect_q[lane].reported = 1'b1;
          mismatched[expect_q[lane].cat]++;
          fail($sformatf(
               "lane %0d raw %08h\n  got  %s\n  want %s",
               lane,
               expect_q[lane].entry.raw,
               entry_text(
                   decode_uq_entry_d1[lane]
               ),
               entry_text(
                   expect_q[lane].entry
               )
               ));
        end
      end

      // Queue takes the whole group; squashed micro-ops do not count
      if (uq_decode_ready_d1 && decode_uq_valid_d1[0]) begin
        foreach (expect_q[i]) begin
          if (!(recovery_decode_squash_valid && pos_squashed(
                  expect_q[i].entry.pos, recovery_decode_squash.pos
              ))) begin
            compared[expect_q[i].cat]++;
            if (expect_q[i].entry.exc == EXC_ILLEGAL) illegal_seen++;
            if (expect_q[i].entry.exc == EXC_NONE) op_seen[expect_q[i].entry.dec.op]++;
          end
        end
        expect_q.delete();
        idle_cycles = 0;
      end else if (recovery_decode_squash_valid) begin
        automatic expect_t kept[$];
        foreach (expect_q[i]) begin
          if (!pos_squashed(expect_q[i].entry.pos, recovery_decode_squash.pos)) begin
            kept.push_back(expect_q[i]);
          end
        end
        expect_q = kept;
      end
      if (decode_uq_valid_d1[0] && !uq_decode_ready_d1) stall_cycles++;

      // Predecode handshake
      if (knob_full_rate_check && !decode_predecode_ready_f4) begin
        fail("ready dropped at full rate");
      end
      if (decode_predecode_ready_f4) begin
        mon_taken = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          if (predecode_decode_valid_f4[lane] && !(recovery_decode_squash_valid && pos_squashed(
                  src_item[lane].fi.pos, recovery_decode_squash.pos
              ))) begin
            expect_t e;
            if (src_item[lane].rtl_expand) begin
              bit want_illegal;
              want_illegal = (src_item[lane].fi.exc == EXC_ILLEGAL);
              rvc_expansions++;
              if (lane_rvc_illegal[lane] != want_illegal ||
                  (!want_illegal && lane_expanded[lane] != src_item[lane].fi.expanded)) begin
                fail($sformatf(
                     "halfword %04h expands to %08h illegal %0b, want %08h illegal %0b",
                     src_item[lane].fi.raw[15:0],
                     lane_expanded[lane],
                     lane_rvc_illegal[lane],
                     src_item[lane].fi.expanded,
                     want_illegal
                     ));
              end
            end
            e.entry = expect_entry(src_item[lane].fi);
            e.cat = src_item[lane].cat;
            e.reported = 1'b0;
            expect_q.push_back(e);
          end
        end
      end
      if (trace_on) begin
        $display("t=%0t in v=%b rdy=%b out v=%b uqrdy=%b sq=%b@%s exp=%0d src=%0d", $time,
                 predecode_decode_valid_f4, decode_predecode_ready_f4, decode_uq_valid_d1,
                 uq_decode_ready_d1, recovery_decode_squash_valid, pos_text(
                 recovery_decode_squash.pos), expect_q.size(), src_count);
        for (int lane = 0; lane < LANES; lane++) begin
          $display("   in %s out %s", pos_text(predecode_decode_inst_f4[lane].pos), pos_text(
                   decode_uq_entry_d1[lane].pos));
        end
      end
      if (recovery_decode_squash_valid) begin
        mon_squash = 1'b1;
        mon_squash_pos = recovery_decode_squash.pos;
        squashes++;
      end

      // Watchdog
      if (expect_q.size() != 0 || src_count != 0 || stim_q.size() != 0) begin
        idle_cycles++;
        if (idle_cycles > WATCHDOG_CYCLES)
          $fatal(1, "watchdog: no progress in %0d cycles", idle_cycles);
      end else begin
        idle_cycles = 0;
      end
    end
  end

  // Predecode and queue models, driven between edges
  always @(negedge clk) begin
    if (!rst_n || reset_event) begin
      src_count = 0;
      recovery_decode_squash_valid = 1'b0;
      uq_decode_ready_d1 = 1'b0;
      if (reset_event) begin
        gen_ptr = gen_ptr + 2;
        gen_offset = '0;
        gen_in_block = 0;
        reset_event = 1'b0;
      end
    end else begin
      // Retire what the decoder took or a squash removed
      if (mon_taken) begin
        src_count = 0;
      end else if (mon_squash) begin
        int kept;
        kept = 0;
        for (int lane = 0; lane < src_count; lane++) begin
          if (kept == lane && !pos_squashed(src_item[lane].fi.pos, mon_squash_pos)) kept++;
        end
        src_count = kept;
      end
      if (mon_squash) begin
        if (chance(50)) begin
          gen_ptr = mon_squash_pos.ptr;
          gen_offset = mon_squash_pos.offset;
        end else begin
          gen_ptr = mon_squash_pos.ptr + 1;
          gen_offset = '0;
        end
        gen_in_block = 0;
      end
      mon_taken  = 1'b0;
      mon_squash = 1'b0;

      // Refill an empty output
      if (src_count == 0) begin
        int want;
        want = knob_full_lanes ? LANES : $urandom_range(LANES);
        for (int lane = 0; lane < want; lane++) begin
          item_t it;
          if (stim_q.size() != 0) begin
            it = stim_q.pop_front();
          end else if (knob_random_traffic) begin
            it = random_traffic_item();
          end else begin
            break;
          end
          it.fi = place(it.fi);
          src_item[lane] = it;
          src_count++;
        end
      end

      // Queue backpressure and squash for the next edge
      uq_decode_ready_d1 = chance(knob_ready_pct);
      recovery_decode_squash_valid = chance(knob_squash_pct);
      recovery_decode_squash.pos = pick_squash_pos();
      recovery_decode_squash.delivery_only = 1'($urandom());
    end
  end

  // Asynchronous reset in the middle of a cycle
  task automatic pulse_reset(int cycles_low);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    reset_event = 1'b1;
    #1;
    if (decode_uq_valid_d1 !== '0) fail("valid not cleared by asynchronous reset");
    if (decode_predecode_ready_f4 !== 1'b0) fail("ready not cleared by asynchronous reset");
    repeat (cycles_low) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic wait_drained();
    while (stim_q.size() != 0 || src_count != 0 || expect_q.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic run_directed(string name);
    $display("phase %s: %0d instructions", name, stim_q.size());
    knob_ready_pct = 100;
    knob_squash_pct = 0;
    knob_full_lanes = 1'b1;
    knob_random_traffic = 1'b0;
    @(negedge clk);
    knob_full_rate_check = 1'b1;
    wait_drained();
    knob_full_rate_check = 1'b0;
  endtask

  // Reset starts high for an instant so the asynchronous reset sees an edge
  initial begin
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    reset_event = 1'b0;
    errors = 0;
    cycles = 0;
    idle_cycles = 0;
    src_count = 0;
    gen_ptr = '0;
    gen_offset = '0;
    gen_in_block = 0;
    mon_taken = 1'b0;
    mon_squash = 1'b0;
    knob_ready_pct = 100;
    knob_squash_pct = 0;
    knob_full_lanes = 1'b1;
    knob_random_traffic = 1'b0;
    knob_full_rate_check = 1'b0;
    recovery_decode_squash_valid = 1'b0;
    recovery_decode_squash = '0;
    uq_decode_ready_d1 = 1'b0;
    illegal_seen = 0;
    rvc_expansions = 0;
    squashes = 0;
    resets = 0;
    stall_cycles = 0;
    foreach (compared[c]) begin
      compared[c]   = 0;
      mismatched[c] = 0;
    end
    build_table();
    if (RVC_RTL) begin
      $display("reference table: %0d rows; compressed halfwords through lth_rvc_expand",
               rows.size());
    end else begin
      $display(
          "reference table: %0d rows; compressed halfwords through the testbench expander only",
          rows.size());
    end

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Every covered instruction with random operands
    foreach (rows[r]) begin
      for (int k = 0; k < ROW_SAMPLES; k++) stim_q.push_back(make_item(CAT_ROW, row_word(r), 1'b0));
    end
    run_directed("rows");

    // One or two bits away from a covered instruction
    foreach (rows[r]) begin
      for (int k = 0; k < MUTANT_SAMPLES; k++) begin
        bit [31:0] word;
        word = row_word(r);
        word[$urandom_range(31)] ^= 1'b1;
        if (chance(30)) word[$urandom_range(31)] ^= 1'b1;
        stim_q.push_back(make_item(CAT_MUTANT, word, 1'b0));
      end
    end
    run_directed("mutants");

    for (int k = 0; k < RANDOM_LOW11_WORDS; k++) begin
      stim_q.push_back(make_item(CAT_RANDOM_LOW11, $urandom() | 32'h3, 1'b0));
    end
    run_directed("random 32-bit");

    // Low bits other than 11 are not 32-bit encodings, so these are all illegal
    for (int k = 0; k < RANDOM_ANY_WORDS; k++) begin
      stim_q.push_back(make_item(CAT_RANDOM_ANY, $urandom() & ~32'h3, 1'b0));
    end
    run_directed("random non-32-bit");

    // Every compressed halfword
    for (int h = 0; h < 65536; h++) begin
      if (h[1:0] != 2'b11) stim_q.push_back(make_item(CAT_RVC, 32'(h), 1'b1));
    end
    run_directed("rvc");

    for (int k = 0; k < FAULT_WORDS; k++) stim_q.push_back(make_fault(CAT_FAULT));
    run_directed("faults");

    // Traffic with backpressure, squashes and resets
    $display("phase traffic: %0d cycles", TRAFFIC_CYCLES);
    @(negedge clk);
    knob_ready_pct = 60;
    knob_squash_pct = 6;
    knob_full_lanes = 1'b0;
    knob_random_traffic = 1'b1;
    for (int c = 0; c < TRAFFIC_CYCLES; c += 1000) begin
      repeat (1000 - 10) @(posedge clk);
      if (chance(30)) pulse_reset($urandom_range(1, 4));
      if (chance(20)) begin
        knob_ready_pct  = chance(50) ? 100 : $urandom_range(10, 95);
        knob_squash_pct = chance(30) ? 0 : $urandom_range(1, 15);
      end
    end
    @(negedge clk);
    knob_random_traffic = 1'b0;
    knob_squash_pct = 0;
    knob_ready_pct = 100;
    wait_drained();

    // Summary
    begin
      longint total_compared;
      longint total_mismatched;
      total_compared   = 0;
      total_mismatched = 0;
      for (int c = 0; c < CAT_COUNT; c++) begin
        cat_e cat;
        cat = cat_e'(c);
        $display("  %-16s compared %8d  mismatched %0d", cat.name(), compared[c], mismatched[c]);
        total_compared += compared[c];
        total_mismatched += mismatched[c];
      end
      $display("  RVC expansions compared with lth_rvc_expand %0d", rvc_expansions);
      if (RVC_RTL && rvc_expansions < 49152) fail("RVC expander sweep incomplete");
      $display("  illegal %0d, squashes %0d, resets %0d, stall cycles %0d, cycles %0d",
               illegal_seen, squashes, resets, stall_cycles, cycles);
      foreach (rows[r]) begin
        if (!op_seen.exists(rows[r].op)) fail($sformatf("%s never delivered legal", rows[r].name));
      end
      if (compared[CAT_RVC] != 49152)
        fail($sformatf("%0d RVC halfwords compared", compared[CAT_RVC]));
      if (resets == 0 || squashes == 0 || stall_cycles == 0)
        fail("traffic phase did not exercise everything");
      $display("encodings compared %0d, mismatched %0d, errors %0d", total_compared,
               total_mismatched, errors);
      if (errors != 0) $fatal(1, "FAIL");
      $display("PASS");
    end
    $finish;
  end

  // Overall time limit
  initial begin
    #200ms;
    $fatal(1, "time limit reached");
  end

endmodule

// Unit testbench of lth_btb against lth_btb_ref_pkg

// Struct fields and loop variables are wider than the parts the checks use
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_btb;
  import lth_pkg::*;
  import lth_btb_ref_pkg::*;

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned UPDATE_WAIT_LIMIT = 2000;
  localparam int unsigned RESET_PERIOD = 25000;
  localparam int unsigned PHASE_CYCLES = 4000;
  localparam int unsigned GIVE_UP_WAIT = 16;

  typedef enum int {
    PHASE_ONE_ROW,
    PHASE_FEW_ROWS,
    PHASE_WIDE,
    PHASE_ONE_BANK,
    PHASE_COUNT
  } phase_e;

  typedef struct {
    logic [VA_W-1:0] pc;
    lth_btb_entry_t  entry;
  } block_t;

  typedef enum int {
    COV_LOOKUP_BEFORE_INIT,
    COV_RESET_IN_TRAFFIC,
    COV_FIRST_CYCLE_LOOKUP,
    COV_UPDATE_HELD_BY_BANK,
    COV_UPDATE_HELD_BY_READY,
    COV_P0_GIVEN_UP,
    COV_FUZZ_UPDATE,
    COV_INJECT_OTHER_CLASS,
    COV_TARGET_CHANGED,
    COV_INJECT_HELD,
    COV_RESET_OWN_WRITE,
    COV_COUNT
  } cov_e;

  logic clk;
  logic rst_n;

  logic req_valid_p0;
  logic [VA_W-1:0] req_pc_p0;
  logic resp_valid_p2;
  lth_btb_resp_t resp_p2;
  logic resp_valid_p3;
  lth_btb_resp_t resp_p3;
  logic update_valid;
  lth_btb_update_t update;
  logic update_ready;
  logic init_done;
  logic err_valid;
  lth_err_report_t err;
  lth_inject_t inject;
  logic inject_done;

  lth_btb u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pred_btb_req_valid_p0 (req_valid_p0),
      .pred_btb_req_pc_p0    (req_pc_p0),
      .btb_pred_resp_valid_p2(resp_valid_p2),
      .btb_pred_resp_p2      (resp_p2),
      .btb_pred_resp_valid_p3(resp_valid_p3),
      .btb_pred_resp_p3      (resp_p3),
      .pred_btb_update_valid (update_valid),
      .pred_btb_update       (update),
      .btb_pred_update_ready (update_ready),
      .btb_pred_init_done    (init_done),
      .btb_ras_err_valid     (err_valid),
      .btb_ras_err           (err),
      .ras_btb_inject        (inject),
      .btb_ras_inject_done   (inject_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  btb_model model;
  int errors;
  int cycle;
  int cov[COV_COUNT];

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL: too many errors");
  endfunction

  // Blocks and the predictor top stand-in
  // ---------------------------------------------------------------------------

  block_t blocks[$];
  phase_e phase;
  int hot_bank;
  int lookup_block_p1, lookup_block_p2;
  lth_btb_update_t commits[$];
  int update_wait;
  int inject_age;
  int inject_hold;
  bit inject_was_done;

  function automatic logic [VA_W-1:0] random_target(logic [VA_W-1:0] pc, bit cond);
    logic [VA_W-1:0] target;
    int draw;
    draw = $urandom_range(99);
    if (!cond || draw < 10) target = VA_W'({$urandom, $urandom});
    else if (draw < 70) target = pc + VA_W'($urandom_range(4095)) - VA_W'(2048);
    else if (draw < 85) target = {pc[47:13] + 35'd1, 13'($urandom)};
    else target = {pc[47:13] - 35'd1, 13'($urandom)};
    target[0] = 1'b0;
    return target;
  endfunction

  function automatic lth_btb_entry_t random_entry(logic [VA_W-1:0] pc);
    lth_btb_entry_t entry;
    entry = '0;
    entry.end_offset = BLOCK_OFFSET_W'(2 * $urandom_range(17, 1));
    if ($urandom_range(9) < 7) begin
      entry.slot[0].valid = 1'b1;
      entry.slot[0].offset = BLOCK_OFFSET_W'(2 * $urandom_range(15));
      entry.slot[0].br_type = ($urandom_range(9) == 0) ? BR_JAL : BR_COND;
      entry.slot[0].rvc = 1'($urandom);
      entry.slot[0].target = random_target(pc, 1'b1);
    end
    if ($urandom_range(9) < 6) begin
      entry.slot[1].valid = 1'b1;
      entry.slot[1].offset = BLOCK_OFFSET_W'(2 * $urandom_range(15));
      entry.slot[1].br_type = lth_br_type_e'($urandom_range(6, 1));
      entry.slot[1].rvc = 1'($urandom);
      entry.slot[1].target = random_target(pc, entry.slot[1].br_type == BR_COND);
    end
    // Now and then a field the BTB does not keep
    if ($urandom_range(19) == 0) entry.slot[0].offset = BLOCK_OFFSET_W'($urandom);
    if ($urandom_range(19) == 0) entry.slot[1].target[0] = 1'b1;
    return entry;
  endfunction

  // Block start with a chosen bank and level-1 row. Bit 22 picks the
  // level-2 row through the tag's low bit.
  function automatic logic [VA_W-1:0] pc_in_row(int bank, logic [7:0] r1);
    logic [VA_W-1:0] pc;
    pc = VA_W'({$urandom, $urandom});
    if ($urandom_range(3) != 0) pc[VA_W-1:32] = '0;
    pc[13:6] = r1 ^ pc[21:14];
    pc[PRED_BANK_BIT] = 1'(bank);
    pc[0] = 1'b0;
    return pc;
  endfunction

  function automatic void add_block(logic [VA_W-1:0] pc);
    block_t block;
    block.pc = pc;
    block.entry = random_entry(pc);
    blocks.push_back(block);
  endfunction

  // A new working set for each phase, the kinds in turn
  function automatic void new_phase();
    logic [7:0] r1;
    int bank;
    int count;
    blocks.delete();
    phase = phase_e'((int'(phase) + 1) % PHASE_COUNT);
    bank = $urandom_range(1);
    hot_bank = bank;
    r1 = 8'($urandom);
    case (phase)
      PHASE_ONE_ROW: count = $urandom_range(30, 14);
      PHASE_FEW_ROWS: count = $urandom_range(40, 12);
      PHASE_WIDE: count = $urandom_range(400, 100);
      default: count = $urandom_range(30, 8);
    endcase
    for (int i = 0; i < count; i++) begin
      logic [VA_W-1:0] pc;
      case (phase)
        PHASE_ONE_ROW: pc = pc_in_row(bank, r1);
        PHASE_FEW_ROWS: pc = pc_in_row($urandom_range(1), r1 ^ 8'($urandom_range(3)));
        PHASE_WIDE: pc = pc_in_row($urandom_range(1), 8'($urandom));
        default: pc = pc_in_row(bank, 8'($urandom_range(7)));
      endcase
      add_block(pc);
      // An alias: bits 22 and 30 flipped together keep the hash
      if ($urandom_range(9) == 0) begin
        pc[22] = ~pc[22];
        pc[30] = ~pc[30];
        add_block(pc);
      end
    end
  endfunction

  function automatic lth_btb_update_t fuzz(lth_btb_update_t u);
    u.meta  = BTB_META_W'($urandom);
    u.entry = random_entry(u.start_va);
    return u;
  endfunction

  task automatic drive_cycle(bit force_lookup);
    bit lookup_now;
    int pick;

    // Commit of the block answered at p2
    if (model.out_p2_valid && (lookup_block_p2 >= 0) && ($urandom_range(99) < 75)) begin
      lth_btb_update_t u;
      u.start_va = blocks[lookup_block_p2].pc;
      u.entry = blocks[lookup_block_p2].entry;
      u.meta = model.out_p2.meta;
      u.keep = 1'($urandom);
      if ($urandom_range(99) < 3) begin
        u = fuzz(u);
        cov[COV_FUZZ_UPDATE]++;
      end
      commits.push_back(u);
    end

    // A block changes now and then
    if ($urandom_range(199) == 0) begin
      pick = $urandom_range(blocks.size() - 1);
      blocks[pick].entry = random_entry(blocks[pick].pc);
      cov[COV_TARGET_CHANGED]++;
    end

    // p0 lookup, given up when updates have waited too long
    case (phase)
      PHASE_ONE_ROW: lookup_now = ($urandom_range(99) < 40);
      PHASE_ONE_BANK: lookup_now = ($urandom_range(99) < 98);
      default: lookup_now = ($urandom_range(99) < 85);
    endcase
    if ((commits.size() != 0) && (update_wait > int'(GIVE_UP_WAIT))) begin
      if (lookup_now) cov[COV_P0_GIVEN_UP]++;
      lookup_now = 1'b0;
    end
    lookup_now = lookup_now || force_lookup;
    pick = $urandom_range(blocks.size() - 1);
    req_valid_p0 = lookup_now;
    req_pc_p0 = lookup_now ? blocks[pick].pc : VA_W'({$urandom, $urandom});
    if (lookup_now && !init_done) cov[COV_LOOKUP_BEFORE_INIT]++;
    lookup_block_p1 = lookup_now ? pick : -1;

    // Commit-time update, never into the bank p0 reads
    update_valid = 1'b0;
    update = (commits.size() != 0) ? commits[0] : '0;
    if (commits.size() != 0) begin
      if (lookup_now && (req_pc_p0[PRED_BANK_BIT] == commits[0].start_va[PRED_BANK_BIT])) begin
        cov[COV_UPDATE_HELD_BY_BANK]++;
      end else if ($urandom_range(99) < 85) begin
        update_valid = 1'b1;
      end
    end

    // Injection, dropped the cycle after its done or held for a few more
    // writes, each of which is flipped as well
    if (inject.arm && inject_was_done && (inject_hold > 0)) begin
      inject_hold--;
      cov[COV_INJECT_HELD]++;
    end else if (inject.arm && inject_was_done) begin
      inject = '0;
    end else if (inject.arm) begin
      inject_age++;
      if ((inject.array != ARRAY_BTB) && (inject_age > 20)) begin
        cov[COV_INJECT_OTHER_CLASS]++;
        inject = '0;
      end
    end else if ($urandom_range(99) == 0) begin
      inject.arm = 1'b1;
      inject.array = ($urandom_range(9) == 0) ? ARRAY_TAGE : ARRAY_BTB;
      inject.bit_index = 10'($urandom_range(111));
      inject_age = 0;
      inject_hold = ($urandom_range(4) == 0) ? $urandom_range(3, 1) : 0;
    end
  endtask

  // Checks
  // ---------------------------------------------------------------------------

  task automatic check_cycle();
    bit expected_done;

    if (resp_valid_p2 !== model.out_p2_valid) begin
      fail($sformatf("p2 valid %b, expected %b", resp_valid_p2, model.out_p2_valid));
    end else if (resp_valid_p2 && (resp_p2 !== model.out_p2)) begin
      fail($sformatf(
           "p2 answer for %h:\n  seen     %p\n  expected %p", model.p2.pc, resp_p2, model.out_p2));
    end
    if (resp_valid_p3 !== model.p3_valid) begin
      fail($sformatf("p3 valid %b, expected %b", resp_valid_p3, model.p3_valid));
    end else if (resp_valid_p3 && (resp_p3 !== model.p3_resp)) begin
      fail($sformatf("p3 answer:\n  seen     %p\n  expected %p", resp_p3, model.p3_resp));
    end
    if (err_valid !== model.p3_err_valid) begin
      fail($sformatf(
           "error report valid %b, expected %b (expected location %h)",
           err_valid,
           model.p3_err_valid,
           model.p3_err.location
           ));
    end else if (err_valid && (err !== model.p3_err)) begin
      fail($sformatf("error report %p, expected %p", err, model.p3_err));
    end
    if (init_done !== model.out_init_done) begin
      fail($sformatf(
           "init done %b, expected %b, %0d cycles after reset",
           init_done,
           model.out_init_done,
           model.since_reset
           ));
    end
    if (update_ready !== model.out_ready) begin
      fail($sformatf("update ready %b, expected %b", update_ready, model.out_ready));
    end
    expected_done = model.inject_done(inject);
    if (inject_done !== expected_done) begin
      fail($sformatf("inject done %b, expected %b", inject_done, expected_done));
    end
    inject_was_done = inject_done;
  endtask

  task automatic check_reset_quiet();
    if (resp_valid_p2 !== 1'b0 || resp_valid_p3 !== 1'b0 || update_ready !== 1'b0 ||
        init_done !== 1'b0 || err_valid !== 1'b0 || inject_done !== 1'b0) begin
      fail("valid, ready or done high in reset");
    end
  endtask

  task automatic clock_edge();
    bit fire;
    fire = update_valid && update_ready;
    model.clock(req_valid_p0, req_pc_p0, fire, update, inject);
    if (fire) begin
      void'(commits.pop_front());
      update_wait = 0;
    end else if (commits.size() != 0) begin
      if (!update_ready) cov[COV_UPDATE_HELD_BY_READY]++;
      update_wait++;
      if (update_wait > int'(UPDATE_WAIT_LIMIT)) begin
        $fatal(1, "FAIL: update not taken in %0d cycles", update_wait);
      end
    end
    lookup_block_p2 = lookup_block_p1;
    lookup_block_p1 = -1;
  endtask

  task automatic drive_idle();
    req_valid_p0 = 1'b0;
    req_pc_p0 = '0;
    update_valid = 1'b0;
    update = '0;
    inject = '0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    drive_idle();
    commits.delete();
    update_wait = 0;
    inject_was_done = 1'b0;
    lookup_block_p1 = -1;
    lookup_block_p2 = -1;
    model.reset();
    repeat (cycles) begin
      #1;
      check_reset_quiet();
      @(negedge clk);
    end
    rst_n = 1'b1;
  endtask

  // The document's own examples, against the model
  task automatic check_examples();
    lth_btb_entry_t entry;
    lth_btb_entry_t read_back;
    word_t word;
    entry = '0;
    entry.slot[0].valid = 1'b1;
    entry.slot[0].offset = 6'd8;
    entry.slot[0].br_type = BR_COND;
    entry.slot[0].target = 48'h0000_2010;
    word = encode(entry, 48'h0000_1ff0);
    read_back = decode(word, 48'h0000_1ff0);
    if ((word[46:45] != 2'd1) || (word[44:33] != 12'h008) ||
        (read_back.slot[0].target != 48'h0000_2010)) begin
      fail("model: slot 0 region example");
    end
    if (l2_location(1, 9'h105, 4) != 16'h982c) fail("model: error location example");
  endtask

  // Main loop
  // ---------------------------------------------------------------------------

  int unsigned seed;
  int unsigned cycles;
  bit reset_wanted;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    void'($urandom(seed));
    $display("tb_lth_btb: seed %0d, %0d cycles", seed, cycles);
    errors = 0;
    cycle = 0;
    reset_wanted = 1'b0;
    foreach (cov[i]) cov[i] = 0;
    model = new();
    check_examples();
    drive_idle();
    phase = phase_e'($urandom_range(PHASE_COUNT - 1));
    new_phase();

    // A real falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    @(negedge clk);
    apply_reset(3);

    while (cycle < int'(cycles)) begin
      if ((cycle % PHASE_CYCLES) == PHASE_CYCLES - 1) new_phase();

      // Reset in mid-traffic, preferably with an own write waiting, then a
      // lookup in the first cycle after it
      if ((cycle % RESET_PERIOD) == RESET_PERIOD - 2000) reset_wanted = 1'b1;
      if (reset_wanted && (model.own.valid || ((cycle % RESET_PERIOD) == RESET_PERIOD - 1))) begin
        reset_wanted = 1'b0;
        cov[COV_RESET_IN_TRAFFIC]++;
        if (model.own.valid) cov[COV_RESET_OWN_WRITE]++;
        apply_reset($urandom_range(4, 1));
        model.eval();
        drive_cycle(1'b1);
        cov[COV_FIRST_CYCLE_LOOKUP]++;
      end else begin
        model.eval();
        drive_cycle(1'b0);
      end
      #1;
      check_cycle();
      if (!init_done && (model.since_reset >= INIT_WALK_CYCLES)) begin
        fail("init walk longer than the specification allows");
      end
      @(posedge clk);
      clock_edge();
      cycle++;
      @(negedge clk);
    end

    // Every scenario must have happened
    model.report();
    if (model.events.l1_hit == 0) fail("no level-1 hit");
    if (model.events.l2_hit == 0) fail("no level-2 hit");
    if (model.events.miss_free_way == 0 || model.events.miss_counter_way == 0) begin
      fail("a miss way choice never happened");
    end
    if (model.events.promotion_no_victim == 0 || model.events.victim_same_row == 0 ||
        model.events.victim_other_row == 0 || model.events.victim_counter == 0) begin
      fail("a promotion kind never happened");
    end
    if (model.events.start_with_update_taken == 0) fail("no own write started beside an update");
    if (model.events.victim_other_free_way == 0 || model.events.victim_other_way_w == 0) begin
      fail("a victim placement in the other level-2 row never happened");
    end
    if (model.events.promotion_blocked_busy == 0 || model.events.promotion_blocked_row == 0) begin
      fail("a blocked promotion never happened");
    end
    if (model.events.kill1_duplicate == 0 || model.events.kill2_duplicate == 0 ||
        model.events.invalidation_only == 0) begin
      fail("a duplicate or an invalidation-only own write never happened");
    end
    if (model.events.l1_parity == 0 || model.events.l2_parity == 0) fail("parity never failed");
    if (model.events.beat_waited == 0) fail("no beat ever waited");
    if (model.events.inject_walk == 0 || model.events.inject_beat == 0 ||
        model.events.inject_update == 0 || model.events.inject_outside == 0) begin
      fail("an injection kind never happened");
    end
    if (model.events.update_high_way == 0 || model.events.update_level[3] == 0) begin
      fail("no update with level 3 or way 6 or 7");
    end
    if (model.events.slot0_region[1] == 0 || model.events.slot0_region[2] == 0 ||
        model.events.slot0_region[3] == 0) begin
      fail("a slot 0 target region never happened");
    end
    for (int i = 0; i < COV_COUNT; i++) begin
      cov_e item;
      item = cov_e'(i);
      $display("  %-26s %0d", item.name(), cov[i]);
      if (cov[i] == 0) fail($sformatf("scenario %s never happened", item.name()));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: tb_lth_btb seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

  // Overall time limit
  initial begin
    #(64'd20 * 64'd1000000);
    $fatal(1, "FAIL: testbench time limit reached");
  end

endmodule

// Reference model self-test and cross-check of lth_rvc_expand and lth_decode
module lth_refcheck_tb;

  import lth_pkg::*;
  import lth_ref_model_pkg::*;
  import lth_refcheck_cases_pkg::*;

  localparam int unsigned HALFWORDS = 65536;
  localparam int unsigned STALL_LIMIT = 2000;

  typedef struct {
    lth_fetch_inst_t inst;
    lth_decoded_t dec;
    lth_exc_e exc;
  } expect_t;

  typedef struct {
    int unsigned count;
    string example;
  } mismatch_class_t;

  logic clk;
  logic rst_n;

  // RVC expander
  logic [15:0] tb_expand_half;
  logic [31:0] expand_tb_inst;
  logic expand_tb_illegal;

  // Decoder ports
  logic recovery_decode_squash_valid;
  lth_squash_t recovery_decode_squash;
  logic [DECODE_WIDTH-1:0] predecode_decode_valid_f4;
  lth_fetch_inst_t [DECODE_WIDTH-1:0] predecode_decode_inst_f4;
  logic decode_predecode_ready_f4;
  logic [DECODE_WIDTH-1:0] decode_uq_valid_d1;
  lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1;
  logic uq_decode_ready_d1;

  lth_rvc_expand u_rvc_expand (
      .rvc_expand_half   (tb_expand_half),
      .rvc_expand_inst   (expand_tb_inst),
      .rvc_expand_illegal(expand_tb_illegal)
  );

  lth_decode u_decode (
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

  // Run settings
  int unsigned seed;
  int unsigned random_words;
  int unsigned print_limit;
  logic [63:0] random_state;

  // RTL expansion of every halfword
  logic [31:0] rtl_expansion[HALFWORDS];
  bit rtl_illegal[HALFWORDS];

  // Results
  int unsigned failures;
  int unsigned printed;
  mismatch_class_t classes[string];
  int unsigned expand_compared;
  int unsigned expand_skipped;
  int unsigned expand_failed;
  int unsigned decode_compared;
  int unsigned decode_failed;
  int unsigned sent_directed;
  int unsigned sent_halfwords;
  int unsigned sent_words;
  int unsigned sent_near;
  bit legal_seen[256];
  int unsigned legal_ops;
  int unsigned sent_faults;
  int unsigned sent_illegal;

  // Stimulus state
  int generator_phase;
  int generator_index;
  bit generator_done;
  lth_ftq_ptr_t position_ptr;
  int position_offset;
  int position_count;
  expect_t offered[DECODE_WIDTH];
  int offered_count;
  bit offer_taken;
  expect_t expected[$];
  int unsigned idle_cycles;
  bit stimulus_enable = 1'b0;

  function automatic logic [31:0] random32();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state[63:32];
  endfunction

  function automatic void record(string group, string key, string text);
    string name;
    failures++;
    name = {group, ": ", key};
    if (printed < print_limit) begin
      $display("MISMATCH %s", text);
      printed++;
    end
    if (!classes.exists(name)) begin
      classes[name] = '{0, text};
    end
    classes[name].count++;
  endfunction

  // Differing decoded fields, named
  function automatic string field_diff(lth_decoded_t want, lth_decoded_t seen, lth_exc_e want_exc,
                                       lth_exc_e seen_exc);
    string text;
    text = "";
    if (want_exc != seen_exc) text = {text, " exc"};
    if (want.op != seen.op) text = {text, " op"};
    if ({want.rd_valid, want.rd_fp, want.rd} != {seen.rd_valid, seen.rd_fp, seen.rd})
      text = {text, " rd"};
    if ({want.rs1_valid, want.rs1_fp, want.rs1} != {seen.rs1_valid, seen.rs1_fp, seen.rs1})
      text = {text, " rs1"};
    if ({want.rs2_valid, want.rs2_fp, want.rs2} != {seen.rs2_valid, seen.rs2_fp, seen.rs2})
      text = {text, " rs2"};
    if ({want.rs3_valid, want.rs3} != {seen.rs3_valid, seen.rs3}) text = {text, " rs3"};
    if (want.imm != seen.imm) text = {text, " imm"};
    if (want.rm != seen.rm) text = {text, " rm"};
    return text;
  endfunction

  // Expander: every compressed halfword
  task automatic check_expander();
    logic [31:0] want;
    bit want_illegal;
    string kind;
    string want_text;
    string seen_text;
    for (int h = 0; h < HALFWORDS; h++) begin
      tb_expand_half = 16'(h);
      #1;
      rtl_expansion[h] = expand_tb_inst;
      rtl_illegal[h]   = expand_tb_illegal;
      if (tb_expand_half[1:0] == 2'b11) begin
        expand_skipped++;
        continue;
      end
      want = ref_rvc_expand(tb_expand_half, want_illegal);
      expand_compared++;
      if ((want_illegal != expand_tb_illegal) || (!want_illegal && (want != expand_tb_inst))) begin
        expand_failed++;
        kind = (want_illegal != expand_tb_illegal) ? "illegal flag" : "expansion";
        want_text = want_illegal ? "illegal" : $sformatf("%08h", want);
        seen_text = expand_tb_illegal ? "illegal" : $sformatf("%08h", expand_tb_inst);
        record("expander", $sformatf(
               "quadrant %0d funct3 %0d, %s", tb_expand_half[1:0], tb_expand_half[15:13], kind),
               $sformatf("expand %04h: expected %s, seen %s", tb_expand_half, want_text, seen_text
               ));
      end
    end
  endtask

  // Next block position, following the fetch-block rule
  function automatic lth_fetch_inst_t place(lth_fetch_inst_t inst);
    int size;
    size = inst.rvc ? 2 : 4;
    inst.pos.ptr = position_ptr;
    inst.pos.offset = BLOCK_OFFSET_W'(position_offset);
    position_count++;
    position_offset += size;
    inst.end_of_block = (position_count == BLOCK_MAX_INSTS) ||
        (position_offset >= BLOCK_WINDOW_BYTES) || (random32() % 8 == 0);
    if (inst.end_of_block) begin
      position_ptr = position_ptr + 1'b1;
      position_offset = 0;
      position_count = 0;
    end
    return inst;
  endfunction

  function automatic expect_t make_word(logic [31:0] word);
    expect_t item;
    item.inst = '0;
    item.inst.raw = word;
    item.inst.expanded = word;
    item.inst.exc = EXC_NONE;
    ref_decode(word, 1'b0, item.dec, item.exc);
    return item;
  endfunction

  // Compressed lane as predecode hands it over. The expansion of a reserved
  // halfword can be a legal word (c.addi4spn with a zero immediate expands to
  // an addi), so the expander's illegal flag travels as EXC_ILLEGAL.
  function automatic expect_t make_half(logic [15:0] half);
    expect_t item;
    item.inst = '0;
    item.inst.rvc = 1'b1;
    item.inst.raw = {16'd0, half};
    item.inst.expanded = rtl_expansion[half];
    item.inst.exc = rtl_illegal[half] ? EXC_ILLEGAL : EXC_NONE;
    ref_decode({16'd0, half}, 1'b1, item.dec, item.exc);
    return item;
  endfunction

  // Random word biased towards the encoding table
  function automatic logic [31:0] random_word();
    logic [31:0] word;
    ref_row_t pick;
    int unsigned kind;
    kind = random32() % 8;
    word = random32();
    if (kind < 2) begin
      return word;
    end
    if (kind < 4) begin
      return word | 32'h3;
    end
    pick = ref_isa::row_at(int'(random32() % ROWS));
    word = pick.match | (word & ~pick.mask);
    if (random32() % 2 == 0) begin
      for (int tries = 0; tries < 32; tries++) begin
        int unsigned position;
        position = random32() % 32;
        if (pick.mask[position]) begin
          word[position] = !word[position];
          break;
        end
      end
    end
    return word;
  endfunction

  // Fixed bit of a table row, rows times 32 bits
  function automatic bit table_bit(int index);
    ref_row_t pick;
    pick = ref_isa::row_at(index / 32);
    return pick.mask[index%32];
  endfunction

  function automatic bit next_item(output expect_t item);
    logic [31:0] word;
    item = '{inst: '0, dec: '0, exc: EXC_NONE};
    if (generator_phase == 0) begin
      if (generator_index < refcheck_cases::directed_words.size()) begin
        item = refcheck_cases::directed_words[generator_index].rvc ?
            make_half(refcheck_cases::directed_words[generator_index].raw[15:0]) :
            make_word(refcheck_cases::directed_words[generator_index].raw);
        generator_index++;
        sent_directed++;
      end else begin
        generator_phase = 1;
        generator_index = 0;
      end
    end
    if (generator_phase == 1) begin
      while ((generator_index < HALFWORDS) && (generator_index % 4 == 3)) begin
        generator_index++;
      end
      if (generator_index < HALFWORDS) begin
        item = make_half(16'(generator_index));
        generator_index++;
        sent_halfwords++;
      end else begin
        generator_phase = 2;
        generator_index = 0;
      end
    end
    if (generator_phase == 2) begin
      while ((generator_index < ROWS * 32) && !table_bit(
          generator_index
      )) begin
        generator_index++;
      end
      if (generator_index < ROWS * 32) begin
        ref_row_t pick;
        pick = ref_isa::row_at(generator_index / 32);
        word = (pick.match | (random32() & ~pick.mask)) ^ (32'd1 << (generator_index % 32));
        item = make_word(word);
        generator_index++;
        sent_near++;
      end else begin
        generator_phase = 3;
        generator_index = 0;
      end
    end
    if (generator_phase == 3) begin
      if (generator_index >= random_words) begin
        return 1'b0;
      end
      generator_index++;
      word = random32();
      if (random32() % 8 == 0) begin
        item = (word[1:0] == 2'b11) ? make_half(word[15:0] ^ 16'h1) : make_half(word[15:0]);
      end else begin
        item = make_word(random_word());
        sent_words++;
      end

      // Fetch faults win over everything
      if (random32() % 16 == 0) begin
        item.inst.exc = word[16] ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
        item.inst.exc_second_half = !item.inst.rvc && word[17];
        item.dec = '0;
        item.exc = item.inst.exc;
        sent_faults++;
      end
    end
    if (item.exc == EXC_ILLEGAL) begin
      sent_illegal++;
    end
    if ((generator_phase >= 2) && (item.exc == EXC_NONE)) begin
      legal_seen[item.dec.op] = 1'b1;
    end
    item.inst.installed = random32() % 2 == 0;
    item.inst = place(item.inst);
    return 1'b1;
  endfunction

  function automatic void compare(expect_t want, lth_uq_entry_t seen);
    string diff;
    string lane_kind;
    decode_compared++;
    diff = field_diff(want.dec, seen.dec, want.exc, seen.exc);
    if (diff != "") begin
      decode_failed++;
      lane_kind = want.inst.rvc ? "rvc halfword" : "word";
      record("decoder", $sformatf(
             "%s exc_in %s: expected %s %s, seen %s %s, fields%s",
             lane_kind,
             want.inst.exc.name(),
             want.exc.name(),
             want.dec.op.name(),
             seen.exc.name(),
             seen.dec.op.name(),
             diff
             ), $sformatf(
             "decode %s exc_in %s: expected %s, seen %s",
             ref_encoding_string(
                 want.inst.raw, want.inst.rvc
             ),
             want.inst.exc.name(),
             ref_dec_string(
                 want.dec, want.exc
             ),
             ref_dec_string(
                 seen.dec, seen.exc
             )
             ));
    end
    if ((seen.pos != want.inst.pos) || (seen.rvc != want.inst.rvc) ||
        (seen.raw != want.inst.raw) || (seen.end_of_block != want.inst.end_of_block) ||
        (seen.exc_second_half != want.inst.exc_second_half)) begin
      decode_failed++;
      record("decoder", "carried fields", $sformatf(
             "decode %08h carried fields: expected pos %h rvc %0d raw %08h eob %0d second %0d, seen pos %h rvc %0d raw %08h eob %0d second %0d",
             want.inst.raw,
             want.inst.pos,
             want.inst.rvc,
             want.inst.raw,
             want.inst.end_of_block,
             want.inst.exc_second_half,
             seen.pos,
             seen.rvc,
             seen.raw,
             seen.end_of_block,
             seen.exc_second_half
             ));
    end
  endfunction

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Lanes and back-pressure, driven away from the sampling edge
  always @(negedge clk) begin
    if (!rst_n || !stimulus_enable) begin
      predecode_decode_valid_f4 <= '0;
      uq_decode_ready_d1 <= 1'b0;
      offered_count = 0;
    end else begin
      if (offer_taken || (offered_count == 0)) begin
        int unsigned lanes;
        lanes = random32() % 8;
        lanes = (lanes > DECODE_WIDTH) ? DECODE_WIDTH : lanes;
        offered_count = 0;
        for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
          predecode_decode_inst_f4[lane] <= '0;
          if ((lane < lanes) && !generator_done) begin
            if (next_item(offered[lane])) begin
              predecode_decode_inst_f4[lane] <= offered[lane].inst;
              offered_count++;
            end else begin
              generator_done = 1'b1;
            end
          end
        end
        predecode_decode_valid_f4 <= DECODE_WIDTH'((1 << offered_count) - 1);
      end
      uq_decode_ready_d1 <= (random32() % 8) != 0;
    end
  end

  always @(posedge clk) begin
    offer_taken = 1'b0;
    if (rst_n && stimulus_enable) begin
      if ((predecode_decode_valid_f4 != '0) && decode_predecode_ready_f4) begin
        offer_taken = 1'b1;
        for (int lane = 0; lane < offered_count; lane++) begin
          expected.push_back(offered[lane]);
        end
      end
      idle_cycles++;
      if ((decode_uq_valid_d1 != '0) && uq_decode_ready_d1) begin
        idle_cycles = 0;
        for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
          if (decode_uq_valid_d1[lane]) begin
            if (expected.size() == 0) begin
              record("decoder", "unexpected micro-op", $sformatf(
                     "decode: micro-op %08h in lane %0d with nothing outstanding",
                     decode_uq_entry_d1[lane].raw,
                     lane
                     ));
            end else begin
              compare(expected.pop_front(), decode_uq_entry_d1[lane]);
            end
          end
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", random_words)) random_words = 1000000;
    if (!$value$plusargs("print=%d", print_limit)) print_limit = 40;
    random_state = {32'h9e3779b9, seed} ^ 64'h2545f4914f6cdd1d;
    if (random_state == '0) random_state = 64'h1;
    failures = 0;
    printed = 0;
    expand_compared = 0;
    expand_skipped = 0;
    expand_failed = 0;
    decode_compared = 0;
    decode_failed = 0;
    sent_directed = 0;
    sent_halfwords = 0;
    sent_words = 0;
    sent_near = 0;
    foreach (legal_seen[op]) begin
      legal_seen[op] = 1'b0;
    end
    sent_faults = 0;
    sent_illegal = 0;
    generator_phase = 0;
    generator_index = 0;
    generator_done = 1'b0;
    position_ptr = '0;
    position_offset = 0;
    position_count = 0;
    offered_count = 0;
    offer_taken = 1'b0;
    idle_cycles = 0;
    rst_n = 1'b1;
    recovery_decode_squash_valid = 1'b0;
    recovery_decode_squash = '0;
    predecode_decode_valid_f4 = '0;
    predecode_decode_inst_f4 = '0;
    uq_decode_ready_d1 = 1'b0;
    tb_expand_half = '0;

    // Reset falls after time 0, so every asynchronous reset sees an edge
    #1 rst_n = 1'b0;

    // Model on its own
    failures += run_directed();
    failures += run_block_selftest();

    // Expander against the model
    check_expander();
    $display(
        "expander: %0d compressed halfwords compared, %0d with bits 1:0 = 11 skipped, %0d mismatches",
        expand_compared, expand_skipped, expand_failed);

    // Decoder against the model
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    idle_cycles = 0;
    stimulus_enable = 1'b1;
    while (!(generator_done && (offered_count == 0) && (expected.size() == 0)) &&
           (idle_cycles <= STALL_LIMIT)) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    if (expected.size() != 0) begin
      record("decoder", "stall", $sformatf("decode: %0d micro-ops never came out", expected.size()
             ));
    end
    $display(
        "decoder: %0d micro-ops compared (%0d directed, %0d halfwords, %0d one-bit table misses, %0d random words, %0d random halfwords, %0d fetch faults, %0d expected illegal), %0d mismatches",
        decode_compared, sent_directed, sent_halfwords, sent_near, sent_words,
        decode_compared - sent_directed - sent_halfwords - sent_near - sent_words, sent_faults,
        sent_illegal, decode_failed);

    // Every operation must have been seen legal outside the directed cases
    legal_ops = 0;
    for (int op = 1; op <= ROWS; op++) begin
      if (legal_seen[op]) begin
        legal_ops++;
      end else begin
        record("coverage", "operation never legal", $sformatf(
               "coverage: %s never decoded legal from generated words", lth_op_e'(op)));
      end
    end
    $display("coverage: %0d of %0d operations decoded legal from generated words", legal_ops, ROWS);

    // Disagreements by class
    foreach (classes[name]) begin
      $display("CLASS %s: %0d, e.g. %s", name, classes[name].count, classes[name].example);
    end
    if (failures == 0) begin
      $display("PASS lth_refcheck seed %0d", seed);
    end else begin
      $display("FAIL lth_refcheck seed %0d: %0d mismatches", seed, failures);
    end
    $finish;
  end

endmodule

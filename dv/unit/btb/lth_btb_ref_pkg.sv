// Reference model of lth_btb

// Helpers take whole addresses and rows and use a few bits of them
/* verilator lint_off UNUSEDSIGNAL */
package lth_btb_ref_pkg;
  import lth_pkg::*;

  localparam int unsigned BANKS = PRED_BANKS;
  localparam int unsigned L1_ROWS = BTB_L1_SETS / BANKS;
  localparam int unsigned L2_ROWS = BTB_L2_SETS / BANKS;
  localparam int unsigned L1_WAYS = BTB_L1_WAYS;
  localparam int unsigned L2_WAYS = BTB_L2_WAYS;
  localparam int unsigned DATA_W = 103;
  localparam int unsigned WORD_W = DATA_W + 1;
  localparam int unsigned TAG_W = 20;
  localparam int unsigned INIT_CYCLES = 512;

  // Meta levels
  localparam logic [1:0] LEVEL_MISS = 2'd0;
  localparam logic [1:0] LEVEL_1 = 2'd1;
  localparam logic [1:0] LEVEL_2 = 2'd2;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct {
    int level;
    int bank;
    int row;
    int way;
    word_t word;
  } write_t;

  // Own-write accesses
  localparam int OWN_BEAT1 = 0;
  localparam int OWN_READ = 1;
  localparam int OWN_BEAT2 = 2;

  typedef struct {
    bit valid;
    int bank;
    int r1;
    int beat1_count;
    write_t beat1[L1_WAYS+L2_WAYS];
    bit has_beat2;
    write_t beat2;
    int phase;
    int hold;
  } own_write_t;

  typedef struct {
    bit valid;
    bit live;
    logic [VA_W-1:0] pc;
    word_t l1[L1_WAYS];
    word_t l2[L2_WAYS];
  } stage_t;

  // Events the testbench counts for its coverage report
  typedef struct {
    int l1_hit;
    int l2_hit;
    int miss;
    int miss_free_way;
    int miss_counter_way;
    int promotion;
    int promotion_no_victim;
    int victim_same_row;
    int victim_other_row;
    int victim_counter;
    int victim_other_free_way;
    int victim_other_way_w;
    int victim_over_bad_way;
    int start_with_update_taken;
    int promotion_blocked_busy;
    int promotion_blocked_row;
    int promotion_after_last_beat;
    int kill1_duplicate;
    int kill2_duplicate;
    int invalidation_only;
    int l1_parity;
    int l2_parity;
    int beat_waited;
    int update_level[4];
    int update_high_way;
    int slot0_region[4];
    int inject_walk;
    int inject_beat;
    int inject_update;
    int inject_outside;
  } model_events_t;

  function automatic logic [7:0] hash_of(logic [VA_W-1:0] pc);
    return pc[29:22] ^ pc[37:30] ^ pc[45:38] ^ {6'b0, pc[47:46]};
  endfunction

  function automatic int bank_of(logic [VA_W-1:0] pc);
    return int'(pc[PRED_BANK_BIT]);
  endfunction

  function automatic logic [7:0] r1_of(logic [VA_W-1:0] pc);
    return pc[13:6] ^ pc[21:14];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(logic [VA_W-1:0] pc);
    return {pc[4:1], pc[21:14], hash_of(pc)};
  endfunction

  function automatic logic [8:0] r2_of(logic [VA_W-1:0] pc);
    return {tag_of(pc) [0], r1_of(pc)};
  endfunction

  function automatic bit word_valid(word_t word);
    return word[0];
  endfunction

  function automatic bit word_bad(word_t word);
    return ^word;
  endfunction

  function automatic logic [TAG_W-1:0] word_tag(word_t word);
    return word[20:1];
  endfunction

  function automatic word_t with_parity(logic [DATA_W-1:0] data);
    return {^data, data};
  endfunction

  // Slot 0 target region against the block start, 3 when out of reach
  function automatic int region_of(logic [VA_W-1:0] target, logic [VA_W-1:0] start);
    logic [34:0] high_target, high_start;
    high_target = target[47:13];
    high_start  = start[47:13];
    if (high_target == high_start) return 0;
    if (high_target == high_start + 35'd1) return 1;
    if (high_target == high_start - 35'd1) return 2;
    return 3;
  endfunction

  function automatic word_t encode(lth_btb_entry_t entry, logic [VA_W-1:0] start);
    logic [DATA_W-1:0] data;
    int region;
    data = '0;
    data[0] = 1'b1;
    data[20:1] = tag_of(start);
    data[26:21] = entry.end_offset;
    if (entry.slot[0].valid) begin
      region = region_of(entry.slot[0].target, start);
      if (region != 3) begin
        data[27] = 1'b1;
        data[31:28] = entry.slot[0].offset[4:1];
        data[32] = entry.slot[0].rvc;
        data[44:33] = entry.slot[0].target[12:1];
        data[46:45] = 2'(region);
      end
    end
    if (entry.slot[1].valid) begin
      data[47] = 1'b1;
      data[51:48] = entry.slot[1].offset[4:1];
      data[54:52] = entry.slot[1].br_type;
      data[55] = entry.slot[1].rvc;
      data[102:56] = entry.slot[1].target[47:1];
    end
    return with_parity(data);
  endfunction

  // Entry as read back by a lookup of pc
  function automatic lth_btb_entry_t decode(word_t word, logic [VA_W-1:0] pc);
    lth_btb_entry_t entry;
    logic [34:0] high;
    entry = '0;
    entry.end_offset = word[26:21];
    if (word[27]) begin
      high = pc[47:13];
      if (word[46:45] == 2'd1) high = high + 35'd1;
      if (word[46:45] == 2'd2) high = high - 35'd1;
      entry.slot[0].valid = 1'b1;
      entry.slot[0].offset = {1'b0, word[31:28], 1'b0};
      entry.slot[0].br_type = BR_COND;
      entry.slot[0].rvc = word[32];
      entry.slot[0].target = {high, word[44:33], 1'b0};
    end
    if (word[47]) begin
      entry.slot[1].valid = 1'b1;
      entry.slot[1].offset = {1'b0, word[51:48], 1'b0};
      entry.slot[1].br_type = lth_br_type_e'(word[54:52]);
      entry.slot[1].rvc = word[55];
      entry.slot[1].target = {word[102:56], 1'b0};
    end
    return entry;
  endfunction

  function automatic logic [ERR_LOCATION_W-1:0] l2_location(int bank, logic [8:0] r2, int way);
    return {1'b1, 2'b00, 1'(bank), r2, 3'(way)};
  endfunction

  function automatic logic [BTB_META_W-1:0] make_meta(logic [1:0] level, int way, bit promoted);
    logic [BTB_META_W-1:0] meta;
    meta = '0;
    meta[1:0] = level;
    meta[4:2] = 3'(way);
    meta[5] = promoted;
    return meta;
  endfunction

  /* verilator lint_off DECLFILENAME */
  class btb_model;
    word_t l1_mem[BANKS][L1_ROWS][L1_WAYS];
    word_t l2_mem[BANKS][L2_ROWS][L2_WAYS];

    int unsigned since_reset;
    int alloc_counter;
    int victim_counter;
    own_write_t own;

    stage_t p1, p2;
    bit update_pending;
    lth_btb_update_t update_q;

    // p3 register
    logic p3_valid;
    lth_btb_resp_t p3_resp;
    logic p3_err_valid;
    lth_err_report_t p3_err;

    // Results of eval() for the current cycle
    logic out_p2_valid;
    lth_btb_resp_t out_p2;
    logic out_ready;
    logic out_init_done;
    write_t writes[$];
    bit beat_now;
    bit read_now;
    bit start_now;
    own_write_t started;
    bit victim_step;
    logic next_p3_valid;
    lth_btb_resp_t next_p3;
    logic next_err_valid;
    lth_err_report_t next_err;

    model_events_t events;

    static function void clear_stage(ref stage_t stage);
      stage.valid = 1'b0;
      stage.live = 1'b0;
      stage.pc = '0;
      foreach (stage.l1[w]) stage.l1[w] = '0;
      foreach (stage.l2[w]) stage.l2[w] = '0;
    endfunction

    function new();
      events = '{default: 0};
      reset();
    endfunction

    // The walk rewrites every row before any lookup is live, so we clean
    // the arrays at once and only apply what an injection flips in it.
    function void reset();
      foreach (l1_mem[b, r, w]) l1_mem[b][r][w] = '0;
      foreach (l2_mem[b, r, w]) l2_mem[b][r][w] = '0;
      since_reset = 0;
      alloc_counter = 0;
      victim_counter = 0;
      own = '{default: 0};
      clear_stage(p1);
      clear_stage(p2);
      update_pending = 1'b0;
      update_q = '0;
      p3_valid = 1'b0;
      p3_resp = '0;
      p3_err_valid = 1'b0;
      p3_err = '0;
      writes.delete();
    endfunction

    function bit init_done();
      return since_reset >= INIT_CYCLES;
    endfunction

    function void report();
      $display("l1_hit %0d l2_hit %0d miss %0d (free way %0d, counter %0d)", events.l1_hit,
               events.l2_hit, events.miss, events.miss_free_way, events.miss_counter_way);
      $display("promotion %0d, no victim %0d, same row %0d, other row %0d, victim counter %0d",
               events.promotion, events.promotion_no_victim, events.victim_same_row,
               events.victim_other_row, events.victim_counter);
      $display("victim into the other row: free way %0d, way w %0d, over a failing way %0d",
               events.victim_other_free_way, events.victim_other_way_w, events.victim_over_bad_way);
      $display("own write started with an update taken %0d", events.start_with_update_taken);
      $display("promotion after a last beat %0d, blocked busy %0d, blocked row %0d",
               events.promotion_after_last_beat, events.promotion_blocked_busy,
               events.promotion_blocked_row);
      $display("duplicates l1 %0d l2 %0d, invalidation only %0d, parity l1 %0d l2 %0d",
               events.kill1_duplicate, events.kill2_duplicate, events.invalidation_only,
               events.l1_parity, events.l2_parity);
      $display("beat waits %0d, update levels %0p, high way %0d, slot 0 regions %0p",
               events.beat_waited, events.update_level, events.update_high_way,
               events.slot0_region);
      $display("inject walk %0d beat %0d update %0d outside %0d", events.inject_walk,
               events.inject_beat, events.inject_update, events.inject_outside);
    endfunction

    function write_t update_write(lth_btb_update_t u, output bit writes_ram);
      write_t write;
      logic [1:0] level;
      level = u.meta[1:0];
      write.bank = bank_of(u.start_va);
      write.word = encode(u.entry, u.start_va);
      if (level == LEVEL_1) begin
        write.level = 1;
        write.row   = int'(r1_of(u.start_va));
        write.way   = int'(u.meta[3:2]);
        writes_ram  = 1'b1;
      end else begin
        write.level = 2;
        write.row   = int'(r2_of(u.start_va));
        write.way   = int'(u.meta[4:2]);
        writes_ram  = (write.way < L2_WAYS);
      end
      return write;
    endfunction

    // Everything seen in the current cycle, from the state after the last
    // edge. Only the injection's done depends on an input of the cycle.
    function void add_beat1(write_t write);
      started.beat1[started.beat1_count] = write;
      started.beat1_count++;
    endfunction

    function void eval();
      write_t update_word;
      bit update_writes;
      logic [7:0] r1;
      int bank;
      bit l1_match[L1_WAYS], l2_match[L2_WAYS];
      int l1_first, l2_first;
      logic [L1_WAYS-1:0] kill1;
      logic [L2_WAYS-1:0] kill2;
      bit row_written;
      bit busy_ok;
      bit last_beat_now;

      writes.delete();
      out_init_done = init_done();
      out_ready = init_done() && !own.valid;
      out_p2_valid = p2.valid;
      out_p2 = '0;
      start_now = 1'b0;
      victim_step = 1'b0;
      next_p3_valid = p2.valid;
      next_p3 = '0;
      next_err_valid = 1'b0;
      next_err = '0;

      // Walk
      if (!init_done()) begin
        for (int b = 0; b < int'(BANKS); b++) begin
          for (int w = 0; w < int'(L1_WAYS); w++) begin
            if (since_reset < L1_ROWS) writes.push_back('{1, b, int'(since_reset), w, '0});
          end
        end
        for (int b = 0; b < int'(BANKS); b++) begin
          for (int w = 0; w < int'(L2_WAYS); w++) begin
            writes.push_back('{2, b, int'(since_reset), w, '0});
          end
        end
      end

      // Update taken last cycle
      update_writes = 1'b0;
      if (update_pending) begin
        update_word = update_write(update_q, update_writes);
        if (update_writes) writes.push_back(update_word);
      end

      // Own-write access (beat 1, read of the victim's row, beat 2), when p1
      // leaves its bank alone and no update writes
      beat_now = 1'b0;
      read_now = 1'b0;
      last_beat_now = 1'b0;
      if (own.valid && !(p1.valid && (bank_of(p1.pc) == own.bank)) && !update_writes) begin
        case (own.phase)
          OWN_BEAT1: begin
            beat_now = 1'b1;
            for (int i = 0; i < own.beat1_count; i++) writes.push_back(own.beat1[i]);
            last_beat_now = !own.has_beat2;
          end
          OWN_READ: read_now = 1'b1;
          default: begin
            if (own.hold == 0) begin
              beat_now = 1'b1;
              writes.push_back(own.beat2);
              last_beat_now = 1'b1;
            end
          end
        endcase
      end
      if (own.valid && !beat_now && !read_now) events.beat_waited++;

      if (!p2.valid || !p2.live) return;

      // p2 of a live lookup
      bank = bank_of(p2.pc);
      r1 = r1_of(p2.pc);
      l1_first = -1;
      l2_first = -1;
      kill1 = '0;
      kill2 = '0;
      for (int w = 0; w < int'(L1_WAYS); w++) begin
        l1_match[w] = word_valid(p2.l1[w]) && (word_tag(p2.l1[w]) == tag_of(p2.pc)) &&
            !word_bad(p2.l1[w]);
        if (word_bad(p2.l1[w])) kill1[w] = 1'b1;
        if (l1_match[w]) begin
          if (l1_first < 0) begin
            l1_first = w;
          end else begin
            kill1[w] = 1'b1;
            events.kill1_duplicate++;
          end
        end
      end
      for (int w = 0; w < int'(L2_WAYS); w++) begin
        l2_match[w] = word_valid(p2.l2[w]) && (word_tag(p2.l2[w]) == tag_of(p2.pc)) &&
            !word_bad(p2.l2[w]);
        if (word_bad(p2.l2[w])) kill2[w] = 1'b1;
        if (l2_match[w]) begin
          if (l2_first < 0 && l1_first < 0) begin
            l2_first = w;
          end else begin
            kill2[w] = 1'b1;
            events.kill2_duplicate++;
          end
        end
      end
      // Error report at p3: first failing way, level 1 before level 2
      next_err.array = ARRAY_BTB;
      next_err.corrected = 1'b1;
      for (int w = 0; w < int'(L1_WAYS); w++) begin
        if (word_bad(p2.l1[w]) && !next_err_valid) begin
          next_err_valid = 1'b1;
          next_err.location = {1'b0, 2'b00, 1'b0, 1'(bank), r1, 3'(w)};
          events.l1_parity++;
        end
      end
      for (int w = 0; w < int'(L2_WAYS); w++) begin
        if (word_bad(p2.l2[w]) && !next_err_valid) begin
          next_err_valid = 1'b1;
          next_err.location = l2_location(bank, r2_of(p2.pc), w);
          events.l2_parity++;
        end
      end

      // Can an own write start in this cycle
      busy_ok = !own.valid || last_beat_now;
      row_written = 1'b0;
      foreach (writes[i]) begin
        if ((writes[i].bank == bank) && (8'(writes[i].row) == r1)) row_written = 1'b1;
      end

      started = '{default: 0};
      started.valid = 1'b1;
      started.bank = bank;
      started.r1 = int'(r1);

      if (l1_first >= 0) begin
        // Level-1 hit, with its duplicates and failing ways removed
        events.l1_hit++;
        out_p2.hit   = 1'b1;
        out_p2.entry = decode(p2.l1[l1_first], p2.pc);
        out_p2.meta  = make_meta(LEVEL_1, l1_first, 1'b0);
        if ((kill1 != '0) || (kill2 != '0)) begin
          if (busy_ok && !row_written) start_now = 1'b1;
        end
      end else if (l2_first >= 0) begin
        // Level-2 hit: promotion of X into way v, victim V into way w
        int v;
        bit all_good;
        bit victim;
        word_t x, victim_word;
        events.l2_hit++;
        next_p3.hit = 1'b1;
        next_p3.entry = decode(p2.l2[l2_first], p2.pc);
        x = p2.l2[l2_first];
        v = -1;
        for (int w = L1_WAYS - 1; w >= 0; w--) begin
          if (!word_valid(p2.l1[w]) || word_bad(p2.l1[w])) v = w;
        end
        all_good = (v < 0);
        if (all_good) v = victim_counter;
        victim = word_valid(p2.l1[v]) && !word_bad(p2.l1[v]);
        victim_word = p2.l1[v];
        if (busy_ok && !row_written) begin
          start_now   = 1'b1;
          victim_step = all_good;
          out_p2.meta = make_meta(LEVEL_1, v, 1'b1);
          add_beat1('{1, bank, int'(r1), v, x});
          if (victim && (word_tag(victim_word) [0] == tag_of(p2.pc) [0])) begin
            add_beat1('{2, bank, int'(r2_of(p2.pc)), l2_first, victim_word});
            events.victim_same_row++;
          end else begin
            add_beat1('{2, bank, int'(r2_of(p2.pc)), l2_first, '0});
          end
          if (victim && (word_tag(victim_word) [0] != tag_of(p2.pc) [0])) begin
            started.has_beat2 = 1'b1;
            started.beat2 = '{
                2,
                bank,
                int'({word_tag(victim_word) [0], r1}),
                l2_first,
                victim_word
            };
            events.victim_other_row++;
          end
          if (!victim) events.promotion_no_victim++;
          if (all_good) events.victim_counter++;
          if (own.valid) events.promotion_after_last_beat++;
          events.promotion++;
          kill1[v] = 1'b0;
          kill2[l2_first] = 1'b0;
        end else begin
          out_p2.meta = make_meta(LEVEL_2, l2_first, 1'b0);
          if (!busy_ok) events.promotion_blocked_busy++;
          else events.promotion_blocked_row++;
        end
      end else begin
        // Miss: a free level-2 way, or the allocation counter
        int way;
        events.miss++;
        way = -1;
        for (int w = L2_WAYS - 1; w >= 0; w--) begin
          if (!word_valid(p2.l2[w]) || word_bad(p2.l2[w])) way = w;
        end
        if (way < 0) begin
          way = alloc_counter;
          events.miss_counter_way++;
        end else begin
          events.miss_free_way++;
        end
        out_p2.meta = make_meta(LEVEL_MISS, way, 1'b0);
        if ((kill1 != '0) || (kill2 != '0)) begin
          if (busy_ok && !row_written) start_now = 1'b1;
        end
      end
      next_p3.meta = out_p2.meta;

      // Invalidations join the own write
      if (start_now) begin
        for (int w = 0; w < int'(L1_WAYS); w++) begin
          if (kill1[w]) add_beat1('{1, bank, int'(r1), w, '0});
        end
        for (int w = 0; w < int'(L2_WAYS); w++) begin
          if (kill2[w]) add_beat1('{2, bank, int'(r2_of(p2.pc)), w, '0});
        end
        if (l2_first < 0 || l1_first >= 0) events.invalidation_only++;
      end
    endfunction

    // Writes of this cycle in injection order: level 1 before level 2,
    // bank 0 before bank 1, lower way first
    function int first_write();
      int best;
      best = -1;
      foreach (writes[i]) begin
        if ((best < 0) || (writes[i].level < writes[best].level) ||
            ((writes[i].level == writes[best].level) && (writes[i].bank < writes[best].bank)) ||
            ((writes[i].level == writes[best].level) && (writes[i].bank == writes[best].bank) &&
             (writes[i].way < writes[best].way))) begin
          best = i;
        end
      end
      return best;
    endfunction

    function bit inject_done(lth_inject_t inject);
      return inject.arm && (inject.array == ARRAY_BTB) && (writes.size() != 0);
    endfunction

    // The rising edge that ends the current cycle
    function void clock(logic req_valid, logic [VA_W-1:0] req_pc, logic update_fire,
                        lth_btb_update_t update, lth_inject_t inject);
      int flip;

      // Writes, the injection on the first one
      flip = inject_done(inject) ? first_write() : -1;
      if (flip >= 0) begin
        if (!init_done()) events.inject_walk++;
        else if (update_pending && !beat_now) events.inject_update++;
        else events.inject_beat++;
        if (inject.bit_index < WORD_W) begin
          writes[flip].word[inject.bit_index[6:0]] = ~writes[flip].word[inject.bit_index[6:0]];
        end else begin
          events.inject_outside++;
        end
      end
      foreach (writes[i]) begin
        if (writes[i].level == 1)
          l1_mem[writes[i].bank][writes[i].row][writes[i].way] = writes[i].word;
        else l2_mem[writes[i].bank][writes[i].row][writes[i].way] = writes[i].word;
      end

      // Own write state. The read picks beat 2's way: the lowest of that
      // row that is not valid or fails parity, otherwise way w.
      if (own.valid && (own.phase == OWN_BEAT2) && (own.hold > 0)) own.hold--;
      if (read_now) begin
        int way;
        way = -1;
        for (int w = L2_WAYS - 1; w >= 0; w--) begin
          word_t word;
          word = l2_mem[own.bank][own.beat2.row][w];
          if (!word_valid(word) || word_bad(word)) way = w;
        end
        if (way >= 0) begin
          own.beat2.way = way;
          events.victim_other_free_way++;
          if (word_bad(l2_mem[own.bank][own.beat2.row][way])) events.victim_over_bad_way++;
        end else begin
          events.victim_other_way_w++;
        end
        own.phase = OWN_BEAT2;
        own.hold  = 1;
      end else if (beat_now && (own.phase == OWN_BEAT1) && own.has_beat2) begin
        own.phase = OWN_READ;
      end else if (beat_now) begin
        own.valid = 1'b0;
      end
      if (start_now) begin
        own = started;
        if (update_fire) events.start_with_update_taken++;
      end
      if (victim_step) victim_counter = (victim_counter + 1) % L1_WAYS;

      // Commit-time update, written in the next cycle
      update_pending = update_fire;
      if (update_fire) begin
        update_q = update;
        events.update_level[update.meta[1:0]]++;
        if ((update.meta[1:0] != LEVEL_1) && (update.meta[4:2] >= 3'(L2_WAYS))) begin
          events.update_high_way++;
        end
        if ((update.meta[1:0] == LEVEL_MISS) || (update.meta[1:0] == 2'd3)) begin
          alloc_counter = (alloc_counter + 1) % L2_WAYS;
        end
        if (update.entry.slot[0].valid) begin
          events.slot0_region[region_of(update.entry.slot[0].target, update.start_va)]++;
        end
      end

      // Answer pipeline
      p3_valid = next_p3_valid;
      p3_resp = next_p3;
      p3_err_valid = next_err_valid;
      p3_err = next_err;
      p2 = p1;
      if (p2.valid && p2.live) begin
        int bank;
        bank = bank_of(p2.pc);
        for (int w = 0; w < int'(L1_WAYS); w++) p2.l1[w] = l1_mem[bank][r1_of(p2.pc)][w];
        for (int w = 0; w < int'(L2_WAYS); w++) p2.l2[w] = l2_mem[bank][r2_of(p2.pc)][w];
      end
      clear_stage(p1);
      p1.valid = req_valid;
      p1.live = req_valid && init_done();
      p1.pc = req_pc;

      since_reset++;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
/* verilator lint_on UNUSEDSIGNAL */

// Reference model of lth_tage and its global history

// Helpers take whole addresses and rows and use a few bits of them
/* verilator lint_off UNUSEDSIGNAL */
package lth_tage_ref_pkg;
  import lth_pkg::*;

  localparam int unsigned BANKS = PRED_BANKS;
  localparam int unsigned TABLE_ROWS = TAGE_TABLE_ENTRIES / BANKS;
  localparam int unsigned TABLE_ROW_W = 17;
  localparam int unsigned TABLE_ROW_BITS = $clog2(TABLE_ROWS);
  localparam int unsigned BIM_ROWS = TAGE_BASE_ENTRIES / BANKS;
  localparam int unsigned BIM_INDEX_W = $clog2(BIM_ROWS);
  localparam int unsigned BIM_ROW_W = 4;
  localparam int unsigned INIT_EDGES = 1024;
  localparam int unsigned TAG_W = TAGE_FOLD_TAG_W;

  localparam int HIST_LENGTH[TAGE_TABLES] = '{8, 14, 25, 44, 78, 138};

  // Tagged row fields
  localparam int unsigned ROW_U = 0;
  localparam int unsigned ROW_CTR0 = 1;
  localparam int unsigned ROW_CTR1 = 4;
  localparam int unsigned ROW_TAG = 7;
  localparam int unsigned ROW_VALID = 16;

  // Metadata fields
  localparam int unsigned META_PROVIDER = 0;
  localparam int unsigned META_PROVIDER_INDEX = 3;
  localparam int unsigned META_PROVIDER_ROW = 12;
  localparam int unsigned META_ALT_TAKEN = 29;
  localparam int unsigned META_VICTIM_IMAGE = 31;
  localparam int unsigned META_VICTIM_INDEX = 48;
  localparam int unsigned META_VICTIM_ALLOCATE = 57;
  localparam int unsigned META_VICTIM = 58;
  localparam int unsigned META_PERR_INDEX = 61;
  localparam int unsigned META_PERR_TABLE = 70;
  localparam int unsigned META_BIM_CTR = 73;
  localparam int unsigned META_BIM_PERR = 77;

  typedef logic [TABLE_ROW_W-1:0] table_row_t;
  typedef logic [TABLE_ROW_W:0] table_word_t;
  typedef logic [BIM_ROW_W:0] bim_word_t;

  // Events the testbench counts for its coverage report
  typedef struct {
    int provider[TAGE_TABLES+1];
    int alt_used;
    int alt_from_table;
    int bim_changed;
    int provider_written;
    int u_set;
    int u_cleared;
    int allocated[TAGE_TABLES+1];
    int alloc_blocked;
    int bim_perr;
    int table_perr;
    int parity_rewrite;
    int two_errors;
    int inject_done;
    int inject_outside;
    int both_slots_written;
  } model_events_t;

  function automatic logic [2:0] ctr_of(table_row_t row, int slot);
    return (slot == 0) ? row[ROW_CTR0+:3] : row[ROW_CTR1+:3];
  endfunction

  function automatic logic [2:0] sat3(logic [2:0] value, logic up);
    if (up) return (value == 3'd7) ? value : value + 3'd1;
    return (value == 3'd0) ? value : value - 3'd1;
  endfunction

  function automatic logic [1:0] sat2(logic [1:0] value, logic up);
    if (up) return (value == 2'd3) ? value : value + 2'd1;
    return (value == 2'd0) ? value : value - 2'd1;
  endfunction

  function automatic logic [TABLE_ROW_BITS-1:0] table_row_index(logic [VA_W-1:0] pc,
                                                                logic [TAGE_FOLD_IDX_W-1:0] fold);
    return pc[14:6] ^ pc[23:15] ^ fold[8:0] ^ {fold[9], 8'b0};
  endfunction

  function automatic logic [TAG_W-1:0] table_tag(logic [VA_W-1:0] pc,
                                                 logic [TAGE_FOLD_TAG_W-1:0] fold);
    return pc[32:24] ^ fold ^ {pc[4:1], 5'b0};
  endfunction

  function automatic logic [BIM_INDEX_W-1:0] bim_index(logic [VA_W-1:0] pc);
    return pc[16:6] ^ {7'b0, pc[4:1]};
  endfunction

  /* verilator lint_off DECLFILENAME */
  class tage_model;
    // Stored words, parity in the top bit
    table_word_t table_mem[TAGE_TABLES][BANKS][TABLE_ROWS];
    bim_word_t bim_mem[BANKS][BIM_ROWS];

    // Global history
    logic [GHIST_LEN-1:0] buffer;
    lth_ghist_state_t hist;

    // Answer pipeline
    logic valid_p1, valid_p2;
    lth_tage_resp_t resp_p1, resp_p2;
    logic err_valid_p1, err_valid_p2;
    lth_err_report_t err_p1, err_p2;

    int unsigned init_edges;
    model_events_t events;

    function new();
      events = '{default: 0};
      reset();
    endfunction

    // Reset: history cleared, pipeline empty, walk restarted. The walk
    // leaves every row clean, and nothing reads a RAM before it ends, so we
    // clean the arrays at once.
    function void reset();
      foreach (table_mem[k, b, r]) table_mem[k][b][r] = '0;
      foreach (bim_mem[b, r]) bim_mem[b][r] = bim_word(4'b0101);
      buffer = '0;
      hist = '0;
      valid_p1 = 1'b0;
      valid_p2 = 1'b0;
      resp_p1 = '0;
      resp_p2 = '0;
      err_valid_p1 = 1'b0;
      err_valid_p2 = 1'b0;
      err_p1 = '0;
      err_p2 = '0;
      init_edges = 0;
    endfunction

    function bit init_done();
      return init_edges >= INIT_EDGES;
    endfunction

    static function bim_word_t bim_word(logic [BIM_ROW_W-1:0] data);
      return {^data, data};
    endfunction

    static function table_word_t table_word(table_row_t data);
      return {^data, data};
    endfunction

    // History bit i, newest first
    function logic history_bit(int i);
      return buffer[GHIST_PTR_W'(hist.ptr-GHIST_PTR_W'(1)-GHIST_PTR_W'(i))];
    endfunction

    // Folds recomputed from the raw history
    function logic [TAGE_FOLD_IDX_W-1:0] raw_fold_idx(int k);
      logic [TAGE_FOLD_IDX_W-1:0] fold = '0;
      for (int i = 0; i < HIST_LENGTH[k]; i++) begin
        fold[i%TAGE_FOLD_IDX_W] ^= history_bit(i);
      end
      return fold;
    endfunction

    function logic [TAGE_FOLD_TAG_W-1:0] raw_fold_tag(int k);
      logic [TAGE_FOLD_TAG_W-1:0] fold = '0;
      for (int i = 0; i < HIST_LENGTH[k]; i++) begin
        fold[i%TAGE_FOLD_TAG_W] ^= history_bit(i);
      end
      return fold;
    endfunction

    function void push_bit(logic b);
      for (int k = 0; k < TAGE_TABLES; k++) begin
        logic leaving;
        logic [TAGE_FOLD_IDX_W-1:0] idx_fold;
        logic [TAGE_FOLD_TAG_W-1:0] tag_fold;
        leaving  = history_bit(HIST_LENGTH[k] - 1);
        idx_fold = {hist.fold_idx[k][TAGE_FOLD_IDX_W-2:0], hist.fold_idx[k][TAGE_FOLD_IDX_W-1]};
        idx_fold[0] ^= b;
        idx_fold[HIST_LENGTH[k]%TAGE_FOLD_IDX_W] ^= leaving;
        tag_fold = {hist.fold_tag[k][TAGE_FOLD_TAG_W-2:0], hist.fold_tag[k][TAGE_FOLD_TAG_W-1]};
        tag_fold[0] ^= b;
        tag_fold[HIST_LENGTH[k]%TAGE_FOLD_TAG_W] ^= leaving;
        hist.fold_idx[k] = idx_fold;
        hist.fold_tag[k] = tag_fold;
      end
      buffer[hist.ptr] = b;
      hist.ptr = hist.ptr + GHIST_PTR_W'(1);
    endfunction

    function void push(lth_hist_push_t bits);
      for (int i = 0; i < int'(bits.count) && i < BTB_SLOTS; i++) begin
        push_bit(bits.taken[i]);
      end
    endfunction

    function void repair(lth_ghist_repair_t r);
      if (r.clear) begin
        buffer = '0;
        hist   = '0;
      end else begin
        hist = r.state;
      end
      push(r.push);
    endfunction

    // History the lookup of a cycle indexes with: the register, or in a
    // repair cycle the state the repair leaves
    function lth_ghist_state_t lookup_hist(logic repair_valid, lth_ghist_repair_t r);
      logic [GHIST_LEN-1:0] saved_buffer;
      lth_ghist_state_t saved_hist;
      lth_ghist_state_t result;
      if (!repair_valid) return hist;
      saved_buffer = buffer;
      saved_hist   = hist;
      repair(r);
      result = hist;
      buffer = saved_buffer;
      hist   = saved_hist;
      return result;
    endfunction

    // Lookup against the arrays as they stand, with the update plan
    function void lookup(logic [VA_W-1:0] pc, lth_ghist_state_t h, output lth_tage_resp_t resp,
                         output logic err_valid, output lth_err_report_t err);
      logic bank;
      table_row_t row[TAGE_TABLES];
      logic [TABLE_ROW_BITS-1:0] index[TAGE_TABLES];
      logic [TAG_W-1:0] tag[TAGE_TABLES];
      logic [TAGE_TABLES-1:0] hit, perr;
      logic [BIM_INDEX_W-1:0] bindex;
      bim_word_t bword;
      logic [BIM_ROW_W-1:0] bim;
      logic bim_perr;
      logic [BTB_SLOTS-1:0] alt;
      int p, a, victim, failing;

      bank = pc[PRED_BANK_BIT];
      resp = '0;
      err_valid = 1'b0;
      err = '0;
      for (int k = 0; k < TAGE_TABLES; k++) begin
        table_word_t word;
        index[k] = table_row_index(pc, h.fold_idx[k]);
        tag[k] = table_tag(pc, h.fold_tag[k]);
        word = table_mem[k][bank][index[k]];
        row[k] = word[TABLE_ROW_W-1:0];
        perr[k] = ^word;
        hit[k] = row[k][ROW_VALID] && (row[k][ROW_TAG+:TAG_W] == tag[k]) && !perr[k];
      end
      bindex = bim_index(pc);
      bword = bim_mem[bank][bindex];
      bim_perr = ^bword;
      bim = bim_perr ? 4'b0101 : bword[BIM_ROW_W-1:0];

      // Provider and alternate
      p = 0;
      a = 0;
      for (int k = TAGE_TABLES; k >= 1; k--) begin
        if (hit[k-1]) begin
          if (p == 0) p = k;
          else if (a == 0) a = k;
        end
      end
      events.provider[p]++;
      for (int s = 0; s < BTB_SLOTS; s++) begin
        logic prov, weak_counter, use_alt;
        prov = (p > 0) ? ctr_of(row[p-1], s) [2] : bim[2*s+1];
        alt[s] = (a > 0) ? ctr_of(row[a-1], s) [2] : bim[2*s+1];
        weak_counter = (p > 0) && (ctr_of(row[p-1], s) inside {3'd3, 3'd4});
        use_alt = (p > 0) && weak_counter && !row[p-1][ROW_U];
        resp.taken[s] = use_alt ? alt[s] : prov;
        if (use_alt) begin
          events.alt_used++;
          if (a > 0) events.alt_from_table++;
        end
      end

      // Victim: the lowest free table above the provider, or table p+1 to
      // have its usefulness cleared
      victim = 0;
      for (int j = TAGE_TABLES; j > p; j--) begin
        if (!row[j-1][ROW_U] || perr[j-1]) victim = j;
      end
      failing = 0;
      for (int k = TAGE_TABLES; k >= 1; k--) begin
        if (perr[k-1]) failing = k;
      end

      resp.meta[META_PROVIDER+:3] = 3'(p);
      if (p > 0) begin
        resp.meta[META_PROVIDER_INDEX+:TABLE_ROW_BITS] = index[p-1];
        resp.meta[META_PROVIDER_ROW+:TABLE_ROW_W] = row[p-1];
      end
      resp.meta[META_ALT_TAKEN+:BTB_SLOTS] = alt;
      if (victim > 0) begin
        resp.meta[META_VICTIM_IMAGE+ROW_TAG+:TAG_W] = tag[victim-1];
        resp.meta[META_VICTIM_INDEX+:TABLE_ROW_BITS] = index[victim-1];
        resp.meta[META_VICTIM_ALLOCATE] = 1'b1;
        resp.meta[META_VICTIM+:3] = 3'(victim);
      end else if (p < TAGE_TABLES) begin
        resp.meta[META_VICTIM_IMAGE+:TABLE_ROW_W] = row[p];
        resp.meta[META_VICTIM_INDEX+:TABLE_ROW_BITS] = index[p];
        resp.meta[META_VICTIM+:3] = 3'(p + 1);
      end
      if (failing > 0) begin
        resp.meta[META_PERR_INDEX+:TABLE_ROW_BITS] = index[failing-1];
        resp.meta[META_PERR_TABLE+:3] = 3'(failing);
      end
      resp.meta[META_BIM_CTR+:BIM_ROW_W] = bim;
      resp.meta[META_BIM_PERR] = bim_perr;

      // Error report: bimodal first, then the lowest table
      if (bim_perr) events.bim_perr++;
      if (perr != '0) events.table_perr++;
      if ((bim_perr ? 1 : 0) + $countones(perr) > 1) events.two_errors++;
      err.array = ARRAY_TAGE;
      err.corrected = 1'b1;
      if (bim_perr) begin
        err_valid = 1'b1;
        err.location = {3'd0, 1'b0, bindex, bank};
      end else if (failing > 0) begin
        err_valid = 1'b1;
        err.location = {3'(failing), 1'b0, 2'b0, index[failing-1], bank};
      end
    endfunction

    // Writes of one update, in injection order: the bimodal base, then
    // tables 1 to 6. The injection, when armed, lands on the first one. With
    // apply clear nothing changes, and we only learn whether it injects.
    function bit update(lth_tage_update_t u, lth_inject_t inject, bit apply);
      logic bank;
      int p, victim, failing;
      table_row_t provider_row, victim_image;
      logic [TABLE_ROW_BITS-1:0] provider_index, victim_index, perr_index;
      logic [BTB_SLOTS-1:0] alt;
      logic [BIM_ROW_W-1:0] bim, new_bim;
      logic bim_perr;
      bit bim_write;
      bit table_write[TAGE_TABLES];
      table_row_t table_data[TAGE_TABLES];
      logic [TABLE_ROW_BITS-1:0] table_index[TAGE_TABLES];
      bit inject_pending, injected;
      model_events_t saved;

      saved = events;
      bank = u.start_va[PRED_BANK_BIT];
      p = int'(u.meta[META_PROVIDER+:3]);
      provider_index = u.meta[META_PROVIDER_INDEX+:TABLE_ROW_BITS];
      provider_row = u.meta[META_PROVIDER_ROW+:TABLE_ROW_W];
      alt = u.meta[META_ALT_TAKEN+:BTB_SLOTS];
      victim_image = u.meta[META_VICTIM_IMAGE+:TABLE_ROW_W];
      victim_index = u.meta[META_VICTIM_INDEX+:TABLE_ROW_BITS];
      victim = int'(u.meta[META_VICTIM+:3]);
      perr_index = u.meta[META_PERR_INDEX+:TABLE_ROW_BITS];
      failing = int'(u.meta[META_PERR_TABLE+:3]);
      bim = u.meta[META_BIM_CTR+:BIM_ROW_W];
      bim_perr = u.meta[META_BIM_PERR];
      foreach (table_write[k]) begin
        table_write[k] = 1'b0;
        table_data[k]  = '0;
        table_index[k] = '0;
      end

      // Bimodal base
      new_bim = bim;
      if (p == 0) begin
        for (int s = 0; s < BTB_SLOTS; s++) begin
          if (u.br_valid[s]) new_bim[2*s+:2] = sat2(bim[2*s+:2], u.taken[s]);
        end
      end
      bim_write = bim_perr || (new_bim != bim);
      if (new_bim != bim) events.bim_changed++;

      // Victim
      if (((u.br_valid & u.mispredict) != '0) && (victim >= 1) && (victim <= TAGE_TABLES)) begin
        table_row_t written;
        if (u.meta[META_VICTIM_ALLOCATE]) begin
          written = '0;
          written[ROW_VALID] = 1'b1;
          written[ROW_TAG+:TAG_W] = victim_image[ROW_TAG+:TAG_W];
          for (int s = 0; s < BTB_SLOTS; s++) begin
            written[(s==0?ROW_CTR0 : ROW_CTR1)+:3] = (u.br_valid[s] && u.taken[s]) ? 3'd4 : 3'd3;
          end
          events.allocated[victim]++;
        end else begin
          written = victim_image;
          written[ROW_U] = 1'b0;
          events.alloc_blocked++;
          events.allocated[0]++;
          if (victim_image[ROW_U]) events.u_cleared++;
        end
        table_write[victim-1] = 1'b1;
        table_data[victim-1]  = written;
        table_index[victim-1] = victim_index;
      end

      // Parity rewrite of the lowest failing table
      if ((failing >= 1) && (failing <= TAGE_TABLES) && !table_write[failing-1]) begin
        table_write[failing-1] = 1'b1;
        table_data[failing-1]  = '0;
        table_index[failing-1] = perr_index;
        events.parity_rewrite++;
      end
      if (bim_perr) events.parity_rewrite++;

      // Provider counters and usefulness
      if ((p >= 1) && (p <= TAGE_TABLES)) begin
        table_row_t new_row;
        bit any_right, any_counted;
        new_row = provider_row;
        any_right = 1'b0;
        any_counted = 1'b0;
        for (int s = 0; s < BTB_SLOTS; s++) begin
          if (u.br_valid[s]) begin
            new_row[(s==0?ROW_CTR0 : ROW_CTR1)+:3] = sat3(ctr_of(provider_row, s), u.taken[s]);
            if (ctr_of(provider_row, s) [2] != alt[s]) begin
              any_counted = 1'b1;
              if (ctr_of(provider_row, s) [2] == u.taken[s]) any_right = 1'b1;
            end
          end
        end
        if (any_right) new_row[ROW_U] = 1'b1;
        else if (any_counted) new_row[ROW_U] = 1'b0;
        if (new_row[ROW_U] && !provider_row[ROW_U]) events.u_set++;
        if (!new_row[ROW_U] && provider_row[ROW_U]) events.u_cleared++;
        if (new_row != provider_row) begin
          table_write[p-1] = 1'b1;
          table_data[p-1]  = new_row;
          table_index[p-1] = provider_index;
          events.provider_written++;
          if (u.br_valid == 2'b11) events.both_slots_written++;
        end
      end

      // Writes, with the injection on the first one
      inject_pending = inject.arm && (inject.array == ARRAY_TAGE);
      injected = 1'b0;
      if (bim_write) begin
        bim_word_t word;
        word = bim_word(new_bim);
        if (inject_pending) begin
          if (int'(inject.bit_index) < BIM_ROW_W + 1) begin
            word[3'(inject.bit_index)] = ~word[3'(inject.bit_index)];
          end else begin
            events.inject_outside++;
          end
          inject_pending = 1'b0;
          injected = 1'b1;
        end
        if (apply) bim_mem[bank][bim_index(u.start_va)] = word;
      end
      for (int k = 0; k < TAGE_TABLES; k++) begin
        if (table_write[k]) begin
          table_word_t word;
          word = table_word(table_data[k]);
          if (inject_pending) begin
            if (int'(inject.bit_index) < TABLE_ROW_W + 1) begin
              word[5'(inject.bit_index)] = ~word[5'(inject.bit_index)];
            end else begin
              events.inject_outside++;
            end
            inject_pending = 1'b0;
            injected = 1'b1;
          end
          if (apply) table_mem[k][bank][table_index[k]] = word;
        end
      end
      if (injected) events.inject_done++;
      if (!apply) events = saved;
      return injected;
    endfunction

    // One rising edge with the inputs of the cycle that it ends
    function void clock(logic req_valid, logic [VA_W-1:0] req_pc, logic push_valid,
                        lth_hist_push_t push_bits, logic repair_valid,
                        lth_ghist_repair_t repair_bits, logic update_fire,
                        lth_tage_update_t update_bits, lth_inject_t inject);
      lth_tage_resp_t resp;
      logic err_valid;
      lth_err_report_t err;

      // Answer pipeline
      valid_p2 = valid_p1;
      resp_p2 = resp_p1;
      err_valid_p2 = err_valid_p1;
      err_p2 = err_p1;
      valid_p1 = req_valid;
      resp_p1 = '0;
      err_valid_p1 = 1'b0;
      err_p1 = '0;

      // A repair already reaches the lookup of its own cycle, a push does not
      if (repair_valid) begin
        repair(repair_bits);
      end

      if (req_valid && init_done()) begin
        lookup(req_pc, hist, resp, err_valid, err);
        resp_p1 = resp;
        err_valid_p1 = err_valid;
        err_p1 = err;
      end

      // Commit-time write
      if (update_fire) begin
        void'(update(update_bits, inject, 1'b1));
      end

      // History
      if (!repair_valid && push_valid) begin
        push(push_bits);
      end

      if (!init_done()) init_edges++;
    endfunction
  endclass

  // Indirect predictor
  localparam int unsigned IT_ROWS = ITTAGE_ENTRIES / BANKS;
  localparam int unsigned IT_ROW_BITS = $clog2(IT_ROWS);
  localparam int unsigned IT_ROW_W = 58;
  localparam int unsigned IT_INIT_EDGES = 256;
  localparam int unsigned IT_FOLD_TABLE = 3;

  typedef logic [IT_ROW_W:0] it_word_t;

  typedef struct {
    int hit;
    int perr;
    int allocated;
    int replaced;
    int parity_rewrite;
    int inject_done;
    int inject_outside;
  } it_events_t;

  function automatic logic [IT_ROW_BITS-1:0] it_row_index(logic [VA_W-1:0] pc, lth_ghist_state_t h);
    logic [TAGE_FOLD_IDX_W-1:0] fold;
    fold = h.fold_idx[IT_FOLD_TABLE];
    return pc[13:6] ^ pc[21:14] ^ fold[7:0] ^ {fold[9:8], 6'b0};
  endfunction

  function automatic logic [TAG_W-1:0] it_tag(logic [VA_W-1:0] pc, lth_ghist_state_t h);
    return pc[30:22] ^ h.fold_tag[IT_FOLD_TABLE] ^ {pc[4:1], 5'b0};
  endfunction

  class ittage_model;
    it_word_t mem[BANKS][IT_ROWS];
    logic valid_p1, valid_p2;
    lth_ittage_resp_t resp_p1, resp_p2;
    logic err_valid_p1, err_valid_p2;
    lth_err_report_t err_p1, err_p2;
    int unsigned init_edges;
    it_events_t events;

    function new();
      events = '{default: 0};
      reset();
    endfunction

    function void reset();
      foreach (mem[b, r]) mem[b][r] = '0;
      valid_p1 = 1'b0;
      valid_p2 = 1'b0;
      resp_p1 = '0;
      resp_p2 = '0;
      err_valid_p1 = 1'b0;
      err_valid_p2 = 1'b0;
      err_p1 = '0;
      err_p2 = '0;
      init_edges = 0;
    endfunction

    function bit init_done();
      return init_edges >= IT_INIT_EDGES;
    endfunction

    function void lookup(logic [VA_W-1:0] pc, lth_ghist_state_t h, output lth_ittage_resp_t resp,
                         output logic err_valid, output lth_err_report_t err);
      it_word_t word;
      logic [IT_ROW_BITS-1:0] row;
      logic perr;
      row = it_row_index(pc, h);
      word = mem[pc[PRED_BANK_BIT]][row];
      perr = ^word;
      resp = '0;
      resp.hit = word[IT_ROW_W-1] && (word[IT_ROW_W-2-:TAG_W] == it_tag(pc, h)) && !perr;
      if (resp.hit) resp.target = word[VA_W-1:0];
      resp.meta[0] = resp.hit;
      resp.meta[1] = perr;
      resp.meta[2+:IT_ROW_BITS] = row;
      resp.meta[2+IT_ROW_BITS+:TAG_W] = it_tag(pc, h);
      err_valid = perr;
      err = '0;
      err.array = ARRAY_ITTAGE;
      err.corrected = 1'b1;
      if (perr) err.location = {7'b0, row, pc[PRED_BANK_BIT]};
      if (resp.hit) events.hit++;
      if (perr) events.perr++;
    endfunction

    // Returns whether the write takes an armed injection. With apply clear
    // nothing changes.
    function bit update(lth_ittage_update_t u, lth_inject_t inject, bit apply);
      it_word_t word;
      bit write;
      write = 1'b0;
      word  = '0;
      if (u.mispredict) begin
        write = 1'b1;
        word[IT_ROW_W-1:0] = {1'b1, u.meta[2+IT_ROW_BITS+:TAG_W], u.target};
        if (apply) begin
          if (u.meta[0]) events.replaced++;
          else events.allocated++;
        end
      end else if (u.meta[1]) begin
        write = 1'b1;
        if (apply) events.parity_rewrite++;
      end
      if (!write) return 1'b0;
      word[IT_ROW_W] = ^word[IT_ROW_W-1:0];
      if (inject.arm && (inject.array == ARRAY_ITTAGE)) begin
        if (int'(inject.bit_index) <= int'(IT_ROW_W)) begin
          word[6'(inject.bit_index)] = ~word[6'(inject.bit_index)];
        end else if (apply) begin
          events.inject_outside++;
        end
        if (apply) events.inject_done++;
        if (apply) mem[u.start_va[PRED_BANK_BIT]][u.meta[2+:IT_ROW_BITS]] = word;
        return 1'b1;
      end
      if (apply) mem[u.start_va[PRED_BANK_BIT]][u.meta[2+:IT_ROW_BITS]] = word;
      return 1'b0;
    endfunction

    function void clock(logic req_valid, logic [VA_W-1:0] req_pc, lth_ghist_state_t req_hist,
                        logic update_fire, lth_ittage_update_t update_bits, lth_inject_t inject);
      lth_ittage_resp_t resp;
      logic err_valid;
      lth_err_report_t err;
      valid_p2 = valid_p1;
      resp_p2 = resp_p1;
      err_valid_p2 = err_valid_p1;
      err_p2 = err_p1;
      valid_p1 = req_valid;
      resp_p1 = '0;
      err_valid_p1 = 1'b0;
      err_p1 = '0;
      if (req_valid && init_done()) begin
        lookup(req_pc, req_hist, resp, err_valid, err);
        resp_p1 = resp;
        err_valid_p1 = err_valid;
        err_p1 = err;
      end
      if (update_fire) void'(update(update_bits, inject, 1'b1));
      if (!init_done()) init_edges++;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
/* verilator lint_on UNUSEDSIGNAL */

// BTB p2 stage: tag compare and way select of both levels, the meta, and the
// promotion and invalidations that a lookup starts
//
// Level 1 goes straight to the p2 answer. Level 2 is selected here and
// registered by the caller for p3. A way with bad parity never matches, and a
// lookup that finds bad or duplicate ways hands them to the own-write engine
// together with any promotion.
module lth_btb_lookup
  import lth_pkg::*;
  import lth_btb_pkg::*;
(
    input logic live,
    input logic bank,
    input logic [BTB_L1_ROW_W-1:0] row1,
    input logic [BTB_TAG_W-1:0] tag,
    input lth_btb_region_t region,
    input lth_btb_word_t [BTB_L1_WAYS-1:0] l1_word,
    input logic [BTB_L1_WAYS-1:0] l1_parity_error,
    input lth_btb_word_t [BTB_L2_WAYS-1:0] l2_word,
    input logic [BTB_L2_WAYS-1:0] l2_parity_error,
    input logic [BTB_L1_WAY_W-1:0] victim_count,
    input logic [BTB_L2_WAY_W-1:0] alloc_count,
    input logic own_ok,
    output logic l1_hit,
    output lth_btb_entry_t l1_entry,
    output logic l2_hit,
    output lth_btb_entry_t l2_entry,
    output lth_btb_meta_t meta,
    output logic own_start,
    output lth_btb_own_t own,
    output logic victim_step,
    output logic err_valid,
    output lth_err_report_t err
);

  logic [BTB_L1_WAYS-1:0] l1_match;
  logic [BTB_L1_WAYS-1:0] l1_free;
  logic [BTB_L1_WAYS-1:0] l1_first;
  logic [BTB_L1_WAY_W-1:0] l1_way;
  logic [BTB_L2_WAYS-1:0] l2_match;
  logic [BTB_L2_WAYS-1:0] l2_free;
  logic [BTB_L2_WAYS-1:0] l2_first;
  logic [BTB_L2_WAY_W-1:0] l2_way;
  logic l2_any;
  logic [BTB_L1_WAYS-1:0] l1_kill;
  logic [BTB_L2_WAYS-1:0] l2_kill;
  logic promote_wanted;
  logic promote;
  logic [BTB_L1_WAY_W-1:0] victim_way;
  logic [BTB_L1_WAY_W-1:0] free_way;
  logic victim_valid;
  lth_btb_word_t victim_word;
  logic [BTB_L2_WAY_W-1:0] alloc_way;
  logic [BTB_L2_WAY_W-1:0] alloc_free_way;
  lth_btb_word_t l1_hit_word;
  lth_btb_word_t l2_hit_word;
  logic l1_error;
  logic [BTB_L1_WAY_W-1:0] l1_error_way;
  logic [BTB_L2_WAY_W-1:0] l2_error_way;

  // Way match
  always_comb begin
    for (int w = 0; w < BTB_L1_WAYS; w++) begin
      l1_match[w] = l1_word[w].valid && (l1_word[w].tag == tag) && !l1_parity_error[w];
      l1_free[w]  = !l1_word[w].valid || l1_parity_error[w];
    end
    for (int w = 0; w < BTB_L2_WAYS; w++) begin
      l2_match[w] = l2_word[w].valid && (l2_word[w].tag == tag) && !l2_parity_error[w];
      l2_free[w]  = !l2_word[w].valid || l2_parity_error[w];
    end
  end

  // Lowest matching way of each level
  always_comb begin
    l1_first = l1_match & ~(l1_match - 1'b1);
    l2_first = l2_match & ~(l2_match - 1'b1);
    l1_way   = '0;
    for (int w = BTB_L1_WAYS - 1; w >= 0; w--) begin
      if (l1_match[w]) begin
        l1_way = BTB_L1_WAY_W'(w);
      end
    end
    l2_way = '0;
    for (int w = BTB_L2_WAYS - 1; w >= 0; w--) begin
      if (l2_match[w]) begin
        l2_way = BTB_L2_WAY_W'(w);
      end
    end
  end

  assign l1_hit = live && |l1_match;
  assign l2_any = |l2_match;
  assign l2_hit = live && !l1_hit && l2_any;

  // Selected words, as one-hot AND-OR to keep the select shallow
  always_comb begin
    l1_hit_word = '0;
    for (int w = 0; w < BTB_L1_WAYS; w++) begin
      l1_hit_word = l1_hit_word | (l1_word[w] & {BTB_WORD_W{l1_first[w]}});
    end
    l2_hit_word = '0;
    for (int w = 0; w < BTB_L2_WAYS; w++) begin
      l2_hit_word = l2_hit_word | (l2_word[w] & {BTB_WORD_W{l2_first[w]}});
    end
  end

  assign l1_entry = l1_hit ? btb_decode(l1_hit_word, region) : '0;
  assign l2_entry = l2_hit ? btb_decode(l2_hit_word, region) : '0;

  // Promotion victim: first free way, else the victim counter
  always_comb begin
    free_way = '0;
    for (int w = BTB_L1_WAYS - 1; w >= 0; w--) begin
      if (l1_free[w]) begin
        free_way = BTB_L1_WAY_W'(w);
      end
    end
    victim_way   = (|l1_free) ? free_way : victim_count;
    victim_valid = !(|l1_free);
    victim_word  = l1_word[victim_way];
  end

  // Allocation way for a miss
  always_comb begin
    alloc_free_way = '0;
    for (int w = BTB_L2_WAYS - 1; w >= 0; w--) begin
      if (l2_free[w]) begin
        alloc_free_way = BTB_L2_WAY_W'(w);
      end
    end
    alloc_way = (|l2_free) ? alloc_free_way : alloc_count;
  end

  // Bad and duplicate ways
  assign l1_kill = l1_parity_error | (l1_match & ~l1_first);
  assign l2_kill = l2_parity_error | (l1_hit ? l2_match : (l2_match & ~l2_first));

  assign promote_wanted = live && !(|l1_match) && l2_any;
  assign own_start = live && own_ok && (promote_wanted || (|l1_kill) || (|l2_kill));
  assign promote = own_start && promote_wanted;
  assign victim_step = promote && victim_valid;

  // Own write of this lookup
  always_comb begin
    own = '0;
    own.bank = bank;
    own.row1 = row1;
    own.row2 = btb_row2(tag, row1);
    own.victim_row2 = btb_row2(victim_word.tag, row1);
    own.l1_mask = l1_kill;
    own.l2_mask = l2_kill;
    own.block_word = l2_hit_word;
    own.victim_word = victim_word;
    own.l1_way = victim_way;
    own.l2_way = l2_way;
    if (promote) begin
      own.l1_fill = 1'b1;
      own.l1_mask[victim_way] = 1'b1;
      own.l2_mask[l2_way] = 1'b1;
      own.victim_here = victim_valid && (victim_word.tag[0] == tag[0]);
      own.victim_away = victim_valid && (victim_word.tag[0] != tag[0]);
    end
  end

  // Meta for the commit-time update
  always_comb begin
    meta = '0;
    if (live) begin
      if (|l1_match) begin
        meta.level = LEVEL_L1;
        meta.way   = BTB_WAY_W'(l1_way);
      end else if (promote) begin
        meta.level = LEVEL_L1;
        meta.way = BTB_WAY_W'(victim_way);
        meta.promoted = 1'b1;
      end else if (l2_any) begin
        meta.level = LEVEL_L2;
        meta.way   = l2_way;
      end else begin
        meta.level = LEVEL_MISS;
        meta.way   = alloc_way;
      end
    end
  end

  // First failing way, level 1 first
  always_comb begin
    l1_error_way = '0;
    for (int w = BTB_L1_WAYS - 1; w >= 0; w--) begin
      if (l1_parity_error[w]) begin
        l1_error_way = BTB_L1_WAY_W'(w);
      end
    end
    l2_error_way = '0;
    for (int w = BTB_L2_WAYS - 1; w >= 0; w--) begin
      if (l2_parity_error[w]) begin
        l2_error_way = BTB_L2_WAY_W'(w);
      end
    end
  end

  assign l1_error  = |l1_parity_error;
  assign err_valid = live && (l1_error || (|l2_parity_error));

  always_comb begin
    err = '0;
    err.array = ARRAY_BTB;
    err.corrected = 1'b1;
    if (l1_error) begin
      err.location = {1'b0, 2'b0, 1'b0, bank, row1, 1'b0, l1_error_way};
    end else begin
      err.location = {1'b1, 2'b0, bank, btb_row2(tag, row1), l2_error_way};
    end
  end

endmodule

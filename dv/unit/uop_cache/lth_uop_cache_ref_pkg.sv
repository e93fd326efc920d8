// Cycle-stepped reference model of the micro-op cache
package lth_uop_cache_ref_pkg;
  import lth_pkg::*;

  // Records are cleared with '{default: '0}, enum fields included, and the
  // tree bits index the nodes directly
  /* verilator lint_off ENUMVALUE */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam int unsigned BUILD_SLOTS = 4;
  localparam int unsigned TAG_WORD_BITS = 62;
  localparam int unsigned SLOT_BITS = 115;
  localparam int unsigned ROW_BITS = 928;
  localparam int unsigned ROW_PARITY_LSB = 920;
  localparam int unsigned NO_CUT = 64;

  // Rows written into the micro-op data array, one entry per write, filled by
  // the probe bound into lth_sram_1p
  int data_writes[$];
  logic [63:0] tag_writes[$];

  // Tag word as the document lays it out: start bits 47:12 and 5:1, privilege, mode, ASID
  function automatic logic [TAG_WORD_BITS-2:0] tag_word(logic [VA_W-1:0] va, lth_ctx_t ctx);
    logic [1:0] mode;
    mode = (ctx_mode(ctx) == SATP_SV39) ? 2'd1 : ((ctx_mode(ctx) == SATP_SV48) ? 2'd2 : 2'd0);
    return {va[47:12], va[5:1], ctx.priv, mode, ctx.asid};
  endfunction

  typedef struct {
    bit valid;
    logic [BLOCK_OFFSET_W-1:0] offset;
    bit rvc;
    logic [INST_W-1:0] raw;
    lth_decoded_t dec;
    lth_exc_e exc;
    lth_br_type_e br_type;
  } uc_slot_t;

  typedef struct {
    bit valid;
    logic [VA_W-1:0] start_va;
    lth_priv_e priv;
    lth_satp_mode_e mode;
    logic [ASID_W-1:0] asid;
    int covered_end;
    logic [1:0] start_high;
    logic [1:0] start_way;
    bit spill;
    logic [1:0] spill_way;
    bit tag_bad;
    logic [UC_WIDTH-1:0] data_bad;
    uc_slot_t slot[UC_WIDTH];
  } uc_line_t;

  typedef struct {
    bit valid;
    lth_fetch_req_t req;
    bit guess;
    lth_ctx_t ctx;
    int cut;
    // The entry goes on from the cut point instead of ending there
    bit cut_continue;
    int set;
    int way;
    uc_line_t snap;
    // A build write of the set reached the lookup after its tag read
    bit written;
  } uc_stage_t;

  typedef struct {
    bit busy;
    bit fresh;
    bit done;
    bit writable;
    bit bad;
    bit reject;
    lth_ftq_ptr_t ptr;
    logic [VA_W-1:0] start_va;
    lth_ctx_t ctx;
    int set;
    bit has_way;
    int way;
    bit start_seen;
    logic [1:0] start_way;
    bit spill_seen;
    logic [1:0] spill_way;
    int covered_end;
    int count;
    uc_slot_t slot[UC_WIDTH];
  } uc_build_t;

  // Everything the unit sees in one cycle, and the ready it gave
  typedef struct {
    lth_ctx_t ctx;
    bit squash_valid;
    lth_squash_t squash;
    bit squash_continue;
    bit clear;
    bit req_valid;
    lth_fetch_req_t req;
    bit guess;
    bit req_ready;
    logic [1:0] purge_valid;
    logic [IC_SET_W-1:0] purge_set[2];
    logic [IC_WAYS-1:0] purge_ways[2];
    bit line_valid;
    lth_fetch_line_t line;
    logic [DECODE_WIDTH-1:0] dec_valid;
    lth_uq_entry_t dec_entry[DECODE_WIDTH];
    bit uq_ready;
    lth_inject_t inject;
    bit inject_done;
    bit inject_rise;
    bit write_valid;
    int write_set;
    int write_way;
    bit tag_valid;
    logic [TAG_WORD_BITS-2:0] tag;
  } uc_in_t;

  // Registered outputs, expected one cycle after the event
  typedef struct {
    logic [1:0] touch_valid;
    logic [IC_SET_W-1:0] touch_set[2];
    logic [IC_WAY_W-1:0] touch_way[2];
    bit tag_err_valid;
    lth_err_report_t tag_err;
    bit data_err_valid;
    lth_err_report_t data_err;
    bit refetch_valid;
    lth_fetch_pos_t refetch_pos;
    bit fix_valid;
    lth_fetch_fix_t fix;
    bit fix_yield;
    bit info_valid;
    lth_block_info_t info;
  } uc_late_t;

  // Why a line ended, as far as a guess cares. The first two do not depend
  // on any prediction. A line that reaches the window end holds eight
  // instructions, because none is longer than 4 bytes.
  typedef enum int {
    END_EIGHT,
    END_JUMP,
    END_COND,
    END_INDIRECT,
    END_OTHER
  } uc_end_kind_e;

  // Events of one step, for the testbench's own bookkeeping and covers
  typedef struct {
    bit decided;
    bit hit;
    bit refused;
    bit data_error;
    bit tag_error;
    lth_ftq_ptr_t decided_ptr;
    int decided_set;
    logic [BLOCK_OFFSET_W-1:0] decided_begin;
    // Where the claim on the decided block's bytes ends: the point of a
    // squash that reached the lookup in u1 before this cycle
    int decided_end;
    bit build_started;
    bit build_duplicate;
    bit build_full;
    bit build_dropped_bad;
    bit build_completed;
    bit wrote;
    bit write_overwrote;
    bit write_victim;
    bit write_cleared;
    bit write_purged;
    int write_set;
    int write_way;
    bit out_taken;
    lth_ftq_ptr_t out_ptr;
    int purged_lines;
    bit purged_spill;
    bit inject_done;
    bit held_for_order;
    bit grown_refused;
    bit write_forwarded;
    // Guess lookup whose tag matched: the line's end kind, and whether it hit
    bit guess_matched;
    bit guess_hit;
    // The line has a conditional branch that ends in its first 4 bytes, so
    // a guess misses whatever its end
    bit guess_early;
    uc_end_kind_e guess_kind;
  } uc_event_t;

  typedef enum int {
    DROP_NONE,
    DROP_SQUASH,
    DROP_PURGE,
    DROP_OVERTAKEN,
    DROP_CLEAR
  } drop_cause_e;

  function automatic int inst_size(bit rvc);
    return rvc ? 2 : 4;
  endfunction

  // Control-transfer class of a decoded instruction, with x1 and x5 as link registers
  function automatic lth_br_type_e classify(lth_decoded_t dec);
    bit rd_link;
    bit rs1_link;
    rd_link  = dec.rd_valid && ((dec.rd == 5'd1) || (dec.rd == 5'd5));
    rs1_link = dec.rs1_valid && ((dec.rs1 == 5'd1) || (dec.rs1 == 5'd5));
    case (dec.op)
      OP_JAL: return rd_link ? BR_CALL : BR_JAL;
      OP_JALR: begin
        if (rd_link) return BR_CALL_IND;
        if (!dec.rd_valid && rs1_link) return BR_RET;
        return BR_JALR;
      end
      OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU: return BR_COND;
      default: return BR_NONE;
    endcase
  endfunction

  function automatic logic [VA_W-1:0] jump_target(logic [VA_W-1:0] start, uc_slot_t s);
    return start + VA_W'(s.offset) + VA_W'(signed'(s.dec.imm));
  endfunction

  class uc_model;
    uc_line_t line[UC_SETS][UC_WAYS];
    logic [6:0] plru[UC_SETS];
    uc_build_t build[BUILD_SLOTS];
    uc_stage_t u1;
    uc_stage_t u2;
    bit out_valid;
    int out_count;
    lth_uq_entry_t out_lane[UC_WIDTH];
    lth_ftq_ptr_t out_ptr;
    logic [VA_W-1:0] out_start;
    // Skid entry behind the output register
    bit skid_valid;
    int skid_count;
    lth_uq_entry_t skid_lane[UC_WIDTH];
    lth_ftq_ptr_t skid_ptr;
    logic [VA_W-1:0] skid_start;
    // Block the queue took in the last cycle, as its lanes were written
    bit sent_valid;
    int sent_count;
    lth_uq_entry_t sent_lane[UC_WIDTH];
    lth_ftq_ptr_t sent_ptr;
    logic [VA_W-1:0] sent_start;
    // Correction of a point inside a kept instruction, on uc_ftq_fix in this
    // cycle, and the one found in this cycle for the next
    bit cut_fix_valid;
    lth_fetch_fix_t cut_fix;
    bit cut_fix_next_valid;
    lth_fetch_fix_t cut_fix_next;
    uc_late_t late;
    uc_event_t ev;
    bit take_valid;
    lth_ftq_ptr_t take_ptr;
    string problems[$];
    drop_cause_e drop_cause[BUILD_SLOTS];
    bit valid_at_start[UC_SETS][UC_WAYS];
    bit inject_taken;
    bit inject_owed;

    function new();
      for (int s = 0; s < UC_SETS; s++) begin
        for (int w = 0; w < UC_WAYS; w++) begin
          line[s][w] = '{default: '0};
        end
      end
      reset();
    endfunction

    // Valid bits, slots, pipeline and replacement; tags and data keep their contents
    function void reset();
      for (int s = 0; s < UC_SETS; s++) begin
        plru[s] = '0;
        for (int w = 0; w < UC_WAYS; w++) line[s][w].valid = 1'b0;
      end
      for (int b = 0; b < BUILD_SLOTS; b++) build[b] = '{default: '0};
      u1 = '{default: '0};
      u2 = '{default: '0};
      out_valid = 1'b0;
      out_count = 0;
      skid_valid = 1'b0;
      skid_count = 0;
      sent_valid = 1'b0;
      cut_fix_valid = 1'b0;
      cut_fix_next_valid = 1'b0;
      late = '{default: '0};
      take_valid = 1'b0;
      inject_taken = 1'b0;
      inject_owed = 1'b0;
    endfunction

    function void problem(string text);
      problems.push_back(text);
    endfunction

    // Tag identity
    function bit same_tag(uc_line_t l, logic [VA_W-1:0] va, lth_ctx_t ctx);
      return (l.start_va == va) && (l.priv == ctx.priv) && (l.mode == ctx_mode(ctx)) &&
          (l.asid == ctx.asid);
    endfunction

    function bit same_context(lth_ctx_t a, lth_ctx_t b);
      return (a.priv == b.priv) && (ctx_mode(a) == ctx_mode(b)) && (a.asid == b.asid);
    endfunction

    // Pseudo-LRU
    function void touch(int set, int way);
      logic [2:0] w;
      w = 3'(way);
      plru[set][0] = !w[2];
      plru[set][1+w[2]] = !w[1];
      plru[set][3+w[2:1]] = !w[0];
    endfunction

    function int victim(int set);
      int half;
      int pair;
      half = plru[set][0];
      pair = half * 2 + plru[set][1+half];
      return pair * 2 + plru[set][3+pair];
    endfunction

    // Lookup leaving u1: every valid way with a bad tag is invalidated and the lowest reported
    function bit tag_check(int set);
      bit found = 1'b0;
      for (int w = 0; w < UC_WAYS; w++) begin
        if (line[set][w].valid && line[set][w].tag_bad) begin
          if (!found) begin
            late.tag_err_valid = 1'b1;
            late.tag_err = '{array: ARRAY_UC_TAG, location: ERR_LOCATION_W'(set * 8 + w),
                             corrected: 1'b1};
          end
          found = 1'b1;
          line[set][w].valid = 1'b0;
        end
      end
      if (found) ev.tag_error = 1'b1;
      return found;
    endfunction

    function bit early_branch(uc_line_t l);
      for (int k = 0; k < UC_WIDTH; k++) begin
        if (l.slot[k].valid && (l.slot[k].br_type == BR_COND) &&
            ((int'(l.slot[k].offset) + inst_size(l.slot[k].rvc)) <= 4)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function uc_end_kind_e end_kind(uc_line_t l);
      int count;
      lth_br_type_e last;
      count = 0;
      for (int k = 0; k < UC_WIDTH; k++) if (l.slot[k].valid) count = k + 1;
      last = (count == 0) ? BR_NONE : l.slot[count-1].br_type;
      if (count == UC_WIDTH) return END_EIGHT;
      if (l.covered_end >= BLOCK_WINDOW_BYTES) problem("model: a line reaches the window end with fewer than eight micro-ops");
      if ((last == BR_JAL) || (last == BR_CALL)) return END_JUMP;
      if (last == BR_COND) return END_COND;
      if (last != BR_NONE) return END_INDIRECT;
      return END_OTHER;
    endfunction

    function int block_end(uc_stage_t st);
      return st.guess ? st.snap.covered_end : int'(st.req.pred.end_offset);
    endfunction

    // Lines that u2 gives up are invalid for lookups decided from the next cycle
    int drop_set[$];
    int drop_way[$];

    function void drop_later(int set, int way);
      drop_set.push_back(set);
      drop_way.push_back(way);
    endfunction

    // A squash that ends the entry inside a 32-bit instruction of the block
    // ends the entry after that instruction, not taken
    function bit inside_kept(lth_uq_entry_t lanes[UC_WIDTH], int count, int point);
      for (int k = 0; k < count; k++) begin
        if (!lanes[k].rvc && (int'(lanes[k].pos.offset) + 2 == point)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void note_cut_fix(lth_ftq_ptr_t ptr, logic [VA_W-1:0] start, int point);
      if (cut_fix_next_valid) return;
      cut_fix_next_valid = 1'b1;
      cut_fix_next = '{ptr: ptr, old_end_offset: BLOCK_OFFSET_W'(point),
                       pred: '{end_offset: BLOCK_OFFSET_W'(point + 2), taken: 1'b0, br_type: BR_NONE,
                               next_va: start + VA_W'(point + 2)},
                       extend: 1'b0};
    endfunction

    // No prediction can move the end of a whole line of eight micro-ops or of
    // one that ends at a direct jump, which guesses may take
    function bit fixed_end(uc_stage_t st);
      return (end_kind(st.snap) inside {END_EIGHT, END_JUMP}) && !early_branch(st.snap) &&
          (block_end(st) == st.snap.covered_end);
    endfunction

    // The fixed end recovery holds overrides to, for the block in u2 that no
    // squash has cut below its end
    function bit fixed_record(output lth_ftq_ptr_t ptr, output int end_at);
      ptr = u2.req.ptr;
      end_at = block_end(u2);
      return u2.valid && fixed_end(u2) && (u2.snap.data_bad == '0) && (u2.cut >= block_end(u2));
    endfunction

    // Block leaving u2: parity, the cut-instruction rule, then the output register
    function void leave_u2(bit squashed_whole);
      int e;
      int count;
      int last;
      bit refuse;
      uc_slot_t l;
      logic [VA_W-1:0] start;
      lth_block_pred_t corrected;
      bit fix;
      bit continues;

      if (u2.snap.data_bad != '0) begin
        drop_later(u2.set, u2.way);
        late.data_err_valid = 1'b1;
        late.data_err = '{array: ARRAY_UC_DATA, location: ERR_LOCATION_W'(u2.set * 8 + u2.way),
                          corrected: 1'b1};
        ev.data_error = 1'b1;
        if (!squashed_whole) begin
          late.refetch_valid = 1'b1;
          late.refetch_pos = '{ptr: u2.req.ptr, offset: '0};
        end
        u2.valid = 1'b0;
        return;
      end
      if (squashed_whole) begin
        u2.valid = 1'b0;
        return;
      end

      e = block_end(u2);
      // A block with a fixed end that a squash lets go on from its end is
      // sent through the decode path, and its line stays
      if ((u2.cut != NO_CUT) && u2.cut_continue && (u2.cut >= e) && fixed_end(u2)) begin
        late.refetch_valid = 1'b1;
        late.refetch_pos = '{ptr: u2.req.ptr, offset: '0};
        ev.refused = 1'b1;
        ev.grown_refused = 1'b1;
        u2.valid = 1'b0;
        return;
      end
      // A continuing point keeps no end mark in the block, wherever it lies
      continues = (u2.cut != NO_CUT) && u2.cut_continue;
      // A point at or past the block end cuts nothing
      if (u2.cut >= e) u2.cut = NO_CUT;
      count = 0;
      for (int k = 0; k < UC_WIDTH; k++) begin
        if (u2.snap.slot[k].valid && (int'(u2.snap.slot[k].offset) < e)) count = k + 1;
      end
      // A block that a squash cut skips the end check
      refuse = (count == 0);
      if (count != 0) begin
        l = u2.snap.slot[count-1];
        refuse = (u2.cut == NO_CUT) && ((int'(l.offset) + inst_size(l.rvc)) > e);
      end
      if (refuse) begin
        drop_later(u2.set, u2.way);
        late.refetch_valid = 1'b1;
        late.refetch_pos = '{ptr: u2.req.ptr, offset: '0};
        ev.refused = 1'b1;
        u2.valid = 1'b0;
        return;
      end

      // Output register
      out_valid = 1'b1;
      out_ptr = u2.req.ptr;
      out_start = u2.req.start_va;
      out_count = 0;
      for (int k = 0; k < count; k++) begin
        if ((u2.cut != NO_CUT) && (int'(u2.snap.slot[k].offset) >= u2.cut)) break;
        out_lane[out_count] = '{
            pos: '{ptr: u2.req.ptr, offset: u2.snap.slot[k].offset},
            rvc: u2.snap.slot[k].rvc,
            raw: u2.snap.slot[k].raw,
            end_of_block: (k == count - 1),
            dec: u2.snap.slot[k].dec,
            exc: u2.snap.slot[k].exc,
            exc_second_half: 1'b0
        };
        out_count++;
      end

      // The last kept lane of a block cut by a squash that ends the entry
      if ((u2.cut != NO_CUT) && !continues && (out_count != 0)) begin
        out_lane[out_count-1].end_of_block = 1'b1;
      end
      if (continues) begin
        for (int k = 0; k < out_count; k++) out_lane[k].end_of_block = 1'b0;
      end
      if ((u2.cut != NO_CUT) && !continues && inside_kept(out_lane, out_count, u2.cut)) begin
        note_cut_fix(u2.req.ptr, u2.req.start_va, u2.cut);
      end

      // Block check and facts, only for a block that no squash has cut
      if (u2.cut == NO_CUT) begin
        start = u2.req.start_va;
        corrected = '{end_offset: BLOCK_OFFSET_W'(e), taken: 1'b0, br_type: l.br_type,
                      next_va: start + VA_W'(e)};
        if ((l.br_type == BR_JAL) || (l.br_type == BR_CALL)) begin
          corrected.taken = 1'b1;
          corrected.next_va = jump_target(start, l);
        end else if (u2.req.pred.taken && (int'(u2.req.pred.end_offset) == e) &&
                     ((l.br_type == BR_COND) || (l.br_type == BR_JALR) ||
                      (l.br_type == BR_CALL_IND) || (l.br_type == BR_RET))) begin
          corrected.taken = 1'b1;
          corrected.next_va = u2.req.pred.next_va;
        end
        fix = (e != int'(u2.req.pred.end_offset)) || (corrected.taken != u2.req.pred.taken) ||
            (((l.br_type == BR_JAL) || (l.br_type == BR_CALL)) &&
             (corrected.next_va != u2.req.pred.next_va));
        if (fix) begin
          late.fix_valid = 1'b1;
          late.fix = '{ptr: u2.req.ptr, old_end_offset: u2.req.pred.end_offset, pred: corrected,
                       extend: 1'b0};
          // A guess knows no direction for a branch or indirect jump at its end
          late.fix_yield = u2.guess && (l.br_type != BR_NONE) && (l.br_type != BR_JAL) &&
              (l.br_type != BR_CALL);
        end
        late.info_valid = 1'b1;
        late.info = '{default: '0};
        late.info.ptr = u2.req.ptr;
        late.info.end_offset = BLOCK_OFFSET_W'(e);
        for (int k = 0; k < count; k++) begin
          if (u2.snap.slot[k].br_type == BR_COND) begin
            late.info.cond_mask[u2.snap.slot[k].offset/2] = 1'b1;
          end
        end
        late.info.last_br_type = l.br_type;
        late.info.last_br_offset = l.offset;
        if ((l.br_type == BR_COND) || (l.br_type == BR_JAL) || (l.br_type == BR_CALL)) begin
          late.info.last_br_target = jump_target(start, l);
        end
      end
      u2.valid = 1'b0;
    endfunction

    // Squash point against a lookup's first position
    function bit whole_squash(lth_squash_t sq, lth_fetch_req_t req);
      lth_fetch_pos_t first;
      first = '{ptr: req.ptr, offset: req.begin_offset};
      return pos_squashed(first, sq.pos);
    endfunction

    function void start_build(uc_stage_t st, int matched_way);
      int free;
      for (int b = 0; b < BUILD_SLOTS; b++) begin
        if (build[b].busy && (build[b].start_va == st.req.start_va) &&
            same_context(build[b].ctx, st.ctx)) begin
          ev.build_duplicate = 1'b1;
          return;
        end
      end
      free = -1;
      for (int b = BUILD_SLOTS - 1; b >= 0; b--) begin
        if (!build[b].busy) free = b;
      end
      if (free < 0) begin
        ev.build_full = 1'b1;
        return;
      end
      build[free] = '{default: '0};
      build[free].busy = 1'b1;
      build[free].fresh = 1'b1;
      build[free].ptr = st.req.ptr;
      build[free].start_va = st.req.start_va;
      build[free].ctx = st.ctx;
      build[free].set = st.set;
      build[free].has_way = (matched_way >= 0);
      build[free].way = matched_way;
      ev.build_started = 1'b1;
    endfunction

    function bit spills(logic [VA_W-1:0] start, int covered_end);
      return (int'(start[5:0]) + covered_end) > LINE_BYTES;
    endfunction

    function void collect(uc_in_t in);
      logic [VA_W-LINE_OFFSET_W-1:0] start_line;
      for (int b = 0; b < BUILD_SLOTS; b++) begin
        if (!build[b].busy || build[b].fresh || build[b].done) continue;
        start_line = build[b].start_va[VA_W-1:LINE_OFFSET_W];
        if (in.line_valid && (in.line.ptr == build[b].ptr)) begin
          if (in.line.line_va == start_line) begin
            build[b].start_seen = 1'b1;
            build[b].start_way = in.line.way;
          end else if (in.line.line_va == start_line + 1'b1) begin
            build[b].spill_seen = 1'b1;
            build[b].spill_way = in.line.way;
          end
          if ((in.line.exc != EXC_NONE) || (in.line.poison != '0) || !in.line.installed) begin
            build[b].bad = 1'b1;
          end
        end
        for (int k = 0; k < DECODE_WIDTH; k++) begin
          if (!in.dec_valid[k] || (in.dec_entry[k].pos.ptr != build[b].ptr) || build[b].done) begin
            continue;
          end
          if (build[b].count >= UC_WIDTH) begin
            problem("model: more than eight micro-ops collected for one block");
            continue;
          end
          build[b].slot[build[b].count] = '{
              valid: 1'b1,
              offset: in.dec_entry[k].pos.offset,
              rvc: in.dec_entry[k].rvc,
              raw: in.dec_entry[k].raw,
              dec: in.dec_entry[k].dec,
              exc: in.dec_entry[k].exc,
              br_type: classify(in.dec_entry[k].dec)
          };
          build[b].count++;
          if ((in.dec_entry[k].exc == EXC_PAGE_FAULT) || (in.dec_entry[k].exc == EXC_ACCESS_FAULT)) begin
            build[b].bad = 1'b1;
          end
          if (in.dec_entry[k].end_of_block) begin
            build[b].done = 1'b1;
            build[b].covered_end = int'(in.dec_entry[k].pos.offset) + inst_size(in.dec_entry[k].rvc);
            ev.build_completed = 1'b1;
            if (build[b].bad || !build[b].start_seen ||
                (spills(build[b].start_va, build[b].covered_end) && !build[b].spill_seen)) begin
              build[b].reject = 1'b1;
              ev.build_dropped_bad = 1'b1;
            end
          end
        end
      end
    endfunction

    function bit slot_uses(uc_build_t b, logic [IC_SET_W-1:0] set, logic [IC_WAY_W-1:0] way);
      logic [IC_SET_W-1:0] start_set;
      start_set = b.start_va[13:6];
      return (b.start_seen && (start_set == set) && (b.start_way == way)) ||
          (b.spill_seen && (IC_SET_W'(start_set + 1'b1) == set) && (b.spill_way == way));
    endfunction

    function bit purged_by(uc_in_t in, uc_build_t b);
      for (int p = 0; p < 2; p++) begin
        for (int w = 0; w < IC_WAYS; w++) begin
          if (in.purge_valid[p] && in.purge_ways[p][w] && slot_uses(b, in.purge_set[p], IC_WAY_W'(w))) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void purge(logic [IC_SET_W-1:0] set, logic [IC_WAY_W-1:0] way);
      logic [IC_SET_W-1:0] below;
      int s;
      s = int'(set[5:0]);
      for (int w = 0; w < UC_WAYS; w++) begin
        if (line[s][w].valid && (line[s][w].start_high == set[7:6]) &&
            (line[s][w].start_way == way)) begin
          line[s][w].valid = 1'b0;
          ev.purged_lines++;
        end
      end
      below = set - 1'b1;
      s = int'(below[5:0]);
      for (int w = 0; w < UC_WAYS; w++) begin
        if (line[s][w].valid && line[s][w].spill && (line[s][w].spill_way == way) &&
            (line[s][w].start_high == below[7:6])) begin
          line[s][w].valid = 1'b0;
          ev.purged_lines++;
          ev.purged_spill = 1'b1;
        end
      end
    endfunction

    // Squash on a held block: the lanes from the point leave, a point that
    // ends the entry marks the last lane it keeps, and one that continues the
    // entry leaves no mark on its lanes. Returns the lanes kept.
    function int squash_held(ref lth_uq_entry_t lane[UC_WIDTH], input int count, input lth_ftq_ptr_t ptr,
                             input lth_squash_t sp, input bit squash_continue);
      int kept = 0;
      for (int k = 0; k < count; k++) begin
        if (!pos_squashed(lane[k].pos, sp.pos)) kept = k + 1;
      end
      if ((sp.pos.ptr == ptr) && (kept != 0) && !squash_continue &&
          ((kept < count) ||
           ((int'(lane[kept-1].pos.offset) + inst_size(lane[kept-1].rvc)) == int'(sp.pos.offset)))) begin
        lane[kept-1].end_of_block = 1'b1;
      end
      if ((sp.pos.ptr == ptr) && squash_continue) begin
        for (int k = 0; k < kept; k++) lane[k].end_of_block = 1'b0;
      end
      return kept;
    endfunction

    // One clock cycle. Returns with take_valid and take_ptr set for this cycle and late set
    // for the next.
    function void step(uc_in_t in);
      int u1_cut_before;
      bit sq;
      lth_squash_t sp;
      bit out_free;
      bit skid_free;
      bit u2_free;
      bit hit;
      int write_slot;

      late = '{default: '0};
      ev = '{default: '0};
      for (int st = 0; st < UC_SETS; st++) begin
        for (int w = 0; w < UC_WAYS; w++) valid_at_start[st][w] = line[st][w].valid;
      end
      take_valid = 1'b0;
      sq = in.squash_valid;
      sp = in.squash;
      u1_cut_before = u1.cut;
      cut_fix_valid = cut_fix_next_valid;
      cut_fix = cut_fix_next;
      cut_fix_next_valid = 1'b0;

      // Points inside a kept instruction, oldest block first
      if (sq && !in.squash_continue && sent_valid && (sp.pos.ptr == sent_ptr) &&
          inside_kept(sent_lane, sent_count, int'(sp.pos.offset))) begin
        note_cut_fix(sent_ptr, sent_start, int'(sp.pos.offset));
      end
      if (sq && !in.squash_continue && out_valid && (sp.pos.ptr == out_ptr) &&
          inside_kept(out_lane, out_count, int'(sp.pos.offset))) begin
        note_cut_fix(out_ptr, out_start, int'(sp.pos.offset));
      end
      if (sq && !in.squash_continue && skid_valid && (sp.pos.ptr == skid_ptr) &&
          inside_kept(skid_lane, skid_count, int'(sp.pos.offset))) begin
        note_cut_fix(skid_ptr, skid_start, int'(sp.pos.offset));
      end
      sent_valid = 1'b0;

      // u2 moves on whenever the skid entry was empty at the start of the cycle
      skid_free = !skid_valid;

      // Squash on the output register
      out_free = !out_valid || in.uq_ready;
      if (out_valid && in.uq_ready) begin
        ev.out_taken = 1'b1;
        ev.out_ptr = out_ptr;
      end
      if (out_valid && sq) begin
        out_count = squash_held(out_lane, out_count, out_ptr, sp, in.squash_continue);
        if (out_count == 0) out_free = 1'b1;
      end
      if (skid_valid && sq) begin
        skid_count = squash_held(skid_lane, skid_count, skid_ptr, sp, in.squash_continue);
        if (skid_count == 0) skid_valid = 1'b0;
      end
      if (out_valid && in.uq_ready && (out_count != 0)) begin
        sent_valid = 1'b1;
        sent_count = out_count;
        sent_lane = out_lane;
        sent_ptr = out_ptr;
        sent_start = out_start;
      end
      if (out_free) out_valid = 1'b0;
      // The skid entry follows into an emptied output register
      if (out_free && skid_valid) begin
        out_valid = 1'b1;
        out_count = skid_count;
        out_lane = skid_lane;
        out_ptr = skid_ptr;
        out_start = skid_start;
        skid_valid = 1'b0;
      end

      // Squash on u2 and u1
      if (u2.valid && sq) begin
        if (whole_squash(sp, u2.req)) begin
          leave_u2(1'b1);
        end else if ((sp.pos.ptr == u2.req.ptr) && (int'(sp.pos.offset) <= u2.cut)) begin
          u2.cut = int'(sp.pos.offset);
          u2.cut_continue = in.squash_continue;
        end
      end
      if (u1.valid && sq) begin
        if (whole_squash(sp, u1.req)) begin
          void'(tag_check(u1.set));
          u1.valid = 1'b0;
        end else if ((sp.pos.ptr == u1.req.ptr) && (int'(sp.pos.offset) <= u1.cut)) begin
          u1.cut = int'(sp.pos.offset);
          u1.cut_continue = in.squash_continue;
        end
      end

      // u2 to the output register, or to the skid entry behind a held block
      if (u2.valid && skid_free) begin
        bit head_busy;
        int head_count;
        lth_uq_entry_t head_lane[UC_WIDTH];
        lth_ftq_ptr_t head_ptr;
        logic [VA_W-1:0] head_start;
        head_busy = out_valid;
        head_count = out_count;
        head_lane = out_lane;
        head_ptr = out_ptr;
        head_start = out_start;
        out_valid = 1'b0;
        leave_u2(1'b0);
        if (head_busy) begin
          if (out_valid) begin
            skid_valid = 1'b1;
            skid_count = out_count;
            skid_lane = out_lane;
            skid_ptr = out_ptr;
            skid_start = out_start;
          end
          out_valid = 1'b1;
          out_count = head_count;
          out_lane = head_lane;
          out_ptr = head_ptr;
          out_start = head_start;
        end
      end
      u2_free = !u2.valid;
      if (u2.valid && !skid_free) ev.held_for_order = 1'b1;

      // Decision
      hit = 1'b0;
      if (u1.valid && u2_free) begin
        bit eligible;
        bit tag_fail;
        int match;
        int match_count;
        eligible = (u1.req.begin_offset == '0) && (u1.req.addr_exc == EXC_NONE) && !u1.req.start_va[0];
        tag_fail = tag_check(u1.set);
        match = -1;
        match_count = 0;
        for (int w = 0; w < UC_WAYS; w++) begin
          if (line[u1.set][w].valid && same_tag(line[u1.set][w], u1.req.start_va, u1.ctx)) begin
            match = w;
            match_count++;
          end
        end
        if (match_count > 1) problem($sformatf("model: set %0d holds %0d copies of one tag", u1.set, match_count));
        ev.decided = 1'b1;
        ev.decided_ptr = u1.req.ptr;
        ev.decided_set = u1.set;
        ev.decided_begin = u1.req.begin_offset;
        ev.decided_end = (u1_cut_before == NO_CUT) ? 63 : u1_cut_before;
        if (eligible && !tag_fail && (match >= 0) && u1.guess) begin
          ev.guess_matched = 1'b1;
          ev.guess_kind = end_kind(line[u1.set][match]);
          ev.guess_early = early_branch(line[u1.set][match]);
          ev.guess_hit = (ev.guess_kind inside {END_EIGHT, END_JUMP}) && !ev.guess_early;
        end
        if (eligible && !tag_fail && (match >= 0) &&
            (u1.guess ? ev.guess_hit : (int'(u1.req.pred.end_offset) <= line[u1.set][match].covered_end))) begin
          hit = 1'b1;
          ev.hit = 1'b1;
          take_valid = 1'b1;
          take_ptr = u1.req.ptr;
          touch(u1.set, match);
          late.touch_valid[0] = 1'b1;
          late.touch_set[0] = {line[u1.set][match].start_high, 6'(u1.set)};
          late.touch_way[0] = line[u1.set][match].start_way;
          if (line[u1.set][match].spill) begin
            late.touch_valid[1] = 1'b1;
            late.touch_set[1] = late.touch_set[0] + 1'b1;
            late.touch_way[1] = line[u1.set][match].spill_way;
          end
          u2 = u1;
          u2.way = match;
          u2.snap = line[u1.set][match];
        end else if (eligible && !in.clear && !(sq && (ftq_younger(u1.req.ptr, sp.pos.ptr) ||
                                                       (u1.req.ptr == sp.pos.ptr)))) begin
          // A good matching way is recorded even when another way's tag error made the
          // miss, or the build would leave a second copy of the tag
          start_build(u1, match);
        end
        u1.valid = 1'b0;
      end

      while (drop_set.size() != 0) begin
        line[drop_set.pop_front()][drop_way.pop_front()].valid = 1'b0;
      end

      // Accept
      if (in.req_valid && in.req_ready) begin
        if (u1.valid) problem("lookup accepted while u1 still holds one");
        u1 = '{default: '0};
        u1.valid = 1'b1;
        u1.req = in.req;
        u1.guess = in.guess;
        u1.ctx = in.ctx;
        u1.cut = NO_CUT;
        u1.set = int'(in.req.start_va[11:6]);
      end

      // The first build write after the arm rises takes the flip, and done
      // follows in the next cycle
      if (in.inject_done != inject_owed) begin
        problem(inject_owed ? "no uc_ras_inject_done in the cycle after the write that took the flip" :
                              "uc_ras_inject_done without a flip written in the cycle before");
      end
      inject_owed = 1'b0;
      if (!in.inject.arm || in.inject_rise) inject_taken = 1'b0;

      // Collection, then the build write the unit made this cycle
      collect(in);
      for (int b = 0; b < BUILD_SLOTS; b++) drop_cause[b] = DROP_NONE;
      write_slot = -1;
      if (in.write_valid != in.tag_valid) problem("tag and data arrays not written in the same cycle");
      if (in.write_valid) begin
        for (int b = BUILD_SLOTS - 1; b >= 0; b--) begin
          if (build[b].busy && build[b].done && build[b].writable && !build[b].reject &&
              (build[b].set == in.write_set) && (tag_word(build[b].start_va, build[b].ctx) == in.tag)) begin
            write_slot = b;
          end
        end
        if (write_slot < 0) begin
          problem($sformatf("build write to set %0d way %0d with no completed build of that set", in.write_set,
                            in.write_way));
        end
      end
      if (write_slot >= 0) begin
        uc_build_t b;
        int want;
        bit flip;
        bit valid_before[UC_WAYS];
        b = build[write_slot];
        for (int w = 0; w < UC_WAYS; w++) valid_before[w] = valid_at_start[b.set][w];
        want = write_way(b, valid_before, plru[b.set]);
        if (want != in.write_way) begin
          problem($sformatf("build of %h written to set %0d way %0d, model way %0d", b.start_va, b.set,
                            in.write_way, want));
        end
        // The lookup keeps one write of its set beside its tag word
        if (u1.valid && (u1.set == b.set)) begin
          if (u1.written) problem($sformatf("second build write to set %0d while a lookup of it is in u1", b.set));
          u1.written = 1'b1;
          ev.write_forwarded = 1'b1;
        end
        flip = in.inject.arm && !in.inject_rise && !inject_taken &&
            (in.inject.array inside {ARRAY_UC_TAG, ARRAY_UC_DATA});
        ev.wrote = 1'b1;
        ev.write_set = b.set;
        ev.write_way = in.write_way;
        ev.write_overwrote = b.has_way;
        ev.write_victim = !b.has_way && (valid_before == '{default: 1'b1});
        ev.write_purged = purged_by(in, b);
        ev.write_cleared = in.clear;
        write(write_slot, in.write_way, in.inject, flip, ev.write_purged || ev.write_cleared);
        if (flip) begin
          inject_taken = 1'b1;
          inject_owed  = 1'b1;
        end
      end

      // Squash, purge and clear on the build slots and the lines
      if (sq) begin
        for (int b = 0; b < BUILD_SLOTS; b++) begin
          bit behind;
          if (!build[b].busy) continue;
          // A point at offset 0 removes the whole entry, and its index is used again
          behind = (sp.pos.offset == '0);
          for (int k = 0; k < build[b].count; k++) begin
            if (int'(build[b].slot[k].offset) >= int'(sp.pos.offset)) behind = 1'b1;
          end
          // A point in the entry past every collected micro-op leaves the rest of the block coming
          if (ftq_younger(build[b].ptr, sp.pos.ptr) || ((build[b].ptr == sp.pos.ptr) && behind)) begin
            build[b].busy = 1'b0;
            drop_cause[b] = DROP_SQUASH;
          end
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (!in.purge_valid[p]) continue;
        for (int w = 0; w < IC_WAYS; w++) begin
          if (!in.purge_ways[p][w]) continue;
          purge(in.purge_set[p], IC_WAY_W'(w));
          for (int b = 0; b < BUILD_SLOTS; b++) begin
            if (build[b].busy && slot_uses(build[b], in.purge_set[p], IC_WAY_W'(w))) begin
              build[b].busy = 1'b0;
              drop_cause[b] = DROP_PURGE;
            end
          end
        end
      end

      // A block that a younger write to the queue has overtaken can no longer complete
      for (int b = 0; b < BUILD_SLOTS; b++) begin
        bit overtaken;
        if (!build[b].busy || build[b].done || build[b].fresh) continue;
        overtaken = ev.out_taken && ftq_younger(ev.out_ptr, build[b].ptr);
        for (int k = 0; k < DECODE_WIDTH; k++) begin
          if (in.dec_valid[k] && ftq_younger(in.dec_entry[k].pos.ptr, build[b].ptr)) overtaken = 1'b1;
        end
        if (overtaken) begin
          build[b].busy = 1'b0;
          drop_cause[b] = DROP_OVERTAKEN;
        end
      end

      if (in.clear) begin
        for (int s = 0; s < UC_SETS; s++) begin
          for (int w = 0; w < UC_WAYS; w++) line[s][w].valid = 1'b0;
        end
        for (int b = 0; b < BUILD_SLOTS; b++) begin
          if (build[b].busy) drop_cause[b] = DROP_CLEAR;
          build[b].busy = 1'b0;
        end
      end

      // Slots started or completed this cycle take part from the next one. A
      // completed slot that fails the build filters is freed the cycle after.
      for (int b = 0; b < BUILD_SLOTS; b++) begin
        if (build[b].writable && build[b].reject) build[b].busy = 1'b0;
        build[b].fresh = 1'b0;
        if (build[b].busy && build[b].done) build[b].writable = 1'b1;
      end
    endfunction

    // Way the write of a completed slot must use, given the set as it stood before the write cycle
    function int write_way(uc_build_t b, bit valid_before[UC_WAYS], logic [6:0] plru_before);
      logic [6:0] saved;
      int way;
      if (b.has_way) return b.way;
      for (int w = UC_WAYS - 1; w >= 0; w--) begin
        if (!valid_before[w]) way = w;
      end
      for (int w = 0; w < UC_WAYS; w++) begin
        if (!valid_before[w]) return way;
      end
      saved = plru[b.set];
      plru[b.set] = plru_before;
      way = victim(b.set);
      plru[b.set] = saved;
      return way;
    endfunction

    // Build write of slot b into way, with the injection that was armed in its cycle
    function void write(int b, int way, lth_inject_t inject, bit inject_taken, bit leave_invalid);
      uc_build_t s;
      s = build[b];
      line[s.set][way] = '{default: '0};
      line[s.set][way].valid = !leave_invalid;
      line[s.set][way].start_va = s.start_va;
      line[s.set][way].priv = s.ctx.priv;
      line[s.set][way].mode = ctx_mode(s.ctx);
      line[s.set][way].asid = s.ctx.asid;
      line[s.set][way].covered_end = s.covered_end;
      line[s.set][way].start_high = s.start_va[13:12];
      line[s.set][way].start_way = s.start_way;
      line[s.set][way].spill = spills(s.start_va, s.covered_end);
      line[s.set][way].spill_way = line[s.set][way].spill ? s.spill_way : '0;
      for (int k = 0; k < s.count; k++) line[s.set][way].slot[k] = s.slot[k];
      touch(s.set, way);
      build[b].busy = 1'b0;
      if (inject_taken) begin
        if ((inject.array == ARRAY_UC_TAG) && (int'(inject.bit_index) < TAG_WORD_BITS)) begin
          line[s.set][way].tag_bad = 1'b1;
        end
        if ((inject.array == ARRAY_UC_DATA) && (int'(inject.bit_index) < ROW_BITS)) begin
          int k;
          k = (int'(inject.bit_index) >= ROW_PARITY_LSB) ? int'(inject.bit_index) - ROW_PARITY_LSB :
              int'(inject.bit_index) / SLOT_BITS;
          line[s.set][way].data_bad[k] = 1'b1;
        end
      end
    endfunction

    // Cycle in which some completed slot would be written if nothing blocks it
    function bit write_pending();
      for (int b = 0; b < BUILD_SLOTS; b++) begin
        if (build[b].busy && build[b].done && build[b].writable && !build[b].reject) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int busy_slots();
      int n = 0;
      for (int b = 0; b < BUILD_SLOTS; b++) n += build[b].busy;
      return n;
    endfunction

    function bit set_in_flight(int set);
      return (u1.valid && (u1.set == set)) || (u2.valid && (u2.set == set));
    endfunction

  endclass

endpackage

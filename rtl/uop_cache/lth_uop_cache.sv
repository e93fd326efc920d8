// Micro-op cache: 64 sets by 8 ways, one fetch block of up to 8 micro-ops a
// line, tagged by start address and fetch context
//
// A lookup reads all 8 tag register files in u0, compares them in u1 and
// reads the hitting way's data row, and in u2 checks parity, masks the line
// to the block end and loads the queue-facing output register. Misses start
// builds, which collect the decoder's micro-ops and write one line a cycle
// when no lookup needs the data array. Valid bits, covered ends, purge keys
// and the pseudo-LRU trees are flops, so a purge by I-cache (set, way)
// clears exactly the lines built from that line in one cycle.
module lth_uop_cache
  import lth_pkg::*;
  import lth_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Recovery
    input lth_ctx_t recovery_uc_ctx,
    input logic recovery_uc_squash_valid,
    // A delivery-only squash drops the same lookups as any other
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_uc_squash,
    // The squashed entry goes on from the point (a restart or a growing
    // correction) instead of ending there
    input logic recovery_uc_continue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic recovery_uc_clear_valid,

    // Lookup
    input logic ftq_uc_req_valid_u0,
    input lth_fetch_req_t ftq_uc_req_u0,
    input logic ftq_uc_req_guess_u0,
    output logic uc_ftq_req_ready_u0,

    // I-cache: blocks taken from the fetch path, pseudo-LRU touches, purges
    output logic uc_icache_decide_valid_u1,
    output lth_ftq_ptr_t uc_icache_decide_ptr_u1,
    output logic [BLOCK_OFFSET_W-1:0] uc_icache_decide_begin_u1,
    output logic [BLOCK_OFFSET_W-1:0] uc_icache_decide_end_u1,
    output logic uc_icache_take_valid_u1,
    output lth_ftq_ptr_t uc_icache_take_ptr_u1,
    output logic uc_icache_take_valid_u2,
    output lth_ftq_ptr_t uc_icache_take_ptr_u2,
    output logic [1:0] uc_icache_touch_valid,
    output logic [IC_SET_W-1:0] uc_icache_touch_set[2],
    output logic [IC_WAY_W-1:0] uc_icache_touch_way[2],
    input logic [UC_PURGES-1:0] icache_uc_purge_valid,
    input logic [UC_PURGES-1:0][IC_SET_W-1:0] icache_uc_purge_set,
    input logic [UC_PURGES-1:0][IC_WAYS-1:0] icache_uc_purge_ways,

    // Build facts from the fetch path
    input logic icache_uc_line_valid_f2,
    // Only the pointer, line address, fault, poison, installed and way are used
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_fetch_line_t icache_uc_line_f2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DECODE_WIDTH-1:0] decode_uc_valid_d1,
    input lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uc_entry_d1,

    // Micro-op queue
    output logic [UC_WIDTH-1:0] uc_uq_valid_u2,
    output lth_uq_entry_t [UC_WIDTH-1:0] uc_uq_entry_u2,
    input logic uq_uc_ready_u2,

    // Block facts, corrections and refetches
    output logic uc_ftq_fix_valid,
    output lth_fetch_fix_t uc_ftq_fix,
    output logic uc_ftq_fix_yield,
    output logic uc_ftq_info_valid,
    output lth_block_info_t uc_ftq_info,
    output logic uc_recovery_fix_valid,
    output lth_fetch_fix_t uc_recovery_fix,
    output logic uc_recovery_refetch_valid,
    output lth_fetch_pos_t uc_recovery_refetch_pos,
    output logic uc_recovery_fixed_valid,
    output lth_ftq_ptr_t uc_recovery_fixed_ptr,
    output lth_block_pred_t uc_recovery_fixed_pred,

    // Parity reports and injection
    output logic uc_ras_tag_err_valid,
    output lth_err_report_t uc_ras_tag_err,
    output logic uc_ras_data_err_valid,
    output lth_err_report_t uc_ras_data_err,
    input lth_inject_t ras_uc_inject,
    output logic uc_ras_inject_done
);

  logic live_q;

  // Line state of the set in u1
  logic [UC_WAYS-1:0] line_valid;
  logic [BLOCK_OFFSET_W-1:0] line_covered[UC_WAYS];
  logic [UC_WAYS-1:0] line_fixed_end;
  lth_uc_start_key_t line_start_key[UC_WAYS];
  lth_uc_spill_key_t line_spill_key[UC_WAYS];

  // u0
  logic accept_u0;
  logic [UC_SET_W-1:0] set_u0;

  // u1
  logic u1_valid_q;
  lth_fetch_req_t u1_req_q;
  logic u1_guess_q;
  lth_uc_tag_t u1_tag_q;
  logic u1_cut_valid_q;
  logic [BLOCK_OFFSET_W-1:0] u1_cut_offset_q;
  logic u1_cut_continue_q;
  logic u1_cut_continue;
  logic [UC_SET_W-1:0] u1_set;
  logic u1_forward_valid_q;
  logic forward_capture;
  logic [UC_WAY_W-1:0] u1_forward_way_q;
  lth_uc_tag_t u1_forward_tag_q;
  logic u1_forward_error_q;
  lth_uc_tag_t tag_word_read[UC_WAYS];
  logic [UC_WAYS-1:0] tag_word_error;
  lth_uc_tag_t tag_read[UC_WAYS];
  logic [UC_WAYS-1:0] tag_parity_error;
  logic [UC_WAYS-1:0] way_valid;
  logic [UC_WAYS-1:0] way_match;
  logic [UC_WAYS-1:0] way_end_ok;
  logic [UC_WAYS-1:0] way_hit;
  logic [UC_WAYS-1:0] tag_error_ways;
  logic [UC_WAY_W-1:0] hit_way;
  logic [UC_WAY_W-1:0] match_way;
  logic [UC_WAY_W-1:0] tag_error_way;
  logic u1_eligible;
  logic u1_hit;
  logic u1_kill;
  logic u1_leave;
  logic u1_advance;
  logic u1_cut_now;
  logic u1_cut_valid;
  logic [BLOCK_OFFSET_W-1:0] u1_cut_offset;
  logic take;
  logic lookup_dup;
  logic slot_free;
  logic alloc;
  logic alloc_replace;

  // u2
  logic u2_valid_q;
  lth_ftq_ptr_t u2_ptr_q;
  logic [VA_W-1:0] u2_start_va_q;
  lth_block_pred_t u2_pred_q;
  logic u2_guess_q;
  logic [UC_SET_W-1:0] u2_set_q;
  logic [UC_WAY_W-1:0] u2_way_q;
  logic [BLOCK_OFFSET_W-1:0] u2_covered_q;
  logic u2_cut_valid_q;
  logic [BLOCK_OFFSET_W-1:0] u2_cut_offset_q;
  logic u2_cut_continue_q;
  logic u2_cut_continue;
  logic u2_fixed_q;
  logic refuse_grown;
  lth_uq_entry_t [UC_WIDTH-1:0] load_entry;
  logic u2_kill;
  logic u2_free;
  logic u2_leave;
  logic u2_advance;
  logic u2_cut_now;
  logic u2_cut_valid;
  logic [BLOCK_OFFSET_W-1:0] u2_block_end;
  logic u2_cut;
  logic [BLOCK_OFFSET_W-1:0] u2_cut_offset;
  lth_uc_slot_t [UC_SLOTS-1:0] row_read;
  logic [UC_SLOTS-1:0] row_parity_error;
  logic data_error;
  logic [UC_SLOTS-1:0] lane_valid;
  lth_uq_entry_t [UC_SLOTS-1:0] lane_entry;
  logic refuse;
  logic refuse_block;
  logic fix_valid;
  logic fix_yield;
  lth_fetch_fix_t fix;
  lth_block_info_t info;
  logic load_out;
  logic u2_invalidate;

  // Output register and the skid entry behind it
  logic [UC_WIDTH-1:0] out_valid_q;
  lth_uq_entry_t [UC_WIDTH-1:0] out_entry_q;
  logic out_free;
  logic out_vacate;
  logic out_refill;
  logic [UC_WIDTH-1:0] out_squashed;
  lth_uq_entry_t [UC_WIDTH-1:0] out_entry_d;
  logic [UC_WIDTH-1:0] skid_valid_q;
  lth_uq_entry_t [UC_WIDTH-1:0] skid_entry_q;
  logic [UC_WIDTH-1:0] skid_squashed;
  lth_uq_entry_t [UC_WIDTH-1:0] skid_entry_d;
  logic load_skid;
  logic cut_fix_valid;
  lth_fetch_fix_t cut_fix;

  // Build write
  logic write_valid;
  logic write_purged;
  logic [UC_SET_W-1:0] write_set;
  lth_uc_tag_t write_tag;
  logic write_replace;
  logic [UC_WAY_W-1:0] write_replace_way;
  logic [BLOCK_OFFSET_W-1:0] write_covered_end;
  lth_uc_start_key_t write_start_key;
  lth_uc_spill_key_t write_spill_key;
  lth_uc_slot_t [UC_SLOTS-1:0] write_row;
  logic write_fire;
  logic write_ready;
  logic write_blocked;
  logic data_read;
  logic [UC_WRITE_WAIT_W-1:0] write_wait_q;
  logic write_urgent;
  logic [UC_WAY_W-1:0] write_way;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [UC_BUILDS-1:0] build_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Injection
  logic write_tag_flipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // u0: tag read of the set
  assign set_u0 = uc_set_of(ftq_uc_req_u0.start_va);
  assign uc_ftq_req_ready_u0 = live_q && !write_urgent && (!u1_valid_q || u1_kill || u2_free);
  assign accept_u0 = ftq_uc_req_valid_u0 && uc_ftq_req_ready_u0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
    end else if (accept_u0) begin
      u1_valid_q <= 1'b1;
    end else if (u1_leave) begin
      u1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_u0) begin
      u1_req_q <= ftq_uc_req_u0;
      u1_guess_q <= ftq_uc_req_guess_u0;
      u1_tag_q <= uc_tag_of(ftq_uc_req_u0.start_va, recovery_uc_ctx);
      u1_cut_valid_q <= 1'b0;
      u1_cut_offset_q <= '0;
      u1_cut_continue_q <= 1'b0;
    end else if (u1_valid_q) begin
      u1_cut_valid_q <= u1_cut_valid;
      u1_cut_offset_q <= u1_cut_offset;
      u1_cut_continue_q <= u1_cut_continue;
    end
  end

  // A build write of the set in the tag read cycle, or while the lookup is
  // held, is not in the word read. We keep that one write's tag beside the
  // lookup, and a second write of the set waits until the lookup has left.
  assign forward_capture = write_fire && (write_set == (accept_u0 ? set_u0 : u1_set));

  always_ff @(posedge clk) begin
    if (accept_u0) begin
      u1_forward_valid_q <= forward_capture;
    end else if (forward_capture) begin
      u1_forward_valid_q <= 1'b1;
    end
    if (forward_capture) begin
      u1_forward_way_q   <= write_way;
      u1_forward_tag_q   <= write_tag;
      u1_forward_error_q <= write_tag_flipped;
    end
  end

  always_comb begin
    for (int w = 0; w < UC_WAYS; w++) begin
      if (u1_forward_valid_q && (u1_forward_way_q == UC_WAY_W'(w))) begin
        tag_read[w] = u1_forward_tag_q;
        tag_parity_error[w] = u1_forward_error_q;
      end else begin
        tag_read[w] = tag_word_read[w];
        tag_parity_error[w] = tag_word_error[w];
      end
    end
  end

  // u1: compare, decide, read the data row
  assign u1_set = uc_set_of(u1_req_q.start_va);
  assign way_valid = line_valid;

  always_comb begin
    for (int w = 0; w < UC_WAYS; w++) begin
      way_match[w] = way_valid[w] && (tag_read[w] == u1_tag_q) && !tag_parity_error[w];
      way_end_ok[w] = u1_guess_q ? line_fixed_end[w] :
          (u1_req_q.pred.end_offset <= line_covered[w]);
    end
  end

  assign way_hit = way_match & way_end_ok;
  assign tag_error_ways = way_valid & tag_parity_error;
  // The tag leaves out start bit 0, so a start with that bit set (only a
  // corrupted predictor target gives one) must not take the even line
  assign u1_eligible = (u1_req_q.begin_offset == '0) && (u1_req_q.addr_exc == EXC_NONE) &&
      !u1_req_q.start_va[0];
  assign u1_hit = u1_eligible && (way_hit != '0) && (tag_error_ways == '0);

  always_comb begin
    hit_way = '0;
    match_way = '0;
    tag_error_way = '0;
    for (int w = UC_WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        hit_way = UC_WAY_W'(w);
      end
      if (way_match[w]) begin
        match_way = UC_WAY_W'(w);
      end
      if (tag_error_ways[w]) begin
        tag_error_way = UC_WAY_W'(w);
      end
    end
  end

  assign u1_kill = recovery_uc_squash_valid && pos_squashed(
      {u1_req_q.ptr, u1_req_q.begin_offset}, recovery_uc_squash.pos
  );
  assign u1_leave = u1_valid_q && (u1_kill || u2_free);
  assign u1_advance = u1_valid_q && !u1_kill && u2_free;
  assign take = u1_advance && u1_hit;

  // A squash further into the entry keeps the lanes before it. A second
  // squash at the kept point replaces its continue flag, because recovery
  // can end an entry at the point where it earlier let it grow.
  assign u1_cut_now = recovery_uc_squash_valid && !u1_kill &&
      (recovery_uc_squash.pos.ptr == u1_req_q.ptr);
  always_comb begin
    u1_cut_valid = u1_cut_valid_q;
    u1_cut_offset = u1_cut_offset_q;
    u1_cut_continue = u1_cut_continue_q;
    if (u1_cut_now && (!u1_cut_valid_q || (recovery_uc_squash.pos.offset <= u1_cut_offset_q))) begin
      u1_cut_valid = 1'b1;
      u1_cut_continue = recovery_uc_continue;
      u1_cut_offset = recovery_uc_squash.pos.offset;
    end
  end

  // A tag match refused only by the covered end is rebuilt into that way
  assign alloc_replace = (way_match != '0);
  assign alloc = u1_advance && u1_eligible && !u1_hit && !lookup_dup && slot_free &&
      !recovery_uc_clear_valid;

  assign uc_icache_decide_valid_u1 = u1_advance;
  assign uc_icache_decide_ptr_u1 = u1_req_q.ptr;
  assign uc_icache_decide_begin_u1 = u1_req_q.begin_offset;
  // A squash that reached the lookup while it waited in u1 already ended
  // the micro-op cache's claim on the bytes from its point
  assign uc_icache_decide_end_u1 = u1_cut_valid_q ? u1_cut_offset_q : '1;
  assign uc_icache_take_valid_u1 = take;
  assign uc_icache_take_ptr_u1 = u1_req_q.ptr;

  // u2: parity, block end, checks. The I-cache gets the take from a flop and
  // drops the block a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uc_icache_take_valid_u2 <= 1'b0;
    end else begin
      uc_icache_take_valid_u2 <= take;
    end
  end

  assign uc_icache_take_ptr_u2 = u2_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid_q <= 1'b0;
    end else if (take) begin
      u2_valid_q <= 1'b1;
    end else if (u2_leave) begin
      u2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      u2_ptr_q <= u1_req_q.ptr;
      u2_start_va_q <= u1_req_q.start_va;
      u2_pred_q <= u1_req_q.pred;
      u2_guess_q <= u1_guess_q;
      u2_set_q <= u1_set;
      u2_way_q <= hit_way;
      u2_covered_q <= line_covered[hit_way];
      u2_fixed_q <= line_fixed_end[hit_way] &&
          (u1_guess_q || (u1_req_q.pred.end_offset == line_covered[hit_way]));
      u2_cut_valid_q <= u1_cut_valid;
      u2_cut_offset_q <= u1_cut_offset;
      u2_cut_continue_q <= u1_cut_continue;
    end else if (u2_valid_q) begin
      u2_cut_valid_q <= u2_cut_valid;
      u2_cut_offset_q <= u2_cut_offset;
      u2_cut_continue_q <= u2_cut_continue;
    end
  end

  assign u2_kill = recovery_uc_squash_valid && pos_squashed(
      {u2_ptr_q, BLOCK_OFFSET_W'(0)}, recovery_uc_squash.pos
  );
  // u2 loads whenever the skid entry is empty, so its advance, the lookup
  // decision and the request ready all come from flops and never wait for
  // the queue's take. A block the queue leaves in the output register goes
  // into the skid entry and follows it a cycle after the take.
  assign out_free = (skid_valid_q == '0);
  // The kill is left out because a squash that kills u2 also kills the
  // younger lookup in u1. That keeps the squash compare off the u1 decision,
  // the data port and the build write.
  assign u2_free = !u2_valid_q || out_free;
  assign u2_leave = u2_valid_q && (u2_kill || out_free);
  assign u2_advance = u2_valid_q && !u2_kill && out_free;

  assign u2_cut_now = recovery_uc_squash_valid && !u2_kill &&
      (recovery_uc_squash.pos.ptr == u2_ptr_q);
  always_comb begin
    u2_cut_valid = u2_cut_valid_q;
    u2_cut_offset = u2_cut_offset_q;
    u2_cut_continue = u2_cut_continue_q;
    if (u2_cut_now && (!u2_cut_valid_q || (recovery_uc_squash.pos.offset <= u2_cut_offset_q))) begin
      u2_cut_valid = 1'b1;
      u2_cut_continue = recovery_uc_continue;
      u2_cut_offset = recovery_uc_squash.pos.offset;
    end
  end

  // Only a squash point below the block end cuts the block
  assign u2_block_end = u2_guess_q ? u2_covered_q : u2_pred_q.end_offset;
  // Written as two compares side by side, so the squash does not wait for
  // the earlier cut point to be chosen
  assign u2_cut = (u2_cut_valid_q && (u2_cut_offset_q < u2_block_end)) ||
      (u2_cut_now && (recovery_uc_squash.pos.offset < u2_block_end));

  assign data_error = row_parity_error != '0;

  lth_uop_cache_deliver u_deliver (
      .row        (row_read),
      .ptr        (u2_ptr_q),
      .start_va   (u2_start_va_q),
      .pred       (u2_pred_q),
      .guess      (u2_guess_q),
      .covered_end(u2_covered_q),
      .cut_valid  (u2_cut),
      .cut_offset (u2_cut_offset),
      .lane_valid (lane_valid),
      .lane_entry (lane_entry),
      .refuse     (refuse),
      .fix_valid  (fix_valid),
      .fix_yield  (fix_yield),
      .fix        (fix),
      .info       (info)
  );

  // A block whose end no prediction can move (a whole line of eight
  // micro-ops or one that ends at a direct jump) cannot grow. A squash that
  // lets it go on from its end comes from an aliased BTB entry, and the
  // block goes through the decode path instead, whose block rule ends it
  // there. The line itself is good and stays.
  assign refuse_grown = u2_fixed_q && u2_cut_valid && u2_cut_continue &&
      (u2_cut_offset >= u2_block_end);

  // A cut block never delivers its end, so only parity can refuse it
  assign refuse_block = data_error || (refuse && !u2_cut) || refuse_grown;
  assign load_out = u2_advance && !refuse_block;
  assign u2_invalidate = (u2_leave && data_error) || (u2_advance && refuse && !u2_cut);

  // The fixed end of the block in u2, for recovery to hold an override to it
  assign uc_recovery_fixed_valid = u2_valid_q && u2_fixed_q && !data_error &&
      !(u2_cut_valid_q && (u2_cut_offset_q < u2_block_end));
  assign uc_recovery_fixed_ptr = u2_ptr_q;
  assign uc_recovery_fixed_pred = fix.pred;

  // Squashed lanes of a held block, and the end marks a squash moves
  function automatic logic [UC_WIDTH-1:0] held_squashed(lth_uq_entry_t [UC_WIDTH-1:0] entry,
                                                        logic squash_valid, lth_fetch_pos_t point);
    logic [UC_WIDTH-1:0] squashed;
    for (int k = 0; k < UC_WIDTH; k++) begin
      squashed[k] = squash_valid && pos_squashed(entry[k].pos, point);
    end
    return squashed;
  endfunction

  // A lane that ends exactly at an ending point gets the mark as well, since
  // an earlier continuing squash at that point has cleared it
  function automatic lth_uq_entry_t [UC_WIDTH-1:0] held_marks(
      logic [UC_WIDTH-1:0] valid, lth_uq_entry_t [UC_WIDTH-1:0] entry,
      logic [UC_WIDTH-1:0] squashed, logic squash_valid, logic squash_continue,
      lth_fetch_pos_t point);
    lth_uq_entry_t [UC_WIDTH-1:0] marked;
    marked = entry;
    for (int k = 0; k < UC_WIDTH - 1; k++) begin
      if (squash_valid && !squash_continue && valid[k] && !squashed[k] && valid[k+1] &&
          squashed[k+1]) begin
        marked[k].end_of_block = 1'b1;
      end
    end
    for (int k = 0; k < UC_WIDTH; k++) begin
      if (squash_valid && !squash_continue && (entry[k].pos.ptr == point.ptr) &&
          ((entry[k].pos.offset + (entry[k].rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4))) ==
           point.offset)) begin
        marked[k].end_of_block = 1'b1;
      end
    end
    for (int k = 0; k < UC_WIDTH; k++) begin
      if (squash_valid && squash_continue && (entry[k].pos.ptr == point.ptr)) begin
        marked[k].end_of_block = 1'b0;
      end
    end
    return marked;
  endfunction

  // A squash that ends the entry inside the block leaves the end mark on the
  // last lane it keeps, as predecode does for a cut access. The queue needs
  // the mark to let the next entry in.
  // A squash that continues the entry clears the mark on every lane, also
  // when its point is at or past the block end. The queue keeps only the
  // latest point, so a stale mark would let the next entry in early.
  always_comb begin
    load_entry = lane_entry;
    for (int k = 0; k < UC_WIDTH; k++) begin
      if (u2_cut && !u2_cut_continue && lane_valid[k] &&
          ((k == UC_WIDTH - 1) || !lane_valid[(k+1)%UC_WIDTH])) begin
        load_entry[k].end_of_block = 1'b1;
      end
      if (u2_cut_valid && u2_cut_continue) begin
        load_entry[k].end_of_block = 1'b0;
      end
    end
  end

  // Held blocks follow the squash like the lanes already in the queue
  assign out_squashed = held_squashed(
      out_entry_q, recovery_uc_squash_valid, recovery_uc_squash.pos
  );
  assign skid_squashed = held_squashed(
      skid_entry_q, recovery_uc_squash_valid, recovery_uc_squash.pos
  );
  assign out_entry_d = held_marks(
      out_valid_q,
      out_entry_q,
      out_squashed,
      recovery_uc_squash_valid,
      recovery_uc_continue,
      recovery_uc_squash.pos
  );
  assign skid_entry_d = held_marks(
      skid_valid_q,
      skid_entry_q,
      skid_squashed,
      recovery_uc_squash_valid,
      recovery_uc_continue,
      recovery_uc_squash.pos
  );

  // The output register empties when the queue takes it, and then takes the
  // skid entry or the block u2 loads
  assign out_vacate = (out_valid_q == '0) || uq_uc_ready_u2;
  assign out_refill = out_vacate && (skid_valid_q != '0);
  assign load_skid = load_out && !out_vacate;

  // A squash that ends the entry inside an instruction the block keeps
  lth_uop_cache_cut_fix u_cut_fix (
      .clk            (clk),
      .rst_n          (rst_n),
      .squash_valid   (recovery_uc_squash_valid),
      .squash_pos     (recovery_uc_squash.pos),
      .squash_continue(recovery_uc_continue),
      .load_valid     (load_out),
      .load_ptr       (u2_ptr_q),
      .load_start_va  (u2_start_va_q),
      .load_cut       (u2_cut && !u2_cut_continue),
      .load_cut_offset(u2_cut_offset),
      .load_lane_valid(lane_valid),
      .load_lane_entry(lane_entry),
      .load_skid      (load_skid),
      .out_valid      (out_valid_q),
      .out_kept       (~out_squashed),
      .out_entry      (out_entry_q),
      .out_taken      (uq_uc_ready_u2 && (out_valid_q != '0)),
      .out_refill     (out_refill),
      .skid_valid     (skid_valid_q),
      .skid_entry     (skid_entry_q),
      .fix_valid      (cut_fix_valid),
      .fix            (cut_fix)
  );

  // The correction goes out as the block enters the output register or the
  // skid entry. A correction of a cut instruction is for an older block and
  // goes first, and its squash removes the block being loaded.
  assign uc_ftq_fix_valid = cut_fix_valid || (u2_valid_q && out_free && !data_error && !refuse &&
                                              !refuse_grown && fix_valid && !u2_kill && !u2_cut);
  assign uc_ftq_fix = cut_fix_valid ? cut_fix : fix;
  assign uc_ftq_fix_yield = !cut_fix_valid && fix_yield;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      skid_valid_q <= '0;
      uc_ftq_info_valid <= 1'b0;
      uc_recovery_fix_valid <= 1'b0;
      uc_recovery_refetch_valid <= 1'b0;
    end else begin
      if (out_refill) begin
        out_valid_q <= skid_valid_q & ~skid_squashed;
      end else if (load_out && out_vacate) begin
        out_valid_q <= lane_valid;
      end else if (uq_uc_ready_u2) begin
        out_valid_q <= '0;
      end else if (recovery_uc_squash_valid) begin
        out_valid_q <= out_valid_q & ~out_squashed;
      end
      if (load_skid) begin
        skid_valid_q <= lane_valid;
      end else if (out_vacate) begin
        skid_valid_q <= '0;
      end else if (recovery_uc_squash_valid) begin
        skid_valid_q <= skid_valid_q & ~skid_squashed;
      end
      uc_ftq_info_valid <= load_out && !u2_cut;
      uc_recovery_fix_valid <= load_out && !u2_cut && fix_valid;
      uc_recovery_refetch_valid <= u2_advance && refuse_block;
    end
  end

  always_ff @(posedge clk) begin
    if (out_refill) begin
      out_entry_q <= skid_entry_d;
    end else if (load_out && out_vacate) begin
      out_entry_q <= load_entry;
    end else if (recovery_uc_squash_valid) begin
      out_entry_q <= out_entry_d;
    end
    if (load_skid) begin
      skid_entry_q <= load_entry;
    end else if (recovery_uc_squash_valid) begin
      skid_entry_q <= skid_entry_d;
    end
    if (load_out) begin
      uc_ftq_info <= info;
      uc_recovery_fix <= fix;
    end
    if (u2_advance) begin
      uc_recovery_refetch_pos <= '{ptr: u2_ptr_q, offset: '0};
    end
  end

  assign uc_uq_valid_u2 = out_valid_q;
  assign uc_uq_entry_u2 = out_entry_q;

  // Builds
  lth_uop_cache_build u_build (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_valid      (recovery_uc_clear_valid),
      .squash_valid     (recovery_uc_squash_valid),
      .squash_pos       (recovery_uc_squash.pos),
      .purge_valid      (icache_uc_purge_valid),
      .purge_set        (icache_uc_purge_set),
      .purge_ways       (icache_uc_purge_ways),
      .lookup_tag       (u1_tag_q),
      .lookup_set       (u1_set),
      .lookup_dup       (lookup_dup),
      .slot_free        (slot_free),
      .alloc_valid      (alloc),
      .alloc_ptr        (u1_req_q.ptr),
      .alloc_start_va   (u1_req_q.start_va),
      .alloc_tag        (u1_tag_q),
      .alloc_replace    (alloc_replace),
      .alloc_replace_way(match_way),
      .line_valid       (icache_uc_line_valid_f2),
      .line             (icache_uc_line_f2),
      .decode_valid     (decode_uc_valid_d1),
      .decode_entry     (decode_uc_entry_d1),
      .stream_written   ((uc_uq_valid_u2 != '0) && uq_uc_ready_u2),
      .stream_ptr       (out_entry_q[0].pos.ptr),
      .write_valid      (write_valid),
      .write_purged     (write_purged),
      .write_set        (write_set),
      .write_tag        (write_tag),
      .write_replace    (write_replace),
      .write_replace_way(write_replace_way),
      .write_covered_end(write_covered_end),
      .write_start_key  (write_start_key),
      .write_spill_key  (write_spill_key),
      .write_row        (write_row),
      .write_take       (write_fire),
      .slot_busy        (build_busy)
  );

  // The write waits for the data port and never for the lookup request, so
  // the I-cache's ready stays off the write choice and the data address. It
  // also gives way to a hit that a squash removes in the same cycle, which
  // keeps the squash off the write and injection paths.
  assign write_blocked = u1_valid_q && (u1_set == write_set) && u1_forward_valid_q;
  assign write_ready = write_valid && live_q && !recovery_uc_clear_valid && !write_blocked;
  assign data_read = u1_valid_q && u1_hit && u2_free;
  assign write_fire = write_ready && !data_read;

  // A loop whose blocks hit every cycle keeps the data port busy, so after
  // UC_WRITE_WAIT cycles without a squash we hold new lookups off until the
  // write is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait_q <= '0;
    end else if (!write_valid || write_fire || recovery_uc_squash_valid) begin
      write_wait_q <= '0;
    end else if (!write_urgent) begin
      write_wait_q <= write_wait_q + 1'b1;
    end
  end

  // The first lookup after a squash is never held, to keep the redirect
  // latency
  assign write_urgent = (write_wait_q == UC_WRITE_WAIT_W'(UC_WRITE_WAIT)) &&
      !recovery_uc_squash_valid;
  // Line state
  lth_uop_cache_lines u_lines (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_valid      (recovery_uc_clear_valid),
      .purge_valid      (icache_uc_purge_valid),
      .purge_set        (icache_uc_purge_set),
      .purge_ways       (icache_uc_purge_ways),
      .lookup_set       (u1_set),
      .lookup_valid     (line_valid),
      .lookup_covered   (line_covered),
      .lookup_fixed_end (line_fixed_end),
      .lookup_start_key (line_start_key),
      .lookup_spill_key (line_spill_key),
      .tag_error_valid  (u1_leave),
      .tag_error_ways   (tag_error_ways),
      .touch_valid      (take),
      .touch_way        (hit_way),
      .refuse_valid     (u2_invalidate),
      .refuse_set       (u2_set_q),
      .refuse_way       (u2_way_q),
      .write_fire       (write_fire),
      .write_purged     (write_purged),
      .write_set        (write_set),
      .write_replace    (write_replace),
      .write_replace_way(write_replace_way),
      .write_covered_end(write_covered_end),
      .write_start_key  (write_start_key),
      .write_spill_key  (write_spill_key),
      .write_row        (write_row),
      .write_way        (write_way)
  );

  // Pseudo-LRU touches of the I-cache lines behind a hit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uc_icache_touch_valid <= '0;
    end else begin
      uc_icache_touch_valid[0] <= take;
      uc_icache_touch_valid[1] <= take && line_spill_key[hit_way].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      uc_icache_touch_set[0] <= {line_start_key[hit_way].set_high, u1_set};
      uc_icache_touch_set[1] <= {line_start_key[hit_way].set_high, u1_set} + 1'b1;
      uc_icache_touch_way[0] <= line_start_key[hit_way].way;
      uc_icache_touch_way[1] <= line_spill_key[hit_way].way;
    end
  end

  // Arrays
  lth_uop_cache_arrays u_arrays (
      .clk              (clk),
      .rst_n            (rst_n),
      .tag_read_en      (accept_u0),
      .tag_read_set     (set_u0),
      .tag_word         (tag_word_read),
      .tag_error        (tag_word_error),
      .data_read        (data_read),
      .data_read_set    (u1_set),
      .data_read_way    (hit_way),
      .row              (row_read),
      .row_error        (row_parity_error),
      .write_fire       (write_fire),
      .write_set        (write_set),
      .write_way        (write_way),
      .write_tag        (write_tag),
      .write_row        (write_row),
      .write_tag_flipped(write_tag_flipped),
      .ras_inject       (ras_uc_inject),
      .ras_inject_done  (uc_ras_inject_done)
  );

  // Parity reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uc_ras_tag_err_valid  <= 1'b0;
      uc_ras_data_err_valid <= 1'b0;
    end else begin
      uc_ras_tag_err_valid  <= u1_leave && (tag_error_ways != '0);
      uc_ras_data_err_valid <= u2_leave && data_error;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_leave) begin
      uc_ras_tag_err.array <= ARRAY_UC_TAG;
      uc_ras_tag_err.location <= ERR_LOCATION_W'({u1_set, tag_error_way});
      uc_ras_tag_err.corrected <= 1'b1;
    end
    if (u2_leave) begin
      uc_ras_data_err.array <= ARRAY_UC_DATA;
      uc_ras_data_err.location <= ERR_LOCATION_W'({u2_set_q, u2_way_q});
      uc_ras_data_err.corrected <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Testbench backdoor
  function automatic lth_uc_line_view_t backdoor_read_line(input int unsigned set,
                                                           input int unsigned way);
    lth_uc_line_view_t view;
    logic [UC_TAG_STORED_W-1:0] tag_word;
    logic [UC_ROW_STORED_W-1:0] row_word;
    lth_uc_tag_t tag;
    view = '0;
    if ((set >= UC_SETS) || (way >= UC_WAYS)) begin
      return view;
    end
    tag_word = u_arrays.backdoor_tag_word(set, way);
    row_word = u_arrays.backdoor_row_word(set, way);
    tag = lth_uc_tag_t'(tag_word[UC_TAG_W-1:0]);
    view.valid = u_lines.valid_q[set][way];
    view.start_va = {tag.va_high, UC_SET_W'(set), tag.va_low, 1'b0};
    view.priv = tag.priv;
    view.mode = uc_mode_of(tag.mode);
    view.asid = tag.asid;
    view.covered_end = u_lines.covered_q[set][way];
    view.start_key = u_lines.start_key_q[set][way];
    view.spill_key = u_lines.spill_key_q[set][way];
    view.tag_parity_ok = !(^tag_word);
    view.data_parity_ok = 1'b1;
    for (int k = 0; k < UC_SLOTS; k++) begin
      view.slot[k] = lth_uc_slot_t'(row_word[k*UC_SLOT_W+:UC_SLOT_W]);
      if ((^row_word[k*UC_SLOT_W+:UC_SLOT_W]) != row_word[UC_ROW_W+k]) begin
        view.data_parity_ok = 1'b0;
      end
    end
    return view;
  endfunction

  function automatic void backdoor_flip_tag(input int unsigned set, input int unsigned way,
                                            input int unsigned bit_index);
    u_arrays.backdoor_flip_tag(set, way, bit_index);
  endfunction

  function automatic void backdoor_flip_data(input int unsigned set, input int unsigned way,
                                             input int unsigned bit_index);
    u_arrays.backdoor_flip_data(set, way, bit_index);
  endfunction
`endif

endmodule

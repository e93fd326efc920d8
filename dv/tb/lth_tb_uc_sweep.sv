// Micro-op cache content sweep and port monitor
module lth_tb_uc_sweep
  import lth_pkg::*;
  import lth_tb_pkg::*;
  import lth_uop_cache_pkg::*;
  import lth_ref_model_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  int unsigned period;
  int unsigned flip_permille;
  longint unsigned sweeps = 0;
  longint unsigned lines_checked = 0;
  longint unsigned lines_skipped = 0;
  longint unsigned uc_lookups = 0;
  longint unsigned uc_hits = 0;
  longint unsigned uc_blocks_written = 0;
  longint unsigned last_ack_swept = 0;

  // Block starts whose lines must stay in the delivery window
  bit resident_given = 1'b0;
  bit [63:0] resident_low;
  bit [63:0] resident_high;
  bit resident_hit_start[bit [VA_W-1:0]];
  bit [LINE_ADDR_W-1:0] resident_spill_line[bit [IC_SET_W-1:0]];
  longint unsigned resident_lookups = 0;
  longint unsigned resident_misses = 0;
  longint unsigned resident_lost = 0;
  longint unsigned spill_set_fills = 0;

  // Hits of spilling resident lines, and whether the I-cache read the spill
  // line itself within SPILL_READ_WINDOW cycles of the decision
  localparam int unsigned SPILL_READ_WINDOW = 6;
  typedef struct {
    bit [VA_W-LINE_OFFSET_W-1:0] line;
    longint unsigned deadline;
    bit read;
  } spill_watch_t;
  spill_watch_t spill_watches[$];
  longint unsigned spill_hits = 0;
  longint unsigned spill_unread = 0;

  initial begin
    string text;
    period = arg_int("uc_sweep_period", 64);
    flip_permille = arg_int("uc_flip_permille", 0);
    for (int i = 0; i < FTQ_DEPTH; i++) uc_block_written_cycle[i] = 0;
    if ($value$plusargs("uc_resident=%s", text)) begin
      resident_given = 1'b1;
      if ($sscanf(text, "%h-%h", resident_low, resident_high) != 2 || resident_high <= resident_low)
        tb_error($sformatf("bad +uc_resident range '%s'", text));
    end
  end

  // A line whose memory changed is left alone until its invalidation has
  // been acknowledged, because the cache may keep it until then
  function automatic bit settled(bit [LINE_ADDR_W-1:0] line);
    if (!line_written_at.exists(line)) return 1'b1;
    return line_acked_at.exists(line) && (line_acked_at[line] > line_written_at[line]);
  endfunction

  // Physical address of a fetch under the translation the front end was
  // given, which may be older than the tables when no SFENCE.VMA followed
  function automatic bit [PA_W-1:0] built_paddr(bit [63:0] vaddr, lth_ctx_t ctx, output bit ok);
    bit [SATP_MODE_W+ASID_W+VPN_W-1:0] key;
    key = {ctx_mode(ctx), ctx.asid, vaddr[VA_W-1:PAGE_OFFSET_W]};
    if (ctx_mode(ctx) != SATP_BARE && walk_page.exists(key)) begin
      ok = 1'b1;
      return walk_page[key] | PA_W'(vaddr[PAGE_OFFSET_W-1:0]);
    end
    return fetch_paddr(vaddr, ctx, ok);
  endfunction

  function automatic bit [15:0] built_half(bit [63:0] vaddr, lth_ctx_t ctx, output bit ok);
    bit [PA_W-1:0] paddr;
    paddr = built_paddr(vaddr, ctx, ok);
    return {mem_read_byte(paddr + 1), mem_read_byte(paddr)};
  endfunction

  // A guess takes only a line whose end no prediction could move (eight
  // micro-ops, the window end, or a direct jump) and in which no conditional
  // branch ends within the first 4 bytes
  function automatic bit takes_guess(lth_uc_line_view_t view);
    int count;
    count = 0;
    for (int k = 0; k < UC_SLOTS; k++) begin
      if (!view.slot[k].valid) continue;
      count = k + 1;
      if (view.slot[k].br_type == BR_COND && int'(view.slot[k].offset) + (view.slot[k].rvc ? 2 : 4) <= 4)
        return 1'b0;
    end
    if (count == UC_SLOTS || view.covered_end >= BLOCK_WINDOW_BYTES) return 1'b1;
    return count != 0 && (view.slot[count-1].br_type == BR_JAL || view.slot[count-1].br_type == BR_CALL);
  endfunction

  function automatic void check_line(int unsigned set, int unsigned way, lth_uc_line_view_t view);
    lth_ctx_t ctx;
    bit [63:0] start;
    int unsigned next_offset;
    string where;

    ctx = '{priv: view.priv, mode: view.mode, asid: view.asid};
    start = va_extend(view.start_va, ctx_mode(ctx));
    where = $sformatf("micro-op cache set %0d way %0d (start %h, priv %0d mode %0d asid %h)", set,
                      way, start, ctx.priv, ctx.mode, ctx.asid);

    if (int'(view.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W]) != set) begin
      tb_error($sformatf("%s: start address indexes another set", where));
    end

    // Lines the parity check will drop, and lines whose bytes are being replaced
    if (!view.tag_parity_ok || !view.data_parity_ok) return;
    for (int k = 0; k < UC_SLOTS; k++) begin
      bit [PA_W-1:0] paddr;
      bit ok;
      if (!view.slot[k].valid) break;
      for (int half = 0; half < 2; half++) begin
        paddr = built_paddr(start + 64'(view.slot[k].offset) + 64'(2 * half), ctx, ok);
        if (!ok || !settled(paddr[PA_W-1:LINE_OFFSET_W])) begin
          lines_skipped++;
          return;
        end
      end
    end

    next_offset = 0;
    for (int k = 0; k < UC_SLOTS; k++) begin
      bit [31:0] raw;
      bit rvc;
      bit ok;
      lth_decoded_t dec;
      lth_exc_e exc;
      if (!view.slot[k].valid) begin
        for (int rest = k + 1; rest < UC_SLOTS; rest++) begin
          if (view.slot[rest].valid) tb_error($sformatf("%s: slot %0d valid after an empty one", where, rest));
        end
        break;
      end
      if (int'(view.slot[k].offset) != next_offset) begin
        tb_error($sformatf("%s: slot %0d at offset %0d, the previous instruction ends at %0d", where, k,
                           view.slot[k].offset, next_offset));
        return;
      end
      raw[15:0] = built_half(start + 64'(view.slot[k].offset), ctx, ok);
      rvc = raw[1:0] != 2'b11;
      raw[31:16] = rvc ? 16'h0 : built_half(start + 64'(view.slot[k].offset) + 64'd2, ctx, ok);
      ref_decode(raw, rvc, dec, exc);
      if ((view.slot[k].rvc != rvc) || (view.slot[k].raw != raw) || (view.slot[k].dec != dec) ||
          (view.slot[k].exc != exc)) begin
        tb_error($sformatf("%s: slot %0d holds %h (rvc %0b, op %0d, exc %0d), memory has %h (rvc %0b, op %0d, exc %0d)",
                           where, k, view.slot[k].raw, view.slot[k].rvc, view.slot[k].dec.op,
                           view.slot[k].exc, raw, rvc, dec.op, exc));
        return;
      end
      next_offset += rvc ? 2 : 4;
    end
    if (next_offset == 0) tb_error($sformatf("%s: valid line without a micro-op", where));
    if (int'(view.covered_end) != next_offset) begin
      tb_error($sformatf("%s: covered end %0d, its instructions end at %0d", where, view.covered_end,
                         next_offset));
    end
    lines_checked++;
    cover_hit("uc_line_swept");
  endfunction

  function automatic void sweep();
    sweeps++;
    for (int unsigned set = 0; set < UC_SETS; set++) begin
      for (int unsigned way = 0; way < UC_WAYS; way++) begin
        lth_uc_line_view_t view;
        view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
        if (view.valid) check_line(set, way, view);
      end
    end
  endfunction

  // Single-bit errors in stored lines, as a soft error would leave them
  function automatic void flip_random_line();
    int unsigned set;
    int unsigned way;
    lth_uc_line_view_t view;
    set = random_range(0, UC_SETS - 1);
    way = random_range(0, UC_WAYS - 1);
    view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
    if (!view.valid || !view.tag_parity_ok || !view.data_parity_ok) return;
    uc_flip_cycle[set] = tb_cycle;
    if (chance(50)) lth_tb_top.u_dut.u_uop_cache.backdoor_flip_tag(set, way, random_range(0, UC_TAG_STORED_W - 1));
    else lth_tb_top.u_dut.u_uop_cache.backdoor_flip_data(set, way, random_range(0, UC_ROW_STORED_W - 1));
    cover_hit("uc_parity_flip");
  endfunction

  // Lookups by FTQ index, as accepted in u0
  typedef struct packed {
    bit valid;
    lth_fetch_req_t req;
    bit guess;
    lth_ctx_t ctx;
    longint unsigned accepted_at;
  } lookup_t;
  lookup_t lookups[FTQ_DEPTH];
  longint unsigned other_context_misses = 0;
  longint unsigned short_line_misses = 0;
  longint unsigned eligible_misses = 0;
  longint unsigned steady_decisions = 0;
  longint unsigned steady_hits = 0;
  longint unsigned steady_hit_run = 0;

  // Builds that a fence.i or SFENCE.VMA clear may find in flight
  localparam int unsigned MIXED_FILL_WINDOW = 100;
  localparam int unsigned BUILD_WINDOW = 40;
  longint unsigned last_miss_cycle = 0;
  longint unsigned last_mixed_miss_cycle = 0;
  bit clear_seen = 1'b0;

  function automatic bit same_context(lth_uc_line_view_t view, lth_ctx_t ctx);
    return view.priv == ctx.priv && view.mode == ctx_mode(ctx) && view.asid == ctx.asid;
  endfunction

  function automatic uc_end_e line_end(lth_uc_line_view_t view);
    int last;
    last = -1;
    for (int k = 0; k < UC_SLOTS; k++) if (view.slot[k].valid) last = k;
    if (last < 0 || !takes_guess(view)) return UC_END_OTHER;
    if (int'(view.covered_end) >= BLOCK_WINDOW_BYTES) return UC_END_WINDOW;
    if (last == UC_SLOTS - 1) return UC_END_EIGHTH;
    if (view.slot[last].br_type inside {BR_JAL, BR_CALL}) return UC_END_JAL;
    return UC_END_OTHER;
  endfunction

  // The line a lookup of this start and context would find, and how it ended
  function automatic uc_end_e find_line_end(bit [VA_W-1:0] start_va, lth_ctx_t ctx, output int unsigned found_way);
    int unsigned set;
    set = start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W];
    found_way = 0;
    for (int unsigned way = 0; way < UC_WAYS; way++) begin
      lth_uc_line_view_t view;
      view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
      if (!view.valid) continue;
      if (!view.tag_parity_ok) return UC_END_NONE;
      if (view.start_va != start_va || !same_context(view, ctx)) continue;
      if (!view.data_parity_ok) return UC_END_NONE;
      found_way = way;
      return line_end(view);
    end
    return UC_END_NONE;
  endfunction

  function automatic bit line_still_there(bit [VA_W-1:0] start_va, lth_ctx_t ctx, int unsigned way);
    lth_uc_line_view_t view;
    view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W], way);
    return view.valid && view.tag_parity_ok && view.data_parity_ok && view.start_va == start_va &&
        same_context(view, ctx);
  endfunction

  // The hit rule, applied to the lines as they stand in the decision cycle:
  // every hit needs a line of its own start and context, and a lookup that
  // has one, with no tag parity error in the set, must hit
  function automatic void check_decision(lth_ftq_ptr_t ptr, bit taken);
    lookup_t lookup;
    int unsigned set;
    int matching;
    bit tag_error;
    bit other_context;
    bit short_line;
    bit unknown_end;
    lookup = lookups[ptr.idx];
    if (!lookup.valid || lookup.req.ptr != ptr) begin
      tb_error($sformatf("micro-op cache: decision for FTQ entry %0d without its lookup", ptr.idx));
      return;
    end
    lookups[ptr.idx].valid = 1'b0;
    set = lookup.req.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W];
    matching = 0;
    tag_error = 1'b0;
    other_context = 1'b0;
    short_line = 1'b0;
    unknown_end = 1'b0;
    for (int unsigned way = 0; way < UC_WAYS; way++) begin
      lth_uc_line_view_t view;
      view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
      if (!view.valid) continue;
      if (!view.tag_parity_ok) begin
        tag_error = 1'b1;
        continue;
      end
      if (view.start_va != lookup.req.start_va) continue;
      if (!same_context(view, lookup.ctx)) begin
        other_context = 1'b1;
        continue;
      end
      // A guess reads the line's end kind from a flop the backdoor does not
      // show, and a row with a flipped bit can no longer tell it
      if (lookup.guess && !view.data_parity_ok) unknown_end = 1'b1;
      if (lookup.guess ? takes_guess(view) : lookup.req.pred.end_offset <= view.covered_end) matching++;
      else short_line = 1'b1;
    end
    if (uc_flip_cycle[set] + 2 >= lookup.accepted_at) begin
      return;
    end
    if (unknown_end) return;
    if (lookup.req.begin_offset != 0 || lookup.req.addr_exc != EXC_NONE) begin
      if (taken) tb_error($sformatf("micro-op cache: hit of an ineligible lookup at %h", lookup.req.start_va));
      return;
    end
    if (matching > 1) tb_error($sformatf("micro-op cache: %0d lines match the lookup at %h", matching, lookup.req.start_va));
    if (taken && (matching == 0 || tag_error)) begin
      tb_error($sformatf("micro-op cache: hit at %h (priv %0d mode %0d asid %h) with no line of that start and context",
                         lookup.req.start_va, lookup.ctx.priv, lookup.ctx.mode, lookup.ctx.asid));
    end
    if (!taken && matching != 0 && !tag_error) begin
      tb_error($sformatf("micro-op cache: lookup at %h missed a matching line", lookup.req.start_va));
    end
    if (!taken) eligible_misses++;
    if (!taken && short_line) short_line_misses++;
    if (!taken && other_context) begin
      other_context_misses++;
      cover_hit("uc_miss_beside_other_context_line");
    end
    if (!taken) begin
      bit [PA_W-1:0] paddr;
      bit ok;
      last_miss_cycle = tb_cycle;
      paddr = fetch_paddr(va_extend(lookup.req.start_va, ctx_mode(lookup.ctx)), lookup.ctx, ok);
      if (ok && mixed_fill_at.exists(paddr[PA_W-1:LINE_OFFSET_W]) &&
          tb_cycle - mixed_fill_at[paddr[PA_W-1:LINE_OFFSET_W]] < MIXED_FILL_WINDOW) begin
        last_mixed_miss_cycle = tb_cycle;
        cover_hit("uc_build_from_fill_of_two_versions");
      end
    end
    if (taken && other_context) cover_hit("uc_hit_beside_other_context_line");
    if (taken) begin
      uc_taken_start[lookup.req.start_va] = tb_cycle;
      uc_last_take_cycle = tb_cycle;
    end
    if (taken && lookup.guess) uc_guess_hit_start[lookup.req.start_va] = tb_cycle;
    if (resident_given) check_resident(lookup, taken, matching != 0 || short_line);

    // Lookups of the delivery window, and the hits that close it
    if (lth_tb_top.u_backend.steady_first_seen && !lth_tb_top.u_backend.steady_last_seen) begin
      steady_decisions++;
      if (taken) begin
        steady_hits++;
        steady_hit_run++;
      end else begin
        steady_hit_run = 0;
      end
    end
  endfunction

  function automatic bit in_delivery_window();
    return lth_tb_top.u_backend.steady_first_seen && !lth_tb_top.u_backend.steady_last_seen;
  endfunction

  // A block start of the resident range that has hit once must keep its
  // line. A miss beside a line of the same start (a guess on a line that
  // ended at a branch, or a short covered end) keeps the line and is only
  // counted, but a miss with no such line means the line was purged.
  function automatic void check_resident(lookup_t lookup, bit taken, bit line_present);
    bit [63:0] start;
    int unsigned start_offset;
    start = va_extend(lookup.req.start_va, ctx_mode(lookup.ctx));
    if (start < resident_low || start >= resident_high) return;

    if (taken && !resident_hit_start.exists(lookup.req.start_va)) begin
      resident_hit_start[lookup.req.start_va] = 1'b1;
    end
    start_offset = start[LINE_OFFSET_W-1:0];
    for (int unsigned way = 0; taken && way < UC_WAYS; way++) begin
      lth_uc_line_view_t view;
      view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(
          lookup.req.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W], way);
      if (!view.valid || view.start_va != lookup.req.start_va || !same_context(view, lookup.ctx)) continue;
      if (start_offset + int'(view.covered_end) > LINE_BYTES) begin
        bit [PA_W-1:0] paddr;
        bit ok;
        paddr = fetch_paddr(start + 64'(LINE_BYTES), lookup.ctx, ok);
        if (ok) resident_spill_line[paddr[LINE_OFFSET_W+IC_SET_W-1:LINE_OFFSET_W]] = paddr[PA_W-1:LINE_OFFSET_W];
        if (in_delivery_window()) begin
          cover_hit("uc_resident_spill_hit");
          spill_hits++;
          spill_watches.push_back('{line: lookup.req.start_va[VA_W-1:LINE_OFFSET_W] + 1'b1,
                                    deadline: tb_cycle + SPILL_READ_WINDOW, read: 1'b0});
        end
      end
    end

    if (!in_delivery_window()) return;
    resident_lookups++;
    if (taken) return;
    resident_misses++;
    if (!line_present && resident_hit_start.exists(lookup.req.start_va)) begin
      resident_lost++;
      if (resident_lost <= 8) begin
        tb_info($sformatf("micro-op cache: the line of the resident block at %h was lost before cycle %0d",
                          start, tb_cycle));
      end
    end
  endfunction

  // Installed accesses that reach predecode 2 to 16 cycles after a purge of
  // their I-cache way. A build from such an access must still be dropped
  // when the access read the way before the purge.
  localparam int unsigned PURGE_PORTS = 2;
  localparam int unsigned PURGE_WINDOW = 16;
  longint unsigned way_purged_at[IC_SETS][IC_WAYS];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (way_purged_at[set, way]) way_purged_at[set][way] = 0;
    end else begin
      if (lth_tb_top.u_dut.u_uop_cache.icache_uc_line_valid_f2
          && lth_tb_top.u_dut.u_uop_cache.icache_uc_line_f2.installed) begin
        longint unsigned purged_at;
        purged_at = way_purged_at[lth_tb_top.u_dut.u_uop_cache.icache_uc_line_f2.set]
                                 [lth_tb_top.u_dut.u_uop_cache.icache_uc_line_f2.way];
        if (purged_at != 0 && tb_cycle >= purged_at + 2 && tb_cycle <= purged_at + PURGE_WINDOW)
          cover_hit("uc_installed_access_after_purge");
      end
      for (int port = 0; port < PURGE_PORTS; port++) begin
        if (lth_tb_top.u_dut.u_uop_cache.icache_uc_purge_valid[port]) begin
          for (int way = 0; way < IC_WAYS; way++) begin
            if (lth_tb_top.u_dut.u_uop_cache.icache_uc_purge_ways[port][way])
              way_purged_at[lth_tb_top.u_dut.u_uop_cache.icache_uc_purge_set[port]][way] = tb_cycle;
          end
        end
      end
    end
  end

  // Fills of other lines into the I-cache set of a resident line's spill line
  always @(posedge clk) begin
    if (lth_tb_top.u_dut.u_uop_cache.icache_uc_line_valid_f2) begin
      foreach (spill_watches[i]) begin
        if (spill_watches[i].line == lth_tb_top.u_dut.u_uop_cache.icache_uc_line_f2.line_va)
          spill_watches[i].read = 1'b1;
      end
    end
    while (spill_watches.size() != 0 && spill_watches[0].deadline <= tb_cycle) begin
      if (!spill_watches[0].read) begin
        spill_unread++;
        cover_hit("uc_spill_line_not_read");
      end
      void'(spill_watches.pop_front());
    end
    if (rst_n && resident_given && in_delivery_window() && lth_tb_top.ifu_l2_req_valid &&
        lth_tb_top.l2_ifu_req_ready) begin
      bit [IC_SET_W-1:0] set;
      set = lth_tb_top.ifu_l2_req.line_addr[IC_SET_W-1:0];
      if (resident_spill_line.exists(set) && resident_spill_line[set] != lth_tb_top.ifu_l2_req.line_addr) begin
        spill_set_fills++;
        cover_hit("uc_spill_set_filled");
      end
    end
  end

  // Clears, decisions, lookups and queue writes
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < FTQ_DEPTH; i++) lookups[i].valid = 1'b0;
    end else begin
      // A clear leaves no valid line behind, builds in flight included
      if (clear_seen) begin
        for (int unsigned set = 0; set < UC_SETS; set++) begin
          for (int unsigned way = 0; way < UC_WAYS; way++) begin
            lth_uc_line_view_t view;
            view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
            if (view.valid) begin
              tb_error($sformatf("micro-op cache set %0d way %0d valid in the cycle after a clear", set, way));
            end
          end
        end
      end
      clear_seen = lth_tb_top.u_dut.u_uop_cache.recovery_uc_clear_valid;
      if (clear_seen) begin
        cover_hit("uc_clear");
        if (sfence_clear_pending) begin
          walk_page.delete();
          sfence_clear_pending = 1'b0;
        end
        if (tb_cycle - last_miss_cycle < BUILD_WINDOW) cover_hit("uc_clear_with_build_in_flight");
        if (tb_cycle - last_mixed_miss_cycle < BUILD_WINDOW) cover_hit("uc_clear_with_build_from_fill_of_two_versions");
      end

      if (lth_tb_top.u_dut.u_uop_cache.uc_icache_decide_valid_u1) begin
        check_decision(lth_tb_top.u_dut.u_uop_cache.uc_icache_decide_ptr_u1,
                       lth_tb_top.u_dut.u_uop_cache.uc_icache_take_valid_u1);
      end
      if (lth_tb_top.u_dut.u_uop_cache.uc_icache_take_valid_u1) begin
        uc_hits++;
        cover_hit("uc_hit");
        if (!lth_tb_top.u_dut.u_uop_cache.uc_icache_decide_valid_u1 ||
            lth_tb_top.u_dut.u_uop_cache.uc_icache_take_ptr_u1 != lth_tb_top.u_dut.u_uop_cache.uc_icache_decide_ptr_u1) begin
          tb_error("micro-op cache: take pulse without the decision of the same entry");
        end
      end
      if (lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_valid_u0 && lth_tb_top.u_dut.u_uop_cache.uc_ftq_req_ready_u0) begin
        uc_lookups++;
        lookups[lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_u0.ptr.idx] = '{
            valid: 1'b1,
            req: lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_u0,
            guess: lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_guess_u0,
            ctx: lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx,
            accepted_at: tb_cycle
        };
      end
      // Blocks written into the queue, for the latency samples
      if (lth_tb_top.u_dut.u_uop_cache.uq_uc_ready_u2 && lth_tb_top.u_dut.u_uop_cache.uc_uq_valid_u2[0] &&
          !(lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash_valid &&
            pos_squashed(lth_tb_top.u_dut.u_uop_cache.uc_uq_entry_u2[0].pos,
                         lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash.pos))) begin
        uc_block_written_cycle[lth_tb_top.u_dut.u_uop_cache.uc_uq_entry_u2[0].pos.ptr.idx] = tb_cycle;
        uc_blocks_written++;
      end
    end
  end

  // Between edges, so stores made at an edge are already in memory. A sweep
  // also follows every acknowledge, when the purged lines must be gone.
  always @(negedge clk) begin
    bit acked;
    acked = latest_ack_at > last_ack_swept;
    if (rst_n && (flip_permille != 0) && chance_permille(flip_permille)) flip_random_line();
    if (rst_n && (((period != 0) && ((tb_cycle % period) == 0)) || acked)) begin
      sweep();
      if (acked) cover_hit("uc_swept_after_ack");
    end
    if (acked) last_ack_swept = latest_ack_at;
  end

  // Predicted ends inside an instruction, below the window end. Only an
  // aliased BTB entry gives one, and the block must then end after that
  // instruction. The block's bytes are read from memory at its start, and
  // an override that loses to a back-end redirect or a predecode correction
  // is not counted.
  bit [VA_W-1:0] block_start[FTQ_DEPTH];
  bit [BLOCK_HALFWORDS:0] uc_inside[FTQ_DEPTH];
  bit [BLOCK_OFFSET_W-1:0] override_end[FTQ_DEPTH];
  bit override_pending[FTQ_DEPTH];
  bit [BLOCK_OFFSET_W-1:0] block_end[FTQ_DEPTH];
  longint unsigned guess_ends_inside = 0;
  longint unsigned grown_past_eighth = 0;
  longint unsigned override_ends_inside = 0;
  longint unsigned uc_override_ends_inside = 0;
  longint unsigned uc_override_ends_inside_now = 0;

  function automatic bit end_inside(bit [VA_W-1:0] start, int unsigned end_offset);
    int unsigned offset;
    if (end_offset >= BLOCK_WINDOW_BYTES) return 1'b0;
    offset = 0;
    while (offset < end_offset) begin
      bit [15:0] half;
      bit ok;
      half = built_half(va_extend(start + VA_W'(offset), ctx_mode(lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx)),
                        lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx, ok);
      if (!ok) return 1'b0;
      offset += (half[1:0] == 2'b11) ? 4 : 2;
    end
    return offset != end_offset;
  endfunction

  // End of the block's eighth instruction, or past the window when fewer
  // than eight start in it
  function automatic int unsigned eighth_end(bit [VA_W-1:0] start);
    int unsigned offset;
    offset = 0;
    for (int count = 0; count < 8; count++) begin
      bit [15:0] half;
      bit ok;
      if (offset >= BLOCK_WINDOW_BYTES) return BLOCK_WINDOW_BYTES + 4;
      half = built_half(va_extend(start + VA_W'(offset), ctx_mode(lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx)),
                        lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx, ok);
      if (!ok) return BLOCK_WINDOW_BYTES + 4;
      offset += (half[1:0] == 2'b11) ? 4 : 2;
    end
    return offset;
  endfunction

  // A micro-op cache lane of a 32-bit instruction covers the halfword after
  // its start. The cut is also counted apart when the override comes in the
  // cycle that lane is written.
  function automatic void uc_cut_seen(int unsigned index, bit [BLOCK_HALFWORDS:0] inside_now);
    if (!override_pending[index] || !uc_inside[index][override_end[index]/2]) return;
    override_pending[index] = 1'b0;
    uc_override_ends_inside++;
    cover_hit("uc_override_end_inside_insn");
    if (inside_now[override_end[index]/2]) begin
      uc_override_ends_inside_now++;
      cover_hit("uc_override_end_inside_insn_written");
    end
    if (uc_override_ends_inside <= 4) begin
      tb_info($sformatf("the override of ftq %0d (start %h) ends at offset %0d inside a micro-op cache lane",
                        index, block_start[index], override_end[index]));
    end
  endfunction

  always @(posedge clk) begin
    bit [BLOCK_HALFWORDS:0] inside_now[FTQ_DEPTH];
    if (!rst_n) begin
      for (int i = 0; i < FTQ_DEPTH; i++) begin
        uc_inside[i] = '0;
        override_pending[i] = 1'b0;
      end
    end else begin
      if (lth_tb_top.u_dut.u_ftq.fag_ftq_alloc_valid_p0 && lth_tb_top.u_dut.u_ftq.ftq_fag_alloc_ready) begin
        int unsigned index;
        index = lth_tb_top.u_dut.u_ftq.ftq_fag_alloc_ptr.idx;
        block_start[index] = lth_tb_top.u_dut.u_ftq.fag_ftq_alloc_p0.start_va;
        block_end[index] = lth_tb_top.u_dut.u_ftq.fag_ftq_alloc_p0.pred.end_offset;
        uc_inside[index] = '0;
        override_pending[index] = 1'b0;
        if (end_inside(block_start[index], lth_tb_top.u_dut.u_ftq.fag_ftq_alloc_p0.pred.end_offset)) begin
          guess_ends_inside++;
          cover_hit("guess_end_inside_insn");
          if (guess_ends_inside <= 4) begin
            tb_info($sformatf("micro-BTB guess for ftq %0d (start %h) ends at offset %0d inside an instruction",
                              index, block_start[index], lth_tb_top.u_dut.u_ftq.fag_ftq_alloc_p0.pred.end_offset));
          end
        end
      end

      // Queue writes
      inside_now = '{default: '0};
      if (lth_tb_top.u_dut.u_uop_cache.uq_uc_ready_u2) begin
        for (int lane = 0; lane < UC_WIDTH; lane++) begin
          lth_uq_entry_t entry;
          entry = lth_tb_top.u_dut.u_uop_cache.uc_uq_entry_u2[lane];
          if (!lth_tb_top.u_dut.u_uop_cache.uc_uq_valid_u2[lane]) continue;
          if (lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash_valid &&
              pos_squashed(entry.pos, lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash.pos))
            continue;
          if (!entry.rvc) begin
            uc_inside[entry.pos.ptr.idx][entry.pos.offset/2+1] = 1'b1;
            inside_now[entry.pos.ptr.idx][entry.pos.offset/2+1] = 1'b1;
          end
          uc_cut_seen(entry.pos.ptr.idx, '0);
        end
      end

      if (lth_tb_top.u_dut.fag_recovery_override_valid &&
          !(lth_tb_top.u_dut.be_ifu_redirect_valid && lth_tb_top.u_dut.ifu_be_redirect_ready) &&
          !lth_tb_top.u_dut.predecode_recovery_fix_valid_f4) begin
        int unsigned index;
        int unsigned new_end;
        int unsigned eighth;
        index = lth_tb_top.u_dut.fag_recovery_override.ptr.idx;
        new_end = lth_tb_top.u_dut.fag_recovery_override.pred.end_offset;

        // Growth past the eighth instruction
        eighth = eighth_end(block_start[index]);
        if (new_end > block_end[index] && eighth < new_end) begin
          grown_past_eighth++;
          cover_hit("override_grows_past_eighth");
          if (grown_past_eighth <= 4) begin
            tb_info($sformatf("%s override of ftq %0d (start %h) grows it from %0d to %0d, eighth instruction ends at %0d",
                              lth_tb_top.u_dut.fag_pred_override_p3 ? "p3" : "p2", index, block_start[index],
                              block_end[index], new_end, eighth));
          end
        end
        block_end[index] = new_end;

        if (end_inside(block_start[index], lth_tb_top.u_dut.fag_recovery_override.pred.end_offset)) begin
          override_ends_inside++;
          cover_hit("override_end_inside_insn");
          if (override_ends_inside <= 4) begin
            tb_info($sformatf("%s override of ftq %0d (start %h) ends at offset %0d inside an instruction",
                              lth_tb_top.u_dut.fag_pred_override_p3 ? "p3" : "p2", index, block_start[index],
                              lth_tb_top.u_dut.fag_recovery_override.pred.end_offset));
          end
          override_end[index] = lth_tb_top.u_dut.fag_recovery_override.pred.end_offset;
          override_pending[index] = 1'b1;
          uc_cut_seen(index, inside_now[index]);
        end
      end
    end
  end

  function automatic void report();
    $display("STATS predicted ends inside an instruction: %0d micro-BTB guesses, %0d overrides, %0d of them in micro-op cache lanes (%0d as the lane is written)",
             guess_ends_inside, override_ends_inside, uc_override_ends_inside, uc_override_ends_inside_now);
    $display("STATS overrides that grow a block past its eighth instruction: %0d", grown_past_eighth);
    $display("STATS micro-op cache: %0d lookups, %0d hits, %0d blocks written to the queue, %0d misses beside a line of another context",
             uc_lookups, uc_hits, uc_blocks_written, other_context_misses);
    $display("STATS micro-op cache: %0d eligible misses, %0d of them beside a line of the same start that ends before the prediction",
             eligible_misses, short_line_misses);
    $display("STATS micro-op cache sweep: %0d sweeps, %0d lines checked, %0d left while their memory changed",
             sweeps, lines_checked, lines_skipped);
    if (resident_given) begin
      $display(
          "MEASURE uc_resident_lost %s %0d (%0d misses in %0d lookups, %0d fills into spill line sets)",
          lth_tb_top.program_name, resident_lost, resident_misses, resident_lookups,
          spill_set_fills);
      $display(
          "STATS resident lines: %0d hits of lines that spill, %0d of them without an I-cache read of the spill line",
          spill_hits, spill_unread);
      if (!lth_tb_top.u_backend.measure_delivery)
        tb_error("+uc_resident needs +measure_delivery for its window");
      else if (resident_lookups == 0)
        tb_error("no lookup of the resident range in the delivery window");
      if (resident_lost != 0) begin
        tb_error(
            $sformatf(
            "%0d lookups of resident blocks found their micro-op cache lines gone", resident_lost));
      end
    end
  endfunction

endmodule

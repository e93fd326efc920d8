// Lookup pipeline: f1 translation, f2 tag compare and way select, output
//
// An access issued at f0 registers its tags, data and ITLB answer at f1, and
// at f2 either hands on the hit way or waits for the ITLB or an MSHR, whose
// line it takes in the cycle the fill completes. While f2 waits, the younger
// access at f1 goes back to the fetch queue. A way that a fill wrote after
// the read is left out of the compare, and an access that then misses is
// replayed. A two-entry output queue lets f0 issue
// every cycle while predecode stalls. An access whose way is cleared or
// refilled as it enters the output queue, or while it waits in the second
// entry, is marked not installed.
module lth_icache_lookup
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lth_satp_mode_e recovery_icache_mode,
    input logic recovery_icache_squash_valid,
    // A delivery-only squash drops the same accesses as any other
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_icache_squash,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic recovery_icache_fencei_valid,

    // f0 issue
    input logic queue_lookup_valid_f0,
    input lth_icache_access_t queue_lookup_access_f0,
    output logic lookup_arrays_request_f0,
    input logic arrays_lookup_grant_f0,
    output logic lookup_queue_issue_f0,
    input logic [IC_BQ_DEPTH-1:0] queue_lookup_drop,
    output logic lookup_queue_rewind_valid,
    output lth_icache_bq_ptr_t lookup_queue_rewind_slot,
    output logic lookup_queue_rewind_second,
    output logic lookup_queue_done_valid,
    output lth_icache_bq_ptr_t lookup_queue_done_slot,
    output logic lookup_queue_done_second,

    // f1 array words and translation
    input lth_icache_tag_word_t [IC_WAYS-1:0] arrays_lookup_tag_f1,
    input logic [IC_WAYS-1:0][LINE_BITS-1:0] arrays_lookup_data_f1,
    output logic icache_itlb_req_valid_f1,
    output logic [VPN_W-1:0] icache_itlb_vpn_f1,
    input lth_itlb_resp_t itlb_icache_resp_f1,

    // f2 valid bits, replacement and fills into the arrays
    output logic [IC_SET_W-1:0] lookup_arrays_set_f2,
    input logic [IC_WAYS-1:0] arrays_lookup_valid_f2,
    output logic lookup_arrays_touch_f2,
    output logic [IC_WAY_W-1:0] lookup_arrays_touch_way_f2,
    input logic mshr_all_install_valid,
    input logic [IC_SET_W-1:0] mshr_all_install_set,
    input logic [IC_WAY_W-1:0] arrays_mshr_install_way,
    input logic probe_all_clear_valid,
    input logic [IC_SET_W-1:0] probe_all_clear_set,
    input logic [IC_WAYS-1:0] probe_all_clear_ways,

    // Miss handling
    output lth_icache_line_pa_t lookup_mshr_line_f2,
    input logic mshr_lookup_match_f2,
    input logic mshr_lookup_pending_f2,
    input logic mshr_lookup_free_f2,
    output logic lookup_mshr_attach_f2,
    output logic lookup_mshr_allocate_f2,
    output logic lookup_mshr_drop_f2,
    input logic mshr_lookup_ready_f2,
    input logic [LINE_BITS-1:0] mshr_lookup_data_f2,
    input logic [L2_BEATS-1:0] mshr_lookup_poison_f2,
    input logic mshr_lookup_installed_f2,
    input logic [IC_SET_W-1:0] mshr_lookup_set_f2,
    input logic [IC_WAY_W-1:0] mshr_lookup_way_f2,

    // Predecode
    output logic icache_predecode_valid_f2,
    output lth_fetch_line_t icache_predecode_line_f2,
    input logic predecode_icache_ready_f2
);

  // f1 register
  logic r1_valid_q;
  lth_icache_access_t r1_access_q;

  // f2 register
  logic r2_valid_q;
  // The read halves and the address fault are used up by f1
  /* verilator lint_off UNUSEDSIGNAL */
  lth_icache_access_t r2_access_q;
  /* verilator lint_on UNUSEDSIGNAL */
  lth_icache_f2_e r2_state_q;
  lth_exc_e r2_exc_q;
  logic [PPN_W-1:0] r2_ppn_q;
  logic [IC_WAYS-1:0] r2_stale_q;
  logic [IC_WAYS-1:0][IC_TAG_W-1:0] r2_tag_q;
  logic [IC_WAYS-1:0][LINE_BITS-1:0] r2_data_q;

  // Filled line held in way 0 of the f2 data while the output is full
  logic [L2_BEATS-1:0] r2_fill_poison_q;
  logic r2_fill_installed_q;
  logic [IC_SET_W-1:0] r2_fill_set_q;
  logic [IC_WAY_W-1:0] r2_fill_way_q;

  // Output queue, entry 0 is the one shown to predecode
  logic [IC_OUT_DEPTH-1:0] out_valid_q;
  lth_fetch_line_t out_line_q[IC_OUT_DEPTH];

  // Squash and blocks the micro-op cache took
  logic r1_kill;
  logic r2_squash;
  logic r2_kill;
  logic [IC_OUT_DEPTH-1:0] out_kill;

  // f2 decision
  logic [IC_SET_W-1:0] r2_set;
  logic [IC_WAYS-1:0] way_hit;
  logic hit;
  logic [IC_WAY_W-1:0] hit_way;
  logic [IC_WAYS-1:0] install_ways;
  logic [IC_WAYS-1:0] stale_ways;
  logic stale_now;
  logic out_depart;
  logic out_room;
  logic r2_live;
  logic deliver_exc;
  logic deliver_hit;
  logic deliver_fill;
  logic deliver_filled;
  logic deliver_pending;
  logic fill_take;
  logic fill_capture;
  logic fill_lost;
  logic deliver;
  logic replay;
  logic want_mshr;
  logic attach;
  logic allocate;
  logic r2_leave;
  logic r2_block_f0;
  lth_fetch_line_t r2_line;

  // f1 decision
  logic r1_translated;
  logic r1_advance;
  logic r1_flush;
  logic f0_cancel;
  logic r1_above_top;
  lth_exc_e r1_exc;
  logic r1_translate;
  logic [2:0] inflight;

  // Next state
  logic r2_load;
  lth_icache_f2_e r2_state_d;
  lth_exc_e r2_exc_d;
  logic [PPN_W-1:0] r2_ppn_d;
  logic [IC_OUT_DEPTH-1:0] out_valid_d;
  lth_fetch_line_t out_line_d[IC_OUT_DEPTH];
  logic [IC_OUT_DEPTH-1:0] out_load;

  // Purges that meet a held access
  logic hit_lost;
  logic second_lost;
  lth_fetch_line_t second_line;

  // Squash, and drop of the accesses of a block the micro-op cache took
  assign r1_kill = (recovery_icache_squash_valid && pos_squashed(
      {r1_access_q.ptr, r1_access_q.first_offset}, recovery_icache_squash.pos
  )) || queue_lookup_drop[r1_access_q.slot[IC_BQ_IDX_W-1:0]];
  assign r2_squash = recovery_icache_squash_valid && pos_squashed(
      {r2_access_q.ptr, r2_access_q.first_offset}, recovery_icache_squash.pos
  );
  assign r2_kill = r2_squash || queue_lookup_drop[r2_access_q.slot[IC_BQ_IDX_W-1:0]];
  always_comb begin
    for (int i = 0; i < IC_OUT_DEPTH; i++) begin
      out_kill[i] = recovery_icache_squash_valid &&
          pos_squashed({out_line_q[i].ptr, out_line_q[i].first_offset}, recovery_icache_squash.pos);
    end
  end

  // Tag compare
  assign r2_set = line_set(r2_access_q.line_va);
  assign lookup_arrays_set_f2 = r2_set;
  assign lookup_mshr_line_f2 = {r2_ppn_q, r2_access_q.line_va[PAGE_OFFSET_W-LINE_OFFSET_W-1:0]};

  // Ways written since the read
  assign install_ways = mshr_all_install_valid ? IC_WAYS'(1) << arrays_mshr_install_way : '0;
  assign stale_ways = r2_stale_q | ((mshr_all_install_set == r2_set) ? install_ways : '0);
  assign stale_now = stale_ways != '0;

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < IC_WAYS; w++) begin
      way_hit[w] = arrays_lookup_valid_f2[w] && !stale_ways[w] && (r2_tag_q[w] == r2_ppn_q);
    end
    for (int w = IC_WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        hit_way = IC_WAY_W'(w);
      end
    end
  end

  assign hit = |way_hit;

  // Output room: entry 1 is only valid behind a valid entry 0
  assign out_depart = out_valid_q[0] && predecode_icache_ready_f2;
  assign out_room = !out_valid_q[1] || out_depart;

  // f2 decision. A fill into the set after the read replays only an access
  // that misses, and a line whose install is granted in this cycle is still
  // read from its MSHR, so that fills do not delay a redirect's hit.
  assign r2_live = r2_valid_q && !r2_kill;

  always_comb begin
    deliver_exc = 1'b0;
    deliver_hit = 1'b0;
    deliver_fill = 1'b0;
    deliver_filled = 1'b0;
    deliver_pending = 1'b0;
    fill_take = 1'b0;
    replay = 1'b0;
    want_mshr = 1'b0;
    if (r2_live) begin
      unique case (r2_state_q)
        F2_LOOKUP: begin
          if (r2_exc_q != EXC_NONE) begin
            deliver_exc = out_room;
          end else if (hit) begin
            deliver_hit = out_room;
          end else if (mshr_lookup_pending_f2) begin
            deliver_pending = out_room;
          end else if (stale_now) begin
            replay = 1'b1;
          end else begin
            want_mshr = 1'b1;
          end
        end
        F2_ALLOCATE: begin
          if (mshr_lookup_pending_f2) begin
            deliver_pending = out_room;
          end else if (stale_now) begin
            replay = 1'b1;
          end else begin
            want_mshr = 1'b1;
          end
        end
        F2_FILL: begin
          fill_take = mshr_lookup_ready_f2;
          deliver_fill = mshr_lookup_ready_f2 && out_room;
        end
        F2_FILLED: begin
          deliver_filled = out_room;
        end
        default: begin
        end
      endcase
    end
  end

  // Only unmarked MSHRs still waiting for beat 1 are reported as a match. A
  // line whose install into this set is still waiting for the arrays is read
  // from its MSHR, and one bound for another alias set is requested afresh.
  assign attach = want_mshr && mshr_lookup_match_f2;
  assign allocate = want_mshr && !mshr_lookup_match_f2 && mshr_lookup_free_f2;
  assign lookup_mshr_attach_f2 = attach;
  assign lookup_mshr_allocate_f2 = allocate;
  assign lookup_mshr_drop_f2 = r2_valid_q && r2_kill && (r2_state_q == F2_FILL);

  // The MSHR frees as its fill completes, so a line the output cannot take
  // yet is kept at f2. It stops counting as installed once its way is
  // cleared or refilled.
  assign fill_capture = fill_take && !deliver_fill;
  assign fill_lost = recovery_icache_fencei_valid ||
      (probe_all_clear_valid && (probe_all_clear_set == r2_fill_set_q) &&
       probe_all_clear_ways[r2_fill_way_q]) ||
      (mshr_all_install_valid && (mshr_all_install_set == r2_fill_set_q) &&
       (arrays_mshr_install_way == r2_fill_way_q));

  // The valid bits that f2 compares are still set in the cycle a probe or
  // parity check clears the way, so a hit of that cycle carries old bytes
  assign hit_lost = recovery_icache_fencei_valid ||
      (probe_all_clear_valid && (probe_all_clear_set == r2_set) &&
       ((probe_all_clear_ways & way_hit) != '0));

  assign deliver = deliver_exc || deliver_hit || deliver_fill || deliver_filled || deliver_pending;
  assign r2_leave = r2_valid_q && (r2_kill || deliver || replay);

  // Replacement touch on a hit
  assign lookup_arrays_touch_f2 = deliver_hit;
  assign lookup_arrays_touch_way_f2 = hit_way;

  // Done with this access
  assign lookup_queue_done_valid = deliver;
  assign lookup_queue_done_slot = r2_access_q.slot;
  assign lookup_queue_done_second = r2_access_q.second;

  // Line access handed on
  always_comb begin
    r2_line.ptr = r2_access_q.ptr;
    r2_line.start_va = r2_access_q.start_va;
    r2_line.pred = r2_access_q.pred;
    r2_line.line_va = r2_access_q.line_va;
    r2_line.first_offset = r2_access_q.first_offset;
    r2_line.last_offset = r2_access_q.last_offset;
    r2_line.last_access = r2_access_q.last_access;
    r2_line.exc = r2_exc_q;
    if (deliver_pending) begin
      r2_line.data = mshr_lookup_data_f2;
      r2_line.poison = '0;
      r2_line.installed = 1'b0;
      r2_line.set = r2_set;
      r2_line.way = '0;
    end else if (deliver_fill) begin
      r2_line.data = mshr_lookup_data_f2;
      r2_line.poison = mshr_lookup_poison_f2;
      r2_line.installed = mshr_lookup_installed_f2 && (mshr_lookup_set_f2 == r2_set);
      r2_line.set = mshr_lookup_set_f2;
      r2_line.way = mshr_lookup_way_f2;
    end else if (deliver_filled) begin
      r2_line.data = r2_data_q[0];
      r2_line.poison = r2_fill_poison_q;
      r2_line.installed = r2_fill_installed_q && !fill_lost;
      r2_line.set = r2_fill_set_q;
      r2_line.way = r2_fill_way_q;
    end else begin
      r2_line.data = r2_data_q[hit_way];
      r2_line.poison = '0;
      r2_line.installed = deliver_hit && !hit_lost;
      r2_line.set = r2_set;
      r2_line.way = hit_way;
    end
  end

  // f1: the access moves on when f2 frees, or goes back to the fetch queue.
  // An access at f2 that waits for its translation owns the ITLB port, and
  // when the micro-op cache takes its block it leaves f2 while a younger
  // access of another block stays live at f1. That access got no answer of
  // its own in this cycle, so we send it back instead of letting it move on
  // with an empty one, which would read physical page 0.
  assign r1_translated = !(r2_valid_q && (r2_state_q == F2_TRANSLATE));
  assign r1_advance = r1_valid_q && !r1_kill && !replay && (!r2_valid_q || r2_leave) &&
      r1_translated;
  assign r1_flush = r1_valid_q && !r1_kill && !r1_advance;
  assign f0_cancel = replay || r1_flush;

  assign lookup_queue_rewind_valid = (replay || r1_flush) && !(r2_valid_q && r2_squash);
  assign lookup_queue_rewind_slot = replay ? r2_access_q.slot : r1_access_q.slot;
  assign lookup_queue_rewind_second = replay ? r2_access_q.second : r1_access_q.second;

  // A line past the top of the legal range faults without a translation.
  // Only the line after a block's start line can be there, and only when a
  // 32-bit instruction crosses the top or the block reaches past it.
  assign r1_above_top = (r1_access_q.line_va[0] != r1_access_q.start_va[LINE_OFFSET_W]) &&
      va_in_top_line(r1_access_q.start_va[VA_W-1:LINE_OFFSET_W], recovery_icache_mode);

  always_comb begin
    r1_exc = r1_access_q.addr_exc;
    if ((r1_exc == EXC_NONE) && r1_above_top) begin
      r1_exc = ((recovery_icache_mode == SATP_SV39) || (recovery_icache_mode == SATP_SV48)) ?
          EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
    end
  end

  // ITLB: the access waiting at f2 owns the port
  assign r1_translate = r1_valid_q && (r1_exc == EXC_NONE) && !r1_kill;
  always_comb begin
    if (r2_valid_q && (r2_state_q == F2_TRANSLATE)) begin
      icache_itlb_req_valid_f1 = !r2_kill;
      icache_itlb_vpn_f1 = line_vpn(r2_access_q.line_va);
    end else begin
      icache_itlb_req_valid_f1 = r1_translate;
      icache_itlb_vpn_f1 = line_vpn(r1_access_q.line_va);
    end
  end

  // f0: issue only when the access is sure to find room at f2, and not
  // while f2 waits for a translation or a fill. Accesses squashed in this
  // cycle do not count, so the first block after a redirect is not held up
  // by the wrong path it replaces.
  assign inflight = 3'(r1_valid_q && !r1_kill) + 3'(r2_valid_q && !r2_kill) +
      3'(out_valid_q[0] && !out_kill[0] && !out_depart) + 3'(out_valid_q[1] && !out_kill[1]);
  assign r2_block_f0 = r2_live && ((r2_state_q == F2_TRANSLATE) ||
                                   (r2_state_q == F2_ALLOCATE) ||
                                   ((r2_state_q == F2_FILL) && !mshr_lookup_ready_f2));
  assign lookup_arrays_request_f0 = queue_lookup_valid_f0 && !r2_block_f0 && (inflight <= 3'd2);
  assign lookup_queue_issue_f0 = arrays_lookup_grant_f0 && !f0_cancel;

  // f2 next state
  assign r2_load = r1_advance;

  always_comb begin
    r2_state_d = r2_state_q;
    r2_exc_d   = r2_exc_q;
    r2_ppn_d   = r2_ppn_q;
    if (r2_load) begin
      r2_ppn_d = itlb_icache_resp_f1.ppn;
      if (r1_exc != EXC_NONE) begin
        r2_state_d = F2_LOOKUP;
        r2_exc_d   = r1_exc;
      end else if (itlb_icache_resp_f1.hit) begin
        r2_state_d = F2_LOOKUP;
        r2_exc_d   = EXC_NONE;
      end else if (itlb_icache_resp_f1.miss) begin
        r2_state_d = F2_TRANSLATE;
        r2_exc_d   = EXC_NONE;
      end else begin
        r2_state_d = F2_LOOKUP;
        r2_exc_d   = itlb_icache_resp_f1.exc;
      end
    end else begin
      unique case (r2_state_q)
        F2_TRANSLATE: begin
          if (itlb_icache_resp_f1.hit) begin
            r2_state_d = F2_LOOKUP;
            r2_ppn_d   = itlb_icache_resp_f1.ppn;
          end else if (!itlb_icache_resp_f1.miss) begin
            r2_state_d = F2_LOOKUP;
            r2_exc_d   = itlb_icache_resp_f1.exc;
          end
        end
        F2_LOOKUP, F2_ALLOCATE: begin
          if (attach || allocate) begin
            r2_state_d = F2_FILL;
          end else if (want_mshr) begin
            r2_state_d = F2_ALLOCATE;
          end
        end
        F2_FILL: begin
          if (fill_capture) begin
            r2_state_d = F2_FILLED;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // The second entry loses its line to a clear, a fill into its way or
  // fence.i. The presented entry is left as it is, because predecode may be
  // holding it off, and the filter follows the purges that meet it.
  assign second_lost = recovery_icache_fencei_valid ||
      (probe_all_clear_valid && (probe_all_clear_set == out_line_q[1].set) &&
       probe_all_clear_ways[out_line_q[1].way]) ||
      (mshr_all_install_valid && (mshr_all_install_set == out_line_q[1].set) &&
       (arrays_mshr_install_way == out_line_q[1].way));

  always_comb begin
    second_line = out_line_q[1];
    second_line.installed = out_line_q[1].installed && !second_lost;
  end

  // Output queue: drop squashed and departed entries, then append
  always_comb begin
    logic [IC_OUT_DEPTH-1:0] keep;
    keep[0] = out_valid_q[0] && !out_kill[0] && !out_depart;
    keep[1] = out_valid_q[1] && !out_kill[1];
    out_valid_d = '0;
    out_load = '0;
    for (int i = 0; i < IC_OUT_DEPTH; i++) begin
      out_line_d[i] = out_line_q[i];
    end
    // A waiting second entry is written back every cycle, so that the
    // purge compare reaches only the installed flag and not the enables
    if (keep[0] && keep[1]) begin
      out_valid_d[0] = 1'b1;
      out_valid_d[1] = 1'b1;
      out_load[1] = 1'b1;
      out_line_d[1] = second_line;
    end else if (keep[0]) begin
      out_valid_d[0] = 1'b1;
      out_valid_d[1] = deliver;
      out_load[1] = deliver;
      out_line_d[1] = r2_line;
    end else if (keep[1]) begin
      out_valid_d[0] = 1'b1;
      out_load[0] = 1'b1;
      out_line_d[0] = second_line;
      out_valid_d[1] = deliver;
      out_load[1] = deliver;
      out_line_d[1] = r2_line;
    end else begin
      out_valid_d[0] = deliver;
      out_load[0] = deliver;
      out_line_d[0] = r2_line;
    end
  end

  assign icache_predecode_valid_f2 = out_valid_q[0];
  assign icache_predecode_line_f2  = out_line_q[0];

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r2_state_q <= F2_LOOKUP;
      r2_exc_q <= EXC_NONE;
      r2_stale_q <= '0;
      r2_fill_installed_q <= 1'b0;
      out_valid_q <= '0;
    end else begin
      r1_valid_q <= arrays_lookup_grant_f0 && !f0_cancel;
      r2_valid_q <= r2_load || (r2_valid_q && !r2_leave);
      r2_state_q <= r2_state_d;
      r2_exc_q   <= r2_exc_d;
      if (r2_load) begin
        r2_stale_q <= (mshr_all_install_set == line_set(r1_access_q.line_va)) ? install_ways : '0;
      end else begin
        r2_stale_q <= stale_ways;
      end
      out_valid_q <= out_valid_d;
      if (fill_capture) begin
        r2_fill_installed_q <= mshr_lookup_installed_f2 && (mshr_lookup_set_f2 == r2_set);
      end else if (fill_lost) begin
        r2_fill_installed_q <= 1'b0;
      end
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    if (arrays_lookup_grant_f0) begin
      r1_access_q <= queue_lookup_access_f0;
    end
    if (r2_load) begin
      r2_access_q <= r1_access_q;
      for (int w = 0; w < IC_WAYS; w++) begin
        r2_tag_q[w] <= arrays_lookup_tag_f1[w].tag;
      end
      r2_data_q <= arrays_lookup_data_f1;
    end else if (fill_capture) begin
      r2_data_q[0] <= mshr_lookup_data_f2;
    end
    if (fill_capture) begin
      r2_fill_poison_q <= mshr_lookup_poison_f2;
      r2_fill_set_q <= mshr_lookup_set_f2;
      r2_fill_way_q <= mshr_lookup_way_f2;
    end
    if (r2_load || (r2_valid_q && (r2_state_q == F2_TRANSLATE))) begin
      r2_ppn_q <= r2_ppn_d;
    end
    for (int i = 0; i < IC_OUT_DEPTH; i++) begin
      if (out_load[i]) begin
        out_line_q[i] <= out_line_d[i];
      end
    end
  end

endmodule

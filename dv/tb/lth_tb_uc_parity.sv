// Micro-op cache parity errors timed against redirects
module lth_tb_uc_parity
  import lth_pkg::*;
  import lth_tb_pkg::*;
  import lth_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  typedef enum bit [2:0] {
    IDLE,
    WAIT_INJECT,
    FIND,
    WAIT_LOOKUP,
    WAIT_LEAD,
    WAIT_REPORT,
    REST
  } state_e;

  localparam int unsigned INJECT_WAIT = 2000;
  localparam int unsigned LOOKUP_WAIT = 1500;
  localparam int unsigned REPORT_WAIT = 500;
  localparam int unsigned REST_CYCLES = 100;
  localparam int unsigned BACKEND_WINDOW = 3;

  // Settings
  int unsigned events;
  int unsigned kind;
  bit via_apb;
  bit backend_redirect;
  int unsigned redirect_delay_max;
  bit random_flips;
  int unsigned lookup_wait;
  bit tag_lead;

  initial begin
    events = arg_int("uc_parity_events", 0);
    kind = arg_int("uc_parity_kind", 2);
    via_apb = arg_int("uc_parity_apb", 0) != 0;
    backend_redirect = arg_int("uc_parity_backend", 0) != 0;
    redirect_delay_max = arg_int("uc_parity_redirect_delay_max", 2);
    random_flips = arg_int("uc_flip_permille", 0) != 0;
    lookup_wait = arg_int("uc_parity_lookup_wait", LOOKUP_WAIT);
    tag_lead = arg_int("uc_parity_tag_lead", 0) != 0;
  end

  state_e state;
  longint unsigned state_since;
  bit data_error;
  int unsigned target_set;
  int unsigned target_way;
  int unsigned target_bit;
  bit target_known;
  // Lines with bad parity before an injection, so the injected one is told apart
  bit bad_before[int unsigned];
  bit [VA_W-1:0] target_start;
  lth_ctx_t target_ctx;
  int unsigned started_events;
  int unsigned reported;
  int unsigned lost;
  longint unsigned backend_taken_at = 0;
  // Latest lookup of every set: a tag error makes it miss, and it is the
  // block then fetched again through the I-cache
  bit [VA_W-1:0] last_lookup_start[UC_SETS];
  lth_ctx_t last_lookup_ctx[UC_SETS];
  bit detect_squash = 1'b0;

  // Lookup accepted in the cycle after each block start, to foresee the
  // lookup of the failing set a cycle before it is accepted
  bit [VA_W-1:0] next_lookup_start[bit [VA_W-1:0]];
  bit previous_accept = 1'b0;
  bit [VA_W-1:0] previous_start;
  bit lead_asked = 1'b0;

  function automatic int unsigned set_of(bit [VA_W-1:0] start);
    return 32'(start[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W]);
  endfunction

  // The next lookup accepted is of the armed set, judged from the lookup
  // that followed this one last time or from a request of the set that
  // waits for the u0 ready
  function automatic bit foresees_target(bit accept, bit [VA_W-1:0] start);
    if (!accept) return lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_valid_u0 && set_of(start) == target_set;
    return next_lookup_start.exists(start) && set_of(next_lookup_start[start]) == target_set;
  endfunction

  function automatic void enter(state_e next);
    state = next;
    state_since = tb_cycle;
  endfunction

  function automatic bit same_context(lth_uc_line_view_t view, lth_ctx_t ctx);
    return view.priv == ctx.priv && view.mode == ctx_mode(ctx) && view.asid == ctx.asid;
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

  // Way of a set whose line the lookup will hit, or -1
  function automatic int hitting_way(lth_fetch_req_t req, bit guess, lth_ctx_t ctx);
    int unsigned set;
    set = req.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W];
    if (req.begin_offset != 0 || req.addr_exc != EXC_NONE) return -1;
    for (int unsigned way = 0; way < UC_WAYS; way++) begin
      lth_uc_line_view_t view;
      view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
      if (!view.valid) continue;
      if (!view.tag_parity_ok) return -1;
      if (view.start_va == req.start_va && same_context(view, ctx) && view.data_parity_ok &&
          (guess ? takes_guess(view) : req.pred.end_offset <= view.covered_end))
        return int'(way);
    end
    return -1;
  endfunction

  // The lookup will read the injected line's data
  function automatic bit hits_target(lth_fetch_req_t req, bit guess, lth_ctx_t ctx);
    lth_uc_line_view_t view;
    view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(target_set, target_way);
    if (req.begin_offset != 0 || req.addr_exc != EXC_NONE || !view.valid || !view.tag_parity_ok) return 1'b0;
    return view.start_va == req.start_va && same_context(view, ctx) &&
        (guess ? takes_guess(view) : req.pred.end_offset <= view.covered_end);
  endfunction

  // Any valid way with good parity in the set, or -1
  function automatic int valid_way(int unsigned set);
    int unsigned start;
    start = $urandom % UC_WAYS;
    for (int unsigned step = 0; step < UC_WAYS; step++) begin
      lth_uc_line_view_t view;
      view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, (start + step) % UC_WAYS);
      if (view.valid && view.tag_parity_ok && view.data_parity_ok) return int'((start + step) % UC_WAYS);
    end
    return -1;
  endfunction

  function automatic void note_bad_lines();
    bad_before.delete();
    for (int unsigned set = 0; set < UC_SETS; set++) begin
      for (int unsigned way = 0; way < UC_WAYS; way++) begin
        lth_uc_line_view_t view;
        view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
        if (view.valid && (!view.tag_parity_ok || !view.data_parity_ok)) bad_before[set*UC_WAYS+way] = 1'b1;
      end
    end
  endfunction

  // The line the injection corrupted, found by its parity
  function automatic bit find_injected();
    for (int unsigned set = 0; set < UC_SETS; set++) begin
      for (int unsigned way = 0; way < UC_WAYS; way++) begin
        lth_uc_line_view_t view;
        view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
        if (view.valid && (!view.tag_parity_ok || !view.data_parity_ok) && !bad_before.exists(set*UC_WAYS+way)) begin
          target_set = set;
          target_way = way;
          target_start = view.start_va;
          target_ctx = '{priv: view.priv, mode: view.mode, asid: view.asid};
          target_bit = apb_inject_bit;
          target_known = 1'b1;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A lookup of the set in the write cycle checks the written tag beside
  // it, so the injected line can be found and removed in the cycle the
  // injection reports done. Its report is then already out when the line
  // is looked for.
  function automatic bit found_by_report();
    bit report;
    lth_err_report_t error;
    report = data_error ? lth_tb_top.u_dut.u_uop_cache.uc_ras_data_err_valid
        : lth_tb_top.u_dut.u_uop_cache.uc_ras_tag_err_valid;
    error = data_error ? lth_tb_top.u_dut.u_uop_cache.uc_ras_data_err
        : lth_tb_top.u_dut.u_uop_cache.uc_ras_tag_err;
    if (!report || bad_before.exists(32'(error.location))) return 1'b0;
    target_set = 32'(error.location) / UC_WAYS;
    target_way = 32'(error.location) % UC_WAYS;
    target_start = last_lookup_start[target_set];
    target_ctx = last_lookup_ctx[target_set];
    target_bit = apb_inject_bit;
    target_known = 1'b0;
    return 1'b1;
  endfunction

  localparam int unsigned PATH_LOOKAHEAD = 24;

  function automatic bit on_path(bit [63:0] pc);
    for (int unsigned step = backend_cursor; step < backend_cursor + PATH_LOOKAHEAD && step < trace_steps.size();
         step++) begin
      if (trace_steps[step].pc == pc) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void ask_redirect();
    if (!backend_redirect) return;
    directed_refetch_request = 1'b1;
    directed_refetch_not_before = tb_cycle + random_range(0, redirect_delay_max);
  endfunction

  // An error no lookup found is flipped back, so that the next one is the
  // only error in the array
  function automatic void give_up();
    lth_uc_line_view_t view;
    lost++;
    if (target_known) begin
      view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(target_set, target_way);
      if (view.valid && (data_error ? !view.data_parity_ok : !view.tag_parity_ok)) begin
        if (data_error) lth_tb_top.u_dut.u_uop_cache.backdoor_flip_data(target_set, target_way, target_bit);
        else lth_tb_top.u_dut.u_uop_cache.backdoor_flip_tag(target_set, target_way, target_bit);
      end
    end
    target_known = 1'b0;
    enter(REST);
  endfunction

  function automatic void remember(int unsigned set, int unsigned way);
    lth_uc_line_view_t view;
    view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(set, way);
    target_set = set;
    target_way = way;
    target_start = view.start_va;
    target_ctx = '{priv: view.priv, mode: view.mode, asid: view.asid};
  endfunction

  // Lookups are seen between edges, while u0 still holds them, so a
  // backdoor flip lands before the arrays are read
  always @(negedge clk) begin
    logic accept;
    lth_fetch_req_t req;
    lth_ctx_t ctx;
    bit guess;
    accept = lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_valid_u0 && lth_tb_top.u_dut.u_uop_cache.uc_ftq_req_ready_u0;
    req = lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_u0;
    ctx = lth_tb_top.u_dut.u_uop_cache.recovery_uc_ctx;
    guess = lth_tb_top.u_dut.u_uop_cache.ftq_uc_req_guess_u0;
    if (rst_n && accept) begin
      last_lookup_start[req.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W]] = req.start_va;
      last_lookup_ctx[req.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W]] = ctx;
    end

    // Successor lookups
    if (rst_n && previous_accept) begin
      if (accept) next_lookup_start[previous_start] = req.start_va;
      else next_lookup_start.delete(previous_start);
    end
    previous_accept = rst_n && accept;
    previous_start  = req.start_va;
    if (rst_n && events != 0 && started_events < events) begin
      case (state)
        IDLE: begin
          if (via_apb) begin
            data_error = kind == 2 ? chance(50) : kind == 1;
            apb_inject_array = data_error ? ARRAY_UC_DATA : ARRAY_UC_TAG;
            apb_inject_bit = random_range(0, data_error ? UC_ROW_STORED_W - 1 : UC_TAG_STORED_W - 1);
            apb_inject_request = 1'b1;
            note_bad_lines();
            started_events++;
            enter(WAIT_INJECT);
          end else if (accept) begin
            int way;
            data_error = kind == 2 ? chance(50) : kind == 1;
            way = data_error ? hitting_way(req, guess, ctx)
                : valid_way(req.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W]);
            if (way >= 0) begin
              remember(req.start_va[LINE_OFFSET_W+UC_SET_W-1:LINE_OFFSET_W], way);
              target_bit = random_range(0, data_error ? UC_ROW_STORED_W - 1 : UC_TAG_STORED_W - 1);
              target_known = 1'b1;
              if (data_error) lth_tb_top.u_dut.u_uop_cache.backdoor_flip_data(target_set, target_way, target_bit);
              else lth_tb_top.u_dut.u_uop_cache.backdoor_flip_tag(target_set, target_way, target_bit);
              cover_hit(data_error ? "uc_data_flip_on_lookup" : "uc_tag_flip_on_lookup");
              uc_flip_cycle[target_set] = tb_cycle;
              started_events++;
              ask_redirect();
              enter(WAIT_REPORT);
            end
          end
        end
        WAIT_INJECT: begin
          // An injection that found no write in time is cancelled, so it
          // cannot flip a word later unseen
          if (tb_cycle - state_since > INJECT_WAIT) begin
            apb_inject_cancel = 1'b1;
            give_up();
          end
        end
        FIND: begin
          if (find_injected()) enter(WAIT_LOOKUP);
          else if (found_by_report()) enter(WAIT_REPORT);
          else give_up();
        end
        WAIT_LOOKUP: begin
          if (accept && (data_error ? hits_target(req, guess, ctx) : set_of(req.start_va) == target_set)) begin
            ask_redirect();
            enter(WAIT_REPORT);
          end else if (tag_lead && !data_error && backend_redirect && foresees_target(accept, req.start_va)) begin
            // We ask a cycle before the lookup of the set is accepted,
            // because the squash reaches the micro-op cache a cycle after the
            // redirect is taken and the tag is checked as the lookup leaves u1
            ask_redirect();
            lead_asked = 1'b1;
            cover_hit("uc_tag_lead_redirect");
            enter(WAIT_LEAD);
          end else if (tb_cycle - state_since > lookup_wait) begin
            give_up();
          end
        end
        WAIT_LEAD: begin
          // A lookup of the set later than foreseen asks again
          if (accept && set_of(req.start_va) == target_set) begin
            if (lead_asked) cover_hit("uc_tag_lead_met");
            else ask_redirect();
            enter(WAIT_REPORT);
          end else if (tb_cycle - state_since > lookup_wait) begin
            give_up();
          end
          lead_asked = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Injection done, reports, and the redirect in the detection cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      state = IDLE;
      state_since = tb_cycle;
      target_known = 1'b0;
      uc_recovery_open = 1'b0;
    end else begin
      bit tag_report;
      bit data_report;
      bit squash_now;
      if (lth_tb_top.be_ifu_redirect_valid && lth_tb_top.ifu_be_redirect_ready) backend_taken_at = tb_cycle;
      squash_now = lth_tb_top.u_dut.u_uop_cache.recovery_uc_squash_valid;

      if (state == WAIT_INJECT && lth_tb_top.u_dut.u_uop_cache.uc_ras_inject_done) begin
        cover_hit(data_error ? "uc_data_injected" : "uc_tag_injected");
        // The written word is in the array after this edge
        enter(FIND);
      end

      // A report names the detection of the cycle before
      tag_report  = lth_tb_top.u_dut.u_uop_cache.uc_ras_tag_err_valid;
      data_report = lth_tb_top.u_dut.u_uop_cache.uc_ras_data_err_valid;
      if (tag_report || data_report) begin
        lth_err_report_t report;
        lth_uc_line_view_t view;
        string what;
        bit [63:0] refetched;
        report = tag_report ? lth_tb_top.u_dut.u_uop_cache.uc_ras_tag_err : lth_tb_top.u_dut.u_uop_cache.uc_ras_data_err;
        what = tag_report ? "tag" : "data";
        if (random_flips && state == IDLE) begin
          // Flipped at random by the sweep
          cover_hit("uc_parity_error");
          if ((detect_squash && tb_cycle - 1 - backend_taken_at <= BACKEND_WINDOW) || backend_taken_at + 1 == tb_cycle) begin
            cover_hit("uc_parity_error_with_redirect");
          end
          view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(report.location / UC_WAYS, report.location % UC_WAYS);
          if (view.valid && (!view.tag_parity_ok || !view.data_parity_ok)) begin
            tb_error($sformatf("micro-op cache location %0d still valid after its %s parity report", report.location,
                               what));
          end
        end else if (events == 0 && !random_flips) begin
          // Another part of the testbench plants the errors of this run
        end else if (state != WAIT_REPORT && state != WAIT_LOOKUP && state != WAIT_LEAD) begin
          tb_error($sformatf("micro-op cache %s parity report at location %0d with no error planted", what,
                             report.location));
        end else begin
          if (tag_report == data_error || data_report != data_error) begin
            tb_error($sformatf("micro-op cache %s parity report, a %s error was planted", what,
                               data_error ? "data" : "tag"));
          end
          if (int'(report.location) != target_set * UC_WAYS + target_way || !report.corrected ||
              report.array != (data_error ? ARRAY_UC_DATA : ARRAY_UC_TAG)) begin
            tb_error($sformatf("micro-op cache %s report: class %0d location %0d corrected %0b, expected set %0d way %0d",
                               what, report.array, report.location, report.corrected, target_set, target_way));
          end
          view = lth_tb_top.u_dut.u_uop_cache.backdoor_read_line(target_set, target_way);
          if (view.valid && (!view.tag_parity_ok || !view.data_parity_ok)) begin
            tb_error($sformatf("micro-op cache set %0d way %0d still valid after its %s parity report",
                               target_set, target_way, what));
          end
          reported++;
          target_known = 1'b0;
          cover_hit({"uc_", what, "_parity_error"});
          // Same cycle as a squash at the micro-op cache, from a back-end
          // redirect just taken or from the front end itself
          if (detect_squash) begin
            if (tb_cycle - 1 - backend_taken_at <= BACKEND_WINDOW) cover_hit({"uc_", what, "_error_with_backend_redirect"});
            else cover_hit({"uc_", what, "_error_with_frontend_squash"});
          end
          // Timed only when the correct path is about to fetch the line,
          // which a block the front end squashed as mispredicted may not be
          refetched = data_error ? va_extend(target_start, ctx_mode(target_ctx))
              : va_extend(last_lookup_start[target_set], ctx_mode(last_lookup_ctx[target_set]));
          if (on_path(refetched)) begin
            if (uc_recovery_open) uc_recovery_dropped++;
            uc_recovery_open = 1'b1;
            uc_recovery_start = tb_cycle - 1;
            uc_recovery_pc = refetched;
          end
          enter(REST);
        end
      end
      detect_squash = squash_now;

      if (uc_recovery_open && tb_cycle - uc_recovery_start > UC_RECOVERY_GIVE_UP) begin
        uc_recovery_open = 1'b0;
        uc_recovery_dropped++;
      end
      if (state == WAIT_REPORT && tb_cycle - state_since > REPORT_WAIT) give_up();
      if (state == REST && tb_cycle - state_since > REST_CYCLES && !uc_recovery_open) state = IDLE;
    end
  end

  function automatic void report();
    if (events != 0) begin
      $display("STATS micro-op cache parity: %0d planted, %0d reported, %0d lost before a lookup or report",
               started_events, reported, lost);
    end
  endfunction

endmodule

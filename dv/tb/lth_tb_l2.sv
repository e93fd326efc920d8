// L2 model: line reads from the shared memory, poison and invalidations
module lth_tb_l2
  import lth_pkg::*;
  import lth_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read request and response
    input logic ifu_l2_req_valid,
    input lth_l2_req_t ifu_l2_req,
    output logic l2_ifu_req_ready,
    output logic l2_ifu_resp_valid,
    output lth_l2_resp_t l2_ifu_resp,
    input logic ifu_l2_resp_ready,

    // Invalidation
    output logic l2_ifu_inv_valid,
    output logic [LINE_ADDR_W-1:0] l2_ifu_inv_line,
    input logic ifu_l2_inv_ready,
    input logic ifu_l2_inv_ack,

    // Present an invalidation in the first cycle after reset
    input  logic first_cycle_inv,
    output logic l2_idle
);

  localparam int unsigned RECENT_LINES = 16;

  typedef struct packed {
    bit busy;
    bit [LINE_ADDR_W-1:0] line;
    longint unsigned due;
    bit beat0_sent;
    longint unsigned requested_at;
    bit [LINE_BITS-1:0] data;
    bit [L2_BEATS-1:0] poison;
  } fill_t;

  // Settings
  int unsigned latency;
  int unsigned jitter;
  int unsigned req_ready_pct;
  int unsigned resp_gap_pct;
  int unsigned poison_permille;
  bit poison_first_fill;
  int unsigned inv_permille;
  int unsigned inv_max_outstanding;
  int unsigned inv_ack_bound;
  int unsigned xmod_permille;
  bit read_per_beat;
  int unsigned beat_gap;
  int unsigned store_inv_delay;
  bit measure_inv_ack;
  int unsigned inv_ack_limit;
  int unsigned inv_ack_per_squash;
  int unsigned rewrite_gap_min;
  int unsigned rewrite_gap_max;
  bit rewrite_follow_fill;

  initial begin
    string text;
    latency = arg_int("l2_latency", 20);
    jitter = arg_int("l2_jitter", 0);
    req_ready_pct = arg_int("l2_req_ready_pct", 80);
    resp_gap_pct = arg_int("l2_resp_gap_pct", 10);
    poison_permille = arg_int("l2_poison_permille", 0);
    poison_first_fill = arg_int("l2_poison_first_fill", 0) != 0;
    inv_permille = arg_int("l2_inv_permille", 0);
    inv_max_outstanding = arg_int("l2_inv_max_outstanding", 2);
    inv_ack_bound = arg_int("l2_inv_ack_bound", 200);
    xmod_permille = arg_int("l2_xmod_permille", 0);
    read_per_beat = arg_int("l2_read_per_beat", 0) != 0;
    beat_gap = arg_int("l2_beat_gap", 0);
    store_make_delay = arg_int("l2_store_delay", 1);
    inv_at_commit = arg_int("l2_inv_at_commit", 0) != 0;
    store_inv_delay = arg_int("l2_store_inv_delay", 0);
    measure_inv_ack = arg_int("measure_inv_ack", 0) != 0;
    inv_ack_limit = arg_int("inv_ack_limit", 20);
    inv_ack_per_squash = arg_int("inv_ack_per_squash", 0);
    rewrite_gap_min = arg_int("rewrite_gap_min", 10);
    rewrite_gap_max = arg_int("rewrite_gap_max", 70);
    rewrite_follow_fill = arg_int("rewrite_follow_fill", 0) != 0;
    if ($value$plusargs("rewrite_code=%s", text)) regions_parse(text, "rewrite_code", rewrite_regions);
  end

  // State
  fill_t fills[MSHR_COUNT];
  bit [LINE_ADDR_W-1:0] recent_lines[RECENT_LINES];
  int unsigned recent_count;
  int unsigned recent_next;
  longint unsigned inv_sent_at[$];
  bit [LINE_ADDR_W-1:0] inv_sent_line[$];
  bit [LINE_ADDR_W-1:0] inv_queue[$];
  // Invalidations of stored lines held back by +l2_store_inv_delay
  typedef struct packed {
    bit [LINE_ADDR_W-1:0] line;
    longint unsigned due;
  } delayed_inv_t;
  delayed_inv_t delayed_invs[$];
  bit reset_seen_high;
  int unsigned inv_wait_cycles;
  bit inv_presenting;
  bit inv_first_pending;
  int unsigned l2_requests;

  // Acknowledge time of the invalidation in progress, from the cycle it was
  // taken, with the squashes and back-end redirects since that cycle
  localparam int unsigned STORM_REDIRECTS = 8;
  longint unsigned inv_presented_at;
  longint unsigned inv_taken_presented_at;
  int unsigned inv_squashes;
  int unsigned inv_redirects;
  int unsigned inv_ack_samples;
  longint unsigned inv_ack_sum;
  int unsigned inv_ack_max;
  int unsigned inv_ack_max_squashes;
  int unsigned inv_ack_max_redirects;
  int unsigned inv_request_ack_max;
  int unsigned inv_ack_storm_samples;
  int unsigned inv_ack_storm_max;
  int unsigned inv_ack_calm_max;

  function automatic void inv_ack_sample(longint unsigned taken_at);
    int unsigned took;
    int unsigned squashes;
    int unsigned limit;
    took = int'(tb_cycle - taken_at);
    // A back-end redirect may reach recovery's squash a cycle later, so the
    // larger count is taken
    squashes = inv_squashes > inv_redirects ? inv_squashes : inv_redirects;
    limit = inv_ack_limit + inv_ack_per_squash * squashes;
    inv_ack_samples++;
    inv_ack_sum += took;
    if (took > inv_ack_max) begin
      inv_ack_max = took;
      inv_ack_max_squashes = inv_squashes;
      inv_ack_max_redirects = inv_redirects;
    end
    if (int'(tb_cycle - inv_taken_presented_at) > inv_request_ack_max)
      inv_request_ack_max = int'(tb_cycle - inv_taken_presented_at);
    if (inv_redirects >= STORM_REDIRECTS) begin
      inv_ack_storm_samples++;
      if (took > inv_ack_storm_max) inv_ack_storm_max = took;
      cover_hit("inv_ack_in_redirect_storm");
    end else if (took > inv_ack_calm_max) begin
      inv_ack_calm_max = took;
    end
    if (measure_inv_ack && took > limit) begin
      tb_error($sformatf(
               "L2: invalidation taken at %0d acknowledged after %0d cycles, limit %0d for %0d squashes",
               taken_at,
               took,
               limit,
               squashes
               ));
    end
  endfunction

  function automatic void report_inv_ack();
    if (!measure_inv_ack) return;
    if (inv_ack_samples == 0) begin
      tb_error("L2: no invalidation was acknowledged");
      return;
    end
    $display(
        "MEASURE inv_ack max %0d mean %0.2f samples %0d, request to acknowledge max %0d, in redirect storms max %0d samples %0d, outside them max %0d (limit %0d plus %0d a squash)",
        inv_ack_max, real'(inv_ack_sum) / real'(inv_ack_samples), inv_ack_samples,
        inv_request_ack_max, inv_ack_storm_max, inv_ack_storm_samples, inv_ack_calm_max,
        inv_ack_limit, inv_ack_per_squash);
    $display(
        "STATS worst invalidation acknowledge: %0d squashes, %0d back-end redirects while it was in progress",
        inv_ack_max_squashes, inv_ack_max_redirects);
  endfunction

  // Another agent rewrites a code line far ahead of the correct path with
  // garbage, then puts it back; both writes are followed by an invalidation,
  // so a front end that keeps the garbage after the second acknowledge
  // delivers it when the program gets there
  localparam int unsigned XMOD_DISTANCE = 1500;
  bit xmod_active;
  longint unsigned xmod_restore_at;
  bit [LINE_ADDR_W-1:0] xmod_line;
  bit [LINE_BITS-1:0] xmod_saved;

  function automatic void write_line(bit [LINE_ADDR_W-1:0] line, bit [LINE_BITS-1:0] data);
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      mem_write_byte({line, LINE_OFFSET_W'(index)}, data[8*index+:8]);
    end
  endfunction

  function automatic void cross_modify();
    int unsigned target;
    int first_allowed;
    bit [PA_W-1:0] paddr;
    bit ok;
    if (xmod_active) begin
      if (tb_cycle < xmod_restore_at) return;
      write_line(xmod_line, xmod_saved);
      inv_queue.push_back(xmod_line);
      xmod_active = 1'b0;
      xmod_window = 1'b0;
      cover_hit("cross_modified_line_restored");
      return;
    end
    if (!chance_permille(xmod_permille)) return;
    if (backend_cursor + XMOD_DISTANCE >= trace_steps.size()) return;
    // First step far enough ahead whose line the recent path has not used
    first_allowed = int'(backend_cursor) - 500;
    target = random_range(backend_cursor + XMOD_DISTANCE, backend_cursor + 2 * XMOD_DISTANCE);
    while (target < trace_steps.size() && trace_previous_use[target] >= first_allowed) target++;
    if (target >= trace_steps.size()) return;
    paddr = fetch_paddr(trace_steps[target].pc, step_ctx(target), ok);
    if (!ok) return;
    if (line_used(
            paddr[PA_W-1:LINE_OFFSET_W],
            (backend_cursor > 500) ? backend_cursor - 500 : 0,
            target - 1
        ))
      return;
    xmod_line  = paddr[PA_W-1:LINE_OFFSET_W];
    xmod_saved = mem_read_line(xmod_line);
    write_line(xmod_line, ~xmod_saved);
    inv_queue.push_back(xmod_line);
    xmod_active = 1'b1;
    xmod_window = 1'b1;
    xmod_pc = trace_steps[target].pc;
    xmod_ctx = step_ctx(target);
    xmod_restore_at = tb_cycle + random_range(20, 200);
    cover_hit("cross_modified_line");
  endfunction
  int unsigned l2_invalidations;

  // The streaming loop's line, rewritten with its bytes inverted and put back
  bit [LINE_BITS-1:0] xmod_stream_saved;
  bit xmod_stream_inv_pending = 1'b0;

  function automatic void cross_modify_stream();
    case (xmod_stream_request)
      XMOD_STREAM_REWRITE: begin
        xmod_stream_saved = mem_read_line(xmod_stream_line);
        write_line(xmod_stream_line, ~xmod_stream_saved);
        inv_queue.push_back(xmod_stream_line);
        xmod_stream_inv_pending = 1'b1;
        cover_hit("xmod_stream_rewritten");
      end
      XMOD_STREAM_RESTORE: begin
        write_line(xmod_stream_line, xmod_stream_saved);
        inv_queue.push_back(xmod_stream_line);
      end
      default: ;
    endcase
    xmod_stream_request = XMOD_STREAM_IDLE;
  endfunction

  // Another agent rewrites the functions in +rewrite_code every
  // +rewrite_gap_min to +rewrite_gap_max cycles. It gives a run of
  // instructions of one function new random bits of the same size, none of them a branch
  // or a memory access, so the commit trace still holds, and invalidates
  // every line it touched in the next cycle.
  typedef struct packed {
    bit [PA_W-1:0] paddr;
    bit rvc;
    int unsigned group;
  } rewrite_slot_t;
  rewrite_slot_t rewrite_slots[$];
  int unsigned rewrite_groups = 0;
  bit rewrite_parsed = 1'b0;
  longint unsigned rewrite_next_at = 0;
  // Latest fill of a rewritten line, which +rewrite_follow_fill aims the
  // next rewrite at while fetch may still be reading it
  localparam int unsigned FOLLOW_WINDOW = 40;
  bit rewrite_filled_valid = 1'b0;
  bit [LINE_ADDR_W-1:0] rewrite_filled_line;
  longint unsigned rewrite_filled_at;

  // Instruction boundaries from the image: a run of nonzero halfwords is a
  // function and its branch or jump ends it
  function automatic void rewrite_parse_slots();
    bit [PA_W-1:0] paddr;
    bit [31:0] raw;
    bit rvc;
    bit in_group;
    lth_decoded_t decoded;
    lth_exc_e exc;
    rewrite_parsed = 1'b1;
    foreach (rewrite_regions[region]) begin
      paddr = rewrite_regions[region].low;
      in_group = 1'b0;
      while (paddr < rewrite_regions[region].high) begin
        raw = {mem_read_byte(paddr + 3), mem_read_byte(paddr + 2), mem_read_byte(paddr + 1),
               mem_read_byte(paddr)};
        if (raw[15:0] == 0) begin
          if (in_group) rewrite_groups++;
          in_group = 1'b0;
          paddr += 2;
          continue;
        end
        rvc = raw[1:0] != 2'b11;
        if (rvc) raw[31:16] = '0;
        lth_ref_model_pkg::ref_decode(raw, rvc, decoded, exc);
        if (br_type_of(raw, rvc) != BR_NONE || exc != EXC_NONE) begin
          if (in_group) rewrite_groups++;
          in_group = 1'b0;
        end else begin
          // An instruction across two lines keeps its bits, because the two
          // lines are invalidated one after the other and a fetch between
          // the acknowledges may join halves of two versions
          if (rvc || paddr[LINE_OFFSET_W-1:1] != '1)
            rewrite_slots.push_back('{paddr: paddr, rvc: rvc, group: rewrite_groups});
          in_group = 1'b1;
        end
        paddr += rvc ? 2 : 4;
      end
      if (in_group) rewrite_groups++;
    end
    if (rewrite_slots.size() == 0) tb_error("L2: no instruction to rewrite in +rewrite_code");
  endfunction

  localparam bit [4:0] SCRATCH_REGS[7] = '{5'd5, 5'd6, 5'd7, 5'd28, 5'd29, 5'd30, 5'd31};

  // Random register-only instruction that writes a temporary register
  function automatic bit [31:0] rewrite_random_inst(bit rvc);
    bit [31:0] raw;
    bit [4:0] rd;
    bit [4:0] rs1;
    bit [4:0] rs2;
    bit [5:0] imm;
    bit [2:0] funct3;
    lth_decoded_t decoded;
    lth_exc_e exc;
    do begin
      rd = SCRATCH_REGS[$urandom%7];
      rs1 = 5'($urandom);
      rs2 = 5'($urandom % 31 + 1);
      imm = 6'($urandom % 63 + 1);
      raw = '0;
      if (rvc) begin
        case ($urandom % 6)
          0: raw[15:0] = {3'b000, imm[5], rd, imm[4:0], 2'b01};
          1: raw[15:0] = {3'b010, imm[5], rd, imm[4:0], 2'b01};
          2: raw[15:0] = {4'b1000, rd, rs2, 2'b10};
          3: raw[15:0] = {4'b1001, rd, rs2, 2'b10};
          4: raw[15:0] = {3'b000, imm[5], rd, imm[4:0], 2'b10};
          default: raw[15:0] = {3'b001, imm[5], rd, imm[4:0], 2'b01};
        endcase
      end else begin
        funct3 = 3'($urandom);
        case ($urandom % 4)
          0: begin
            if (funct3 inside {3'd1, 3'd5}) funct3 = 3'd0;
            raw = {12'($urandom), rs1, funct3, rd, 7'b0010011};
          end
          1: begin
            raw = {7'b0000000, rs2, rs1, funct3, rd, 7'b0110011};
            if (funct3 inside {3'd0, 3'd5} && $urandom % 2 == 1) raw[30] = 1'b1;
          end
          2: raw = {20'($urandom), rd, 7'b0110111};
          default: raw = {1'b0, 1'($urandom), 5'b00000, rs2, rs1, 3'b000, rd, 7'b0111011};
        endcase
      end
      lth_ref_model_pkg::ref_decode(raw, rvc, decoded, exc);
    end while (exc != EXC_NONE || br_type_of(raw, rvc) != BR_NONE);
    return raw;
  endfunction

  function automatic void rewrite_code();
    int unsigned group;
    bit [31:0] raw;
    bit [31:0] old;
    bit [LINE_ADDR_W-1:0] lines[$];
    bit [LINE_ADDR_W-1:0] line;
    int unsigned members[$];
    int unsigned count;
    int unsigned first;
    int aim;
    int unsigned aim_member;
    rewrite_slot_t slot;
    if (rewrite_regions.size() == 0 || tb_cycle < rewrite_next_at) return;
    rewrite_next_at = tb_cycle + random_range(rewrite_gap_min, rewrite_gap_max);
    if (!rewrite_parsed) begin
      rewrite_parse_slots();
      return;
    end
    if (rewrite_groups == 0) return;
    // A run of 1 to all instructions of one function, with
    // +rewrite_follow_fill one that touches the line filled last
    aim = -1;
    if (rewrite_follow_fill && rewrite_filled_valid && tb_cycle <= rewrite_filled_at + FOLLOW_WINDOW) begin
      foreach (rewrite_slots[i]) begin
        if (rewrite_slots[i].paddr[PA_W-1:LINE_OFFSET_W] == rewrite_filled_line && (aim < 0 || $urandom % 2 == 0))
          aim = i;
      end
    end
    group = (aim >= 0) ? rewrite_slots[aim].group : $urandom % rewrite_groups;
    members.delete();
    foreach (rewrite_slots[i]) begin
      if (rewrite_slots[i].group == group) begin
        if (i == aim) aim_member = members.size();
        members.push_back(i);
      end
    end
    if (members.size() == 0) return;
    count = random_range(1, members.size());
    if (aim >= 0) begin
      first = random_range(aim_member >= count ? aim_member - count + 1 : 0,
                           aim_member < members.size() - count ? aim_member : members.size() - count);
      rewrite_filled_valid = 1'b0;
      cover_hit("code_rewritten_after_fill");
    end else begin
      first = $urandom % (members.size() - count + 1);
    end
    for (int member = first; member < first + count; member++) begin
      slot = rewrite_slots[members[member]];
      old = {mem_read_byte(slot.paddr + 3), mem_read_byte(slot.paddr + 2), mem_read_byte(slot.paddr + 1),
             mem_read_byte(slot.paddr)};
      do raw = rewrite_random_inst(slot.rvc);
      while (raw[15:0] == old[15:0] && (slot.rvc || raw[31:16] == old[31:16]));
      for (int half = 0; half < (slot.rvc ? 1 : 2); half++) begin
        rewrite_parcel(slot.paddr + PA_W'(2 * half), raw[16*half+:16]);
        line = PA_W'(slot.paddr + PA_W'(2 * half)) >> LINE_OFFSET_W;
        if (!(line inside {lines})) lines.push_back(line);
      end
    end
    foreach (lines[i]) inv_queue.push_back(lines[i]);
    cover_hit("code_rewritten");
  endfunction

  // A fill is installed unless poisoned, or marked by an invalidation of its
  // line or a fence.i taken while it was outstanding; a tie counts as marked
  function automatic bit fill_installs(fill_t fill);
    if (fill.poison != 0 || fence_i_at >= fill.requested_at) return 1'b0;
    return !(line_inv_at.exists(fill.line) && line_inv_at[fill.line] >= fill.requested_at);
  endfunction

  function automatic int unsigned busy_count();
    int unsigned count = 0;
    for (int m = 0; m < MSHR_COUNT; m++) count += fills[m].busy;
    return count;
  endfunction

  function automatic bit [LINE_ADDR_W-1:0] random_line();
    int unsigned choice;
    choice = $urandom % 10;
    // A line being filled races its fill
    if (choice < 3) begin
      for (int m = 0; m < MSHR_COUNT; m++) begin
        if (fills[m].busy) begin
          cover_hit("inv_during_fill");
          return fills[m].line;
        end
      end
    end
    if (recent_count != 0 && choice < 9) return recent_lines[$urandom%recent_count];
    return LINE_ADDR_W'(42'h200_0000 + ($urandom % 32768));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHR_COUNT; m++) fills[m] = '0;
      l2_filled_once.delete();
      residency_reset();
      recent_count = 0;
      recent_next  = 0;
      inv_sent_at.delete();
      inv_sent_line.delete();
      inv_queue.delete();
      delayed_invs.delete();
      early_inv_lines.delete();
      reset_seen_high = 1'b0;
      inv_wait_cycles = 0;
      inv_presenting = 1'b0;
      inv_first_pending = 1'b0;
      inv_squashes = 0;
      inv_redirects = 0;
      xmod_active = 1'b0;
      xmod_window = 1'b0;
      l2_fills_outstanding = 0;
      l2_idle <= 1'b1;
      l2_ifu_req_ready <= 1'b0;
      l2_ifu_resp_valid <= 1'b0;
      l2_ifu_resp <= '0;
      l2_ifu_inv_valid <= 1'b0;
      l2_ifu_inv_line <= '0;
    end else begin
      // Response channel is always ready out of reset
      if (l2_ifu_resp_valid && !ifu_l2_resp_ready) begin
        tb_error("L2: response presented while ifu_l2_resp_ready is low");
      end

      // Request taken
      if (ifu_l2_req_valid && l2_ifu_req_ready) begin
        l2_requests++;
        if (fills[ifu_l2_req.mshr].busy) begin
          tb_error($sformatf("L2: request on MSHR %0d while it is outstanding", ifu_l2_req.mshr));
        end
        for (int m = 0; m < MSHR_COUNT; m++) begin
          if (fills[m].busy && fills[m].line == ifu_l2_req.line_addr)
            cover_hit("l2_fresh_request_same_line");
        end
        if (xmod_active && ifu_l2_req.line_addr == xmod_line)
          cover_hit("cross_modified_line_fetched");
        fills[ifu_l2_req.mshr].busy = 1'b1;
        fills[ifu_l2_req.mshr].line = ifu_l2_req.line_addr;
        fills[ifu_l2_req.mshr].due = tb_cycle + latency + ($urandom % (jitter + 1));
        fills[ifu_l2_req.mshr].beat0_sent = 1'b0;
        fills[ifu_l2_req.mshr].requested_at = tb_cycle;
        recent_lines[recent_next] = ifu_l2_req.line_addr;
        recent_next = (recent_next + 1) % RECENT_LINES;
        if (recent_count < RECENT_LINES) recent_count++;
      end

      // Next response beat: any due MSHR, so beats of different MSHRs interleave
      if (!l2_ifu_resp_valid || ifu_l2_resp_ready) begin
        int unsigned start;
        int chosen;
        l2_ifu_resp_valid <= 1'b0;
        chosen = -1;
        start  = $urandom % MSHR_COUNT;
        if (!chance(resp_gap_pct)) begin
          for (int step = 0; step < MSHR_COUNT; step++) begin
            int m;
            m = (start + step) % MSHR_COUNT;
            if (chosen < 0 && fills[m].busy && fills[m].due <= tb_cycle) chosen = m;
          end
        end
        if (chosen >= 0) begin
          lth_l2_resp_t beat;
          if (!fills[chosen].beat0_sent) begin
            // Data is read when the first beat leaves
            fills[chosen].data   = mem_read_line(fills[chosen].line);
            fills[chosen].poison = '0;
            if (poison_first_fill && !l2_filled_once.exists(fills[chosen].line)) begin
              fills[chosen].poison[$urandom%L2_BEATS] = 1'b1;
            end
            if (poison_next_fill.exists(fills[chosen].line)) begin
              fills[chosen].poison |= poison_next_fill[fills[chosen].line];
              poison_next_fill.delete(fills[chosen].line);
            end
            for (int b = 0; b < L2_BEATS; b++) begin
              if (chance_permille(poison_permille)) fills[chosen].poison[b] = 1'b1;
            end
            l2_filled_once[fills[chosen].line] = 1'b1;
            if (fills[chosen].poison != 0) begin
              if (poisoned_beats.exists(fills[chosen].line)) begin
                poisoned_beats[fills[chosen].line] |= fills[chosen].poison;
              end else begin
                poisoned_beats[fills[chosen].line] = fills[chosen].poison;
              end
              cover_hit("l2_poisoned_fill");
            end
          end
          // With +l2_read_per_beat the second half is read when its beat
          // leaves, so a store in between gives a line of two versions
          if (read_per_beat && fills[chosen].beat0_sent) begin
            bit [LINE_BITS-1:0] now;
            now = mem_read_line(fills[chosen].line);
            if (now[LINE_BITS-1:L2_BEAT_BITS] != fills[chosen].data[LINE_BITS-1:L2_BEAT_BITS]) begin
              fills[chosen].data[LINE_BITS-1:L2_BEAT_BITS] = now[LINE_BITS-1:L2_BEAT_BITS];
              mixed_fill_at[fills[chosen].line] = tb_cycle;
              cover_hit("l2_fill_of_two_versions");
            end
          end
          beat.beat   = fills[chosen].beat0_sent;
          beat.mshr   = MSHR_IDX_W'(chosen);
          beat.poison = fills[chosen].poison[beat.beat];
          beat.data   = fills[chosen].data[L2_BEAT_BITS*beat.beat+:L2_BEAT_BITS];
          // Poisoned data is garbage, so a consumer that ignores poison shows up
          if (beat.poison) beat.data = ~beat.data;
          l2_ifu_resp_valid <= 1'b1;
          l2_ifu_resp <= beat;
          if (fills[chosen].beat0_sent) begin
            fills[chosen].busy = 1'b0;
            if (rewrite_covers({fills[chosen].line, LINE_OFFSET_W'(0)})) begin
              rewrite_filled_valid = 1'b1;
              rewrite_filled_line = fills[chosen].line;
              rewrite_filled_at = tb_cycle;
            end
            if (fill_installs(fills[chosen])) line_filled_at[fills[chosen].line] = tb_cycle + 1;
          end
          if (!fills[chosen].beat0_sent) fills[chosen].due = tb_cycle + beat_gap;
          fills[chosen].beat0_sent = 1'b1;
        end
      end
      l2_fills_outstanding = busy_count();

      l2_ifu_req_ready <= chance(req_ready_pct);

      // Invalidations: stores first, then random ones
      make_stores();
      while (early_inv_lines.size() != 0) inv_queue.push_back(early_inv_lines.pop_front());
      while (store_inv_lines.size() != 0) begin
        delayed_invs.push_back('{line: store_inv_lines.pop_front(), due: tb_cycle + store_inv_delay});
      end
      while (delayed_invs.size() != 0 && delayed_invs[0].due <= tb_cycle) begin
        inv_queue.push_back(delayed_invs.pop_front().line);
      end
      cross_modify();
      cross_modify_stream();
      rewrite_code();
      if (first_cycle_inv && !reset_seen_high) begin
        inv_queue.push_front(random_line());
        inv_first_pending = 1'b1;
      end else if (inv_queue.size() == 0 && chance_permille(inv_permille))
        inv_queue.push_back(random_line());
      reset_seen_high = 1'b1;

      if (l2_ifu_inv_valid && ifu_l2_inv_ready) begin
        line_inv_at[l2_ifu_inv_line] = tb_cycle;
        if (xmod_stream_inv_pending && l2_ifu_inv_line == xmod_stream_line) begin
          xmod_stream_inv_pending = 1'b0;
          if (uc_taken_start.exists(xmod_stream_start) && tb_cycle - uc_taken_start[xmod_stream_start] < 20)
            cover_hit("xmod_inv_while_loop_streams");
        end
        inv_sent_at.push_back(tb_cycle);
        inv_sent_line.push_back(l2_ifu_inv_line);
        inv_taken_presented_at = inv_presented_at;
        inv_squashes = 0;
        inv_redirects = 0;
        l2_invalidations++;
        if (inv_first_pending) cover_hit("first_cycle_inv_taken");
        inv_first_pending = 1'b0;
        inv_wait_cycles   = 0;
      end else if (l2_ifu_inv_valid) begin
        inv_wait_cycles++;
        if (inv_wait_cycles == inv_ack_bound) begin
          tb_error($sformatf(
                   "L2: invalidation held %0d cycles without ifu_l2_inv_ready", inv_ack_bound));
        end
        if (inv_first_pending && inv_wait_cycles > 3) begin
          tb_error(
              "L2: invalidation presented in the first cycle after reset not taken within 3 cycles");
          inv_first_pending = 1'b0;
        end
      end
      if (ifu_l2_inv_ack) begin
        if (inv_sent_at.size() == 0) tb_error("L2: invalidation acknowledge with none outstanding");
        else inv_ack_sample(inv_sent_at[0]);
        if (inv_sent_at.size() != 0 && inv_sent_line.size() != 0) begin
          rewrite_ack(inv_sent_line[0], inv_sent_at[0]);
          line_acked_at[inv_sent_line.pop_front()] = inv_sent_at.pop_front();
        end
        latest_ack_at = tb_cycle;
      end
      if (inv_sent_at.size() != 0 && tb_cycle - inv_sent_at[0] > inv_ack_bound) begin
        tb_error($sformatf(
                 "L2: invalidation taken at %0d not acknowledged within %0d cycles",
                 inv_sent_at[0],
                 inv_ack_bound
                 ));
        void'(inv_sent_at.pop_front());
        if (inv_sent_line.size() != 0) void'(inv_sent_line.pop_front());
      end
      if (inv_sent_at.size() != 0) begin
`ifndef LTH_TB_PORTS_ONLY
        if (lth_tb_top.u_dut.recovery_all_squash_valid) inv_squashes++;
`endif
        if (lth_tb_top.be_ifu_redirect_valid && lth_tb_top.ifu_be_redirect_ready) inv_redirects++;
      end
      if (!l2_ifu_inv_valid || ifu_l2_inv_ready) begin
        inv_presenting = inv_queue.size() != 0 && inv_sent_at.size() < inv_max_outstanding;
        if (inv_presenting) inv_presented_at = tb_cycle + 1;
        l2_ifu_inv_valid <= inv_presenting;
        if (inv_presenting) l2_ifu_inv_line <= inv_queue.pop_front();
      end
      l2_idle <= inv_sent_at.size() == 0 && inv_queue.size() == 0 && store_inv_lines.size() == 0
          && delayed_invs.size() == 0 && early_inv_lines.size() == 0
          && committed_stores.size() == 0
          && !inv_presenting && !xmod_active;
    end
  end

endmodule

// Testbench for lth_uop_queue with a block source, a model FTQ address table
// and a reference queue

// Loop indices and random words are wider than the parts the helpers use
/* verilator lint_off UNUSEDSIGNAL */
module tb_lth_uop_queue;
  import lth_pkg::*;

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned WATCHDOG_CYCLES = 3000;
  localparam int unsigned MAX_BLOCKS_IN_FLIGHT = 24;
  localparam int unsigned ENTRY_W = $bits(lth_uq_entry_t);

  typedef struct {
    lth_uq_entry_t entry;
    bit parity_bad;
    bit ftq_bad;
    bit in_lanes;
    bit formed_end;
    bit formed_taken;
    bit counted;
    int slot;
  } ref_item_t;

  typedef enum int {
    REQ_NONE,
    REQ_RESTART,
    REQ_FTQ_ERROR
  } req_e;

  typedef enum int {
    COV_FULL,
    COV_WRITE_INTO_EMPTY,
    COV_GROUP_SPANS_BLOCKS,
    COV_EIGHT_IN_BLOCK,
    COV_SQUASH_OUTPUT_PART,
    COV_SQUASH_ALL,
    COV_SQUASH_WHILE_STALLED,
    COV_REFETCH,
    COV_TRUNCATE,
    COV_DELIVERY_ONLY,
    COV_CONTEXT_CHANGE,
    COV_FAULT_BLOCK,
    COV_TAKEN_END,
    COV_PC_LOW_CARRY,
    COV_PC_SIGN_CARRY,
    COV_BARE_PC,
    COV_SIX_TAKEN,
    COV_RESET_MID_TRAFFIC,
    COV_FIRST_CYCLE_WRITE,
    COV_PARITY_INJECT,
    COV_PARITY_BACKDOOR,
    COV_INJECT_PAST_WORD,
    COV_DISCARD_KEEPS_LANES,
    COV_DISCARD_AT_LANE0,
    COV_FTQ_ERROR_START,
    COV_FTQ_ERROR_INSIDE,
    COV_FTQ_ERROR_IDLE_LANE,
    COV_RESTART_PC_CHECKED,
    COV_PRIOR_COUNT_CHECKED,
    COV_STALE_END_FORMED_AGAIN,
    COV_COUNTED_END_FORMED_AGAIN,
    COV_CUT_END_MARKED,
    COV_EXTEND_ACROSS_END,
    COV_CACHE_BLOCK_WAITED,
    COV_CACHE_BLOCK_SQUASHED,
    COV_EXTENDED_END_WRITTEN,
    COV_CUT_ACROSS_WRITTEN,
    COV_CUT_ACROSS_MARKED,
    COV_CORRECTION_KEEPS_LANE,
    COV_COUNT
  } cov_e;

  typedef enum int {
    DIRECTED_NONE,
    DIRECTED_TWO_CUTS,
    DIRECTED_STALE_END,
    DIRECTED_COUNTED_END,
    DIRECTED_CUT_END,
    DIRECTED_EXTEND_ACROSS,
    DIRECTED_CACHE_WAITS,
    DIRECTED_CACHE_SQUASHED,
    DIRECTED_EXTENDED_END,
    DIRECTED_CUT_ACROSS
  } directed_e;

  // Targets of the two cuts at one point
  localparam logic [VA_W-1:0] FIRST_CUT_TARGET = 48'ha9b0_6cf5_7878;
  localparam logic [VA_W-1:0] SECOND_CUT_TARGET = 48'h3460_866a_c9c0;

  logic clk;
  logic rst_n;

  lth_ctx_t ctx;
  logic squash_valid;
  bit squash_refetch;
  logic cut_pred_valid;
  lth_block_pred_t cut_pred;
  lth_squash_t squash;
  logic [DECODE_WIDTH-1:0] decode_valid;
  lth_uq_entry_t [DECODE_WIDTH-1:0] decode_entry;
  logic decode_ready;
  logic [UC_WIDTH-1:0] uc_valid;
  lth_uq_entry_t [UC_WIDTH-1:0] uc_entry;
  logic uc_ready;
  logic [FTQ_IDX_W-1:0] addr_idx[RENAME_WIDTH];
  lth_ftq_addr_t addr[RENAME_WIDTH];
  logic [XLEN-1:0] fault_pc;
  logic restart_valid;
  lth_fetch_pos_t restart_pos;
  logic [RENAME_WIDTH-1:0] rename_valid;
  lth_uop_t [RENAME_WIDTH-1:0] rename_uop;
  logic rename_ready;
  lth_inject_t inject;
  logic predict_valid;
  logic [XLEN-1:0] predict_va;
  logic uq_restart_request;
  lth_block_prior_t restart_prior;
  logic [VA_W-1:0] uq_restart_va;
  logic ftq_error_request;
  logic [XLEN-1:0] ftq_error_pc;
  logic ras_err_valid;
  lth_err_report_t ras_err;
  logic inject_done;

  // Reference queue and statistics
  ref_item_t ref_queue[$];
  int cov[COV_COUNT];
  bit trace;
  lth_fetch_pos_t ref_restart;
  logic [XLEN-1:0] ref_restart_pc;
  bit ref_restart_pc_known;
  int ref_prior_count;
  bit ref_prior_known;
  req_e ref_request;
  int ref_reports_due;
  int ref_report_deadline;
  int ref_report_location;
  bit inject_armed;
  bit inject_written;
  int inject_deadline;
  logic [9:0] inject_bit;
  int inject_rename_hold;
  logic [6:0] head_at_start;
  bit ref_ready;
  bit ref_inject_seen;
  bit ref_inject_pending;
  int errors;
  int cycle;
  int idle_cycles;
  directed_e directed;
  int directed_step;
  int ref_lane_limit;

  lth_uop_queue u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .recovery_uq_ctx            (ctx),
      .recovery_uq_squash_valid   (squash_valid),
      .recovery_uq_squash         (squash),
      .recovery_uq_continue       (squash_refetch),
      .recovery_uq_cut_pred_valid (cut_pred_valid),
      .recovery_uq_cut_taken      (cut_pred.taken),
      .recovery_uq_cut_next_va    (cut_pred.next_va),
      .decode_uq_valid_d1         (decode_valid),
      .decode_uq_entry_d1         (decode_entry),
      .uq_decode_ready_d1         (decode_ready),
      .uc_uq_valid_u2             (uc_valid),
      .uc_uq_entry_u2             (uc_entry),
      .uq_uc_ready_u2             (uc_ready),
      .uq_ftq_addr_idx_q          (addr_idx),
      .ftq_uq_addr_q              (addr),
      .ftq_uq_fault_pc            (fault_pc),
      .uq_recovery_restart_valid  (uq_restart_request),
      .uq_recovery_restart_pos    (restart_pos),
      .uq_rename_valid            (rename_valid),
      .uq_rename_uop              (rename_uop),
      .rename_uq_ready            (rename_ready),
      .recovery_uq_restart_valid  (predict_valid),
      .recovery_uq_restart_va     (predict_va),
      .recovery_uq_cut_end        (squash_valid && !squash.delivery_only && !squash_refetch),
      .uq_recovery_restart_prior  (restart_prior),
      .uq_recovery_restart_va     (uq_restart_va),
      .uq_recovery_ftq_error_valid(ftq_error_request),
      .uq_recovery_ftq_error_pc   (ftq_error_pc),
      .ras_uq_inject              (inject),
      .uq_ras_err_valid           (ras_err_valid),
      .uq_ras_err                 (ras_err),
      .uq_ras_inject_done         (inject_done)
  );

  assign restart_valid = uq_restart_request;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model FTQ address table, read combinationally like the real one
  // ---------------------------------------------------------------------------

  lth_ftq_addr_t ftq_table[FTQ_DEPTH];

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      addr[k] = ftq_table[addr_idx[k]];
    end
  end

  // ---------------------------------------------------------------------------
  // Block source: blocks in FTQ order, handed over up to four a cycle
  // ---------------------------------------------------------------------------

  lth_uq_entry_t source[$];
  lth_ftq_ptr_t gen_ptr;
  logic [BLOCK_OFFSET_W-1:0] gen_offset;
  int gen_left;
  int gen_count;
  bit gen_in_block;
  bit gen_stopped;
  bit gen_fault_next;
  int source_rate;
  int rename_rate;

  function automatic logic [VA_W-1:0] random_va();
    int pick;
    pick = $urandom_range(9);
    case (pick)
      0: return {VA_W{1'b1}} - VA_W'($urandom_range(40));
      1: return {1'b0, {(VA_W - 1) {1'b1}}} - VA_W'($urandom_range(40));
      2: return {1'b1, {(VA_W - 1) {1'b0}}} + VA_W'($urandom_range(8));
      default: return {16'($urandom), 32'($urandom)} & ~VA_W'(1);
    endcase
  endfunction

  function automatic lth_uq_entry_t random_uop();
    lth_uq_entry_t e;
    logic [ENTRY_W-1:0] bits;
    for (int w = 0; w < ENTRY_W; w += 32) bits[w+:32] = $urandom;
    e = bits;
    e.rvc = ($urandom_range(1) == 1);
    if (e.rvc) e.raw[INST_W-1:HALF_W] = '0;
    e.end_of_block = 1'b0;
    e.exc = EXC_NONE;
    e.exc_second_half = 1'b0;
    return e;
  endfunction

  // Starts a new block in the model FTQ
  task automatic start_block(bit fault_block);
    ftq_table[gen_ptr.idx].start_va = random_va();
    ftq_table[gen_ptr.idx].taken = ($urandom_range(2) == 0);
    ftq_table[gen_ptr.idx].next_va = random_va();
    ftq_table[gen_ptr.idx].addr_fault = fault_block;
    ftq_table[gen_ptr.idx].error = 1'b0;
    ftq_table[gen_ptr.idx].end_offset = '1;
    gen_offset = '0;
    gen_left = fault_block ? 1 : (($urandom_range(3) == 0) ? 8 : $urandom_range(8, 1));
    gen_in_block = 1;
    gen_count = 0;
  endtask

  function automatic lth_fetch_pos_t oldest_pos();
    if (ref_queue.size() != 0) return ref_queue[0].entry.pos;
    return source[0].pos;
  endfunction

  function automatic lth_ftq_ptr_t oldest_in_flight();
    if (ref_queue.size() != 0) return ref_queue[0].entry.pos.ptr;
    if (source.size() != 0) return source[0].pos.ptr;
    return gen_ptr;
  endfunction

  // Adds micro-ops to the source while the FTQ would have room
  task automatic generate_uops();
    while (!gen_stopped && source.size() < 16) begin
      lth_uq_entry_t e;
      lth_ftq_ptr_t  distance;
      if (!gen_in_block) begin
        distance = gen_ptr - oldest_in_flight();
        if (32'(distance) >= MAX_BLOCKS_IN_FLIGHT) break;
        start_block(gen_fault_next);
        if (gen_fault_next) cov[COV_FAULT_BLOCK]++;
      end
      e = random_uop();
      e.pos.ptr = gen_ptr;
      e.pos.offset = gen_offset;
      gen_left--;
      gen_count++;
      if (ftq_table[gen_ptr.idx].addr_fault) begin
        e.exc = ($urandom_range(1) == 1) ? EXC_PAGE_FAULT : EXC_ACCESS_FAULT;
        e.dec = '0;
      end else if ($urandom_range(49) == 0) begin
        e.exc = lth_exc_e'($urandom_range(3, 1));
        e.exc_second_half = !e.rvc && (e.exc != EXC_ILLEGAL) && ($urandom_range(1) == 1);
      end
      gen_offset = gen_offset + (e.rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
      if (gen_left == 0 || e.exc != EXC_NONE || gen_offset > BLOCK_OFFSET_W'(30)) begin
        e.end_of_block = 1'b1;
        ftq_table[gen_ptr.idx].end_offset = gen_offset;
        gen_in_block = 0;
        if (gen_count == BLOCK_MAX_INSTS) cov[COV_EIGHT_IN_BLOCK]++;
        gen_ptr = gen_ptr + 1'b1;
        if (ftq_table[e.pos.ptr.idx].addr_fault) begin
          gen_stopped = 1;
          gen_fault_next = 0;
        end
      end
      source.push_back(e);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------


  function automatic logic [XLEN-1:0] expected_pc(lth_uq_entry_t e, lth_ftq_addr_t a,
                                                  lth_satp_mode_e mode);
    if (a.addr_fault) return fault_pc;
    return va_extend(a.start_va, mode) + XLEN'(e.pos.offset);
  endfunction

  function automatic lth_uop_t expected_uop(lth_uq_entry_t e);
    lth_uop_t u;
    lth_ftq_addr_t a;
    lth_satp_mode_e mode;
    bit across;
    a = ftq_table[e.pos.ptr.idx];
    mode = ctx_mode(ctx);
    u.pc = expected_pc(e, a, mode);
    u.ftq_idx = e.pos.ptr.idx;
    u.offset = e.pos.offset;
    u.rvc = e.rvc;
    u.raw = e.raw;
    // The end comes from the FTQ entry, except on a faulting micro-op. One
    // that runs across the predicted end ends the block, not taken.
    across = 0;
    if (a.addr_fault || e.exc != EXC_NONE) begin
      u.end_of_block = e.end_of_block;
    end else begin
      u.end_of_block = (7'(e.pos.offset) + (e.rvc ? 7'd2 : 7'd4)) >= 7'(a.end_offset);
      across = (7'(e.pos.offset) + (e.rvc ? 7'd2 : 7'd4)) > 7'(a.end_offset);
    end
    u.pred_taken = u.end_of_block && a.taken && !across;
    u.pred_next_pc = u.pred_taken ? va_extend(a.next_va, mode) : (u.pc + (e.rvc ? 2 : 4));
    u.dec = e.dec;
    u.exc = e.exc;
    u.exc_second_half = e.exc_second_half;
    return u;
  endfunction


  function automatic void fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus of one cycle
  // ---------------------------------------------------------------------------

  int lanes_offered;
  bit reset_done_this_cycle;
  lth_ftq_ptr_t idle_error_ptr;
  int idle_error_left;
  bit seen_restart;
  bit seen_ftq_error;
  logic [VA_W-1:0] seen_restart_va;
  logic [XLEN-1:0] seen_ftq_error_pc;
  lth_fetch_pos_t seen_restart_pos;
  bit inject_done_seen;
  lth_block_prior_t seen_prior;

  task automatic drive_idle();
    lanes_offered = 0;
    squash_valid = 0;
    squash_refetch = 0;
    squash = '0;
    cut_pred_valid = 0;
    cut_pred = '0;
    decode_valid = '0;
    decode_entry = '0;
    uc_valid = '0;
    uc_entry = '0;
    rename_ready = 0;
    inject = '0;
    inject.array = ARRAY_IC_TAG;
    predict_valid = 0;
    predict_va = '0;
  endtask

  // Output lanes the queue shows. In the cycle after a lane is withdrawn
  // for forming again, only the lanes in front of it are there.
  function automatic int lanes_shown();
    int shown;
    shown = (ref_queue.size() < RENAME_WIDTH) ? ref_queue.size() : RENAME_WIDTH;
    return (shown < ref_lane_limit) ? shown : ref_lane_limit;
  endfunction

  // A lane formed as a fall-through that ends where a cut with a prediction
  // ends its entry is marked in place
  function automatic bit marked_in_place(ref_item_t item);
    int lane_end;
    lane_end = int'(item.entry.pos.offset) + (item.entry.rvc ? 2 : 4);
    return squash_valid && !squash_refetch && cut_pred_valid && item.in_lanes &&
        !item.formed_end && item.entry.exc == EXC_NONE &&
        item.entry.pos.ptr == squash.pos.ptr && lane_end == int'(squash.pos.offset);
  endfunction

  // A lane formed as the entry's last, falling through to the point of a
  // cut that is not taken, is already right and stays as it is
  function automatic bit kept_in_place(ref_item_t item);
    int lane_end;
    lane_end = int'(item.entry.pos.offset) + (item.entry.rvc ? 2 : 4);
    return squash_valid && !squash_refetch && cut_pred_valid && !cut_pred.taken &&
        item.in_lanes && item.formed_end && !item.formed_taken && item.entry.exc == EXC_NONE &&
        item.entry.pos.ptr == squash.pos.ptr && lane_end == int'(squash.pos.offset);
  endfunction

  // First lane of the squashed entry with a surviving position that holds
  // the entry's end, or ends at a point where a cut now ends the entry.
  // The queue withdraws it and forms it again.
  function automatic int first_reform_lane();
    if (!squash_valid) return -1;
    for (int k = 0; k < lanes_shown(); k++) begin
      int lane_end;
      lane_end = int'(ref_queue[k].entry.pos.offset) + (ref_queue[k].entry.rvc ? 2 : 4);
      if (ref_queue[k].in_lanes && !kept_in_place(ref_queue[k]) &&
          (ref_queue[k].formed_end || (!squash_refetch && lane_end >= int'(squash.pos.offset) &&
                                       !marked_in_place(ref_queue[k]))) &&
          ref_queue[k].entry.pos.ptr == squash.pos.ptr &&
          !pos_squashed(
              ref_queue[k].entry.pos, squash.pos
          )) begin
        return k;
      end
    end
    return -1;
  endfunction

  // Error helpers
  function automatic int first_bad_lane();
    for (int k = 0; k < lanes_shown(); k++) begin
      if (ref_queue[k].parity_bad || ref_queue[k].ftq_bad) return k;
    end
    return -1;
  endfunction

  function automatic bit errors_quiet();
    foreach (ref_queue[i]) if (ref_queue[i].parity_bad || ref_queue[i].ftq_bad) return 0;
    foreach (ftq_table[i]) if (ftq_table[i].error) return 0;
    return ref_request == REQ_NONE && ref_reports_due == 0 && !inject_armed;
  endfunction

  function automatic bit entry_in_lanes(lth_ftq_ptr_t ptr);
    for (int k = 0; k < RENAME_WIDTH && k < ref_queue.size(); k++) begin
      if (ref_queue[k].entry.pos.ptr == ptr) return 1;
    end
    return 0;
  endfunction

  function automatic bit entry_in_flight(lth_ftq_ptr_t ptr);
    foreach (ref_queue[i]) if (ref_queue[i].entry.pos.ptr.idx == ptr.idx) return 1;
    foreach (source[i]) if (source[i].pos.ptr.idx == ptr.idx) return 1;
    return gen_in_block && gen_ptr.idx == ptr.idx;
  endfunction

  function automatic bit queue_count_matches();
    return 7'(u_dut.tail_q - u_dut.head_q) == 7'(ref_queue.size());
  endfunction

  // Flips one stored bit of a held slot that the queue reads from its bank again
  task automatic flip_backdoor();
    int place;
    int slot;
    int unsigned flip_bit;
    place = $urandom_range(ref_queue.size() - 1, 14);
    slot = (int'(u_dut.head_q) + place) % UQ_DEPTH;
    flip_bit = $urandom_range(119);
    case (slot % 8)
      0: u_dut.g_bank[0].u_bank.backdoor_flip(slot / 8, flip_bit);
      1: u_dut.g_bank[1].u_bank.backdoor_flip(slot / 8, flip_bit);
      2: u_dut.g_bank[2].u_bank.backdoor_flip(slot / 8, flip_bit);
      3: u_dut.g_bank[3].u_bank.backdoor_flip(slot / 8, flip_bit);
      4: u_dut.g_bank[4].u_bank.backdoor_flip(slot / 8, flip_bit);
      5: u_dut.g_bank[5].u_bank.backdoor_flip(slot / 8, flip_bit);
      6: u_dut.g_bank[6].u_bank.backdoor_flip(slot / 8, flip_bit);
      default: u_dut.g_bank[7].u_bank.backdoor_flip(slot / 8, flip_bit);
    endcase
    ref_queue[place].parity_bad = 1;
    ref_queue[place].slot = slot;
    cov[COV_PARITY_BACKDOOR]++;
    if (trace) $display("%0d backdoor flip slot %0d bit %0d", cycle, slot, flip_bit);
  endtask

  // Sets the FTQ error flag of an entry none of whose micro-ops sits in an
  // output lane, so every lane of it loaded from now on carries the flag
  task automatic set_ftq_error();
    int pick;
    lth_ftq_ptr_t ptr;
    pick = $urandom_range(ref_queue.size() + source.size() - 1);
    ptr = (pick < ref_queue.size()) ? ref_queue[pick].entry.pos.ptr :
        source[pick-ref_queue.size()].pos.ptr;
    if (entry_in_lanes(ptr)) return;
    ftq_table[ptr.idx].error = 1;
    if (trace) $display("%0d ftq error entry %0d", cycle, ptr.idx);
  endtask

  // An entry fully delivered and no longer in flight only reaches idle lanes
  task automatic set_idle_ftq_error();
    lth_ftq_ptr_t ptr;
    if (ref_restart.offset != '0) return;
    ptr = ref_restart.ptr - 1'b1;
    if (entry_in_flight(ptr)) return;
    ftq_table[ptr.idx].error = 1;
    idle_error_ptr = ptr;
    idle_error_left = 30;
    cov[COV_FTQ_ERROR_IDLE_LANE]++;
  endtask

  // Picks a squash point among the micro-ops in flight
  task automatic choose_squash();
    int total;
    int pick;
    lth_fetch_pos_t point;
    lth_uq_entry_t picked;
    bit everything;
    bit mid_instruction;
    mid_instruction = 0;
    total = ref_queue.size() + source.size();
    everything = ($urandom_range(4) == 0);
    if (total == 0) begin
      point.ptr = gen_ptr;
      point.offset = gen_in_block ? gen_offset : '0;
    end else begin
      pick = everything ? 0 : $urandom_range(total - 1);
      if ($urandom_range(2) == 0 && ref_queue.size() != 0) begin
        pick = $urandom_range((ref_queue.size() < RENAME_WIDTH) ? ref_queue.size() - 1 :
                              RENAME_WIDTH - 1);
      end
      picked = (pick < ref_queue.size()) ? ref_queue[pick].entry : source[pick-ref_queue.size()];
      point  = picked.pos;
      // Just after a micro-op that survives, never past the end of its block
      if (!everything && !picked.end_of_block && $urandom_range(
              3
          ) == 0 && point.offset < BLOCK_OFFSET_W'(30)) begin
        point.offset = point.offset + BLOCK_OFFSET_W'(2);
        mid_instruction = !picked.rvc;
      end
    end
    squash_valid = 1;
    squash.pos = point;
    squash.delivery_only = ($urandom_range(3) == 0);
    squash_refetch = (total != 0) && ($urandom_range(1) == 1) &&
        (point.offset <= BLOCK_OFFSET_W'(30)) && !ftq_table[point.ptr.idx].addr_fault;

    // The output lanes were formed before the squash, so an entry with a
    // surviving lane there is only ever continued, never cut
    for (int k = 0; k < RENAME_WIDTH && k < ref_queue.size(); k++) begin
      if (ref_queue[k].entry.pos.ptr == point.ptr && !pos_squashed(
              ref_queue[k].entry.pos, point
          ) && !ftq_table[point.ptr.idx].addr_fault && point.offset <= BLOCK_OFFSET_W'(30)) begin
        squash_refetch = 1;
      end
    end
    // A block continues only from an instruction boundary
    if (squash_refetch && mid_instruction) point.offset = point.offset - BLOCK_OFFSET_W'(2);
    squash.pos = point;

    // A cut ends the entry at the point and the FTQ shows its new prediction
    // in the squash cycle. The last lane below the point that is still to be
    // written carries the end mark. An entry that continues has its end
    // past the point, still to be found.
    if (squash_refetch) begin
      ftq_table[point.ptr.idx].end_offset = '1;
    end else if (!ftq_table[point.ptr.idx].addr_fault) begin
      ftq_table[point.ptr.idx].end_offset = point.offset;
      ftq_table[point.ptr.idx].taken = ($urandom_range(1) == 1);
      ftq_table[point.ptr.idx].next_va = random_va();
      set_cut_pred(point);
      for (int k = source.size() - 1; k >= 0; k--) begin
        if (source[k].pos.ptr == point.ptr && !pos_squashed(source[k].pos, point)) begin
          if (source[k].exc == EXC_NONE) source[k].end_of_block = 1'b1;
          break;
        end
      end
    end

    // The context changes only at a redirect older than every micro-op
    if (total == 0 || pos_squashed(oldest_pos(), point)) begin
      if ($urandom_range(1) == 1) begin
        int pick_priv;
        int pick_mode;
        pick_priv = $urandom_range(2);
        pick_mode = $urandom_range(2);
        ctx.priv  = (pick_priv == 0) ? PRIV_U : ((pick_priv == 1) ? PRIV_S : PRIV_M);
        ctx.mode  = (pick_mode == 0) ? SATP_BARE : ((pick_mode == 1) ? SATP_SV39 : SATP_SV48);
        cov[COV_CONTEXT_CHANGE]++;
      end
    end

    // A cut predicts again from a new target
    if (!squash_refetch) begin
      predict_valid = 1;
      predict_va = va_extend(random_va(), ctx_mode(ctx));
    end
  endtask

  // The cut's new prediction, as recovery passes it on with the squash
  task automatic set_cut_pred(lth_fetch_pos_t point);
    cut_pred_valid = 1;
    cut_pred.end_offset = point.offset;
    cut_pred.taken = ftq_table[point.ptr.idx].taken;
    cut_pred.br_type = BR_NONE;
    cut_pred.next_va = ftq_table[point.ptr.idx].next_va;
  endtask

  // Recovery answers a queue request with a squash at its point in the same cycle
  task automatic answer_request();
    squash_valid = 1;
    squash.pos   = ref_restart;
    if (ref_request == REQ_RESTART) begin
      squash.delivery_only = 1;
      squash_refetch = 1;
      ftq_table[ref_restart.ptr.idx].end_offset = '1;
    end else begin
      squash.delivery_only = 0;
      squash_refetch = 0;
      predict_valid = 1;
      predict_va = ref_restart_pc_known ? ref_restart_pc : va_extend(random_va(), ctx_mode(ctx));
    end
    ftq_table[ref_restart.ptr.idx].error = 0;
  endtask

  task automatic offer_decode_lanes(int count);
    lanes_offered = (count > source.size()) ? source.size() : count;
    for (int lane = 0; lane < lanes_offered; lane++) begin
      decode_valid[lane] = 1'b1;
      decode_entry[lane] = source[lane];
    end
  endtask

  task automatic drive_cycle();
    bit no_fault_in_flight;
    bit arm_now;
    drive_idle();
    arm_now = 0;

    // Recovery. Random squashes keep clear of a discard, its request and an
    // armed injection, whose outcome the specification leaves open.
    if (ref_request != REQ_NONE) begin
      answer_request();
    end else if (first_bad_lane() < 0 && !(inject_armed && !inject_written) && ($urandom_range(
            59
        ) == 0 || (gen_stopped && ref_queue.size() == 0 && source.size() == 0 && $urandom_range(
            7
        ) == 0))) begin
      choose_squash();
    end

    // Idle-lane FTQ error lasts a while, then goes away as a rewrite would
    if (idle_error_left > 0) begin
      idle_error_left--;
      if (idle_error_left == 0) ftq_table[idle_error_ptr.idx].error = 0;
    end

    // New errors, one at a time
    if (!squash_valid && errors_quiet() && idle_error_left == 0) begin
      int pick;
      pick = $urandom_range(1199);
      if (pick < 5 && ref_queue.size() >= 40 && ref_queue.size() <= 50 && source.size() != 0 &&
          queue_count_matches()) begin
        inject_armed = 1;
        inject_written = 0;
        // A bit past the 120-bit word changes nothing but still completes
        inject_bit = ($urandom_range(3) == 0) ? 10'($urandom_range(1023, 120)) :
            10'($urandom_range(119));
        arm_now = 1;
      end else if (pick < 8 && ref_queue.size() >= 15 && queue_count_matches()) begin
        flip_backdoor();
      end else if (pick < 12 && ref_queue.size() + source.size() != 0) begin
        set_ftq_error();
      end else if (pick < 13) begin
        set_idle_ftq_error();
      end
    end

    // Rename: stalls come in bursts
    if ($urandom_range(99) < 3) rename_rate = $urandom_range(10);
    rename_ready = ($urandom_range(9) < rename_rate);
    if (inject_armed && !inject_written) rename_ready = 0;

    // Decode lanes
    if ($urandom_range(99) < 3) source_rate = $urandom_range(10, 2);
    generate_uops();
    lanes_offered = 0;
    if (!arm_now && ($urandom_range(9) < source_rate || reset_done_this_cycle)) begin
      offer_decode_lanes($urandom_range(DECODE_WIDTH, 1));
      if (reset_done_this_cycle && lanes_offered != 0) cov[COV_FIRST_CYCLE_WRITE]++;
    end

    // Injection, held until done like the register bank does
    if (inject_armed) begin
      inject.arm = 1;
      inject.array = ARRAY_UQ;
      inject.bit_index = inject_bit;
    end else if ($urandom_range(299) == 0) begin
      inject.arm = 1;
      inject.array = ARRAY_ITLB;
      inject.bit_index = 10'(ENTRY_W);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // Two cuts at the start of one entry in consecutive cycles, the second
  // delivery-only, each with its own target. The entry's first micro-op then
  // fails its FTQ-field check, and the request must carry the second target.
  task automatic drive_two_cuts();
    logic [XLEN-1:0] expected_pc;
    expected_pc = va_extend(SECOND_CUT_TARGET, ctx_mode(ctx));
    case (directed_step)
      0, 1: begin
        drive_idle();
        squash_valid = 1;
        squash.pos.ptr = gen_ptr;
        squash.pos.offset = '0;
        squash.delivery_only = (directed_step == 1);
        predict_valid = 1;
        predict_va =
            va_extend((directed_step == 0) ? FIRST_CUT_TARGET : SECOND_CUT_TARGET, ctx_mode(ctx));
      end
      2: begin
        drive_idle();
        rename_ready = 1;
        generate_uops();
        ftq_table[source[0].pos.ptr.idx].error = 1;
        offer_decode_lanes(DECODE_WIDTH);
      end
      default: begin
        if (directed_step == 4 && !(seen_ftq_error && seen_ftq_error_pc === expected_pc)) begin
          fail($sformatf(
               "two cuts: FTQ error request %b with PC %h, expected PC %h",
               seen_ftq_error,
               seen_ftq_error_pc,
               expected_pc
               ));
        end
        drive_cycle();
      end
    endcase
  endtask

  // A squash just behind the end-of-block micro-op of a block that sits in
  // the output lanes, which extends the block. Rename is ready, so the lane
  // in front is taken, the end lane is withdrawn and comes back two cycles
  // later without its end mark. The queue is ready from the second cycle
  // out of reset.
  task automatic drive_stale_end();
    case (directed_step)
      0: drive_idle();
      1: begin
        drive_idle();
        ftq_table[gen_ptr.idx].start_va = random_va();
        ftq_table[gen_ptr.idx].taken = 1'b1;
        ftq_table[gen_ptr.idx].next_va = random_va();
        ftq_table[gen_ptr.idx].addr_fault = 1'b0;
        ftq_table[gen_ptr.idx].error = 1'b0;
        ftq_table[gen_ptr.idx].end_offset = BLOCK_OFFSET_W'(8);
        for (int k = 0; k < 2; k++) begin
          lth_uq_entry_t e;
          e = random_uop();
          e.rvc = 1'b0;
          e.pos.ptr = gen_ptr;
          e.pos.offset = BLOCK_OFFSET_W'(4 * k);
          e.end_of_block = (k == 1);
          source.push_back(e);
        end
        gen_ptr = gen_ptr + 1'b1;
        gen_in_block = 0;
        offer_decode_lanes(2);
      end
      2: begin
        drive_idle();
        rename_ready = 1;
        squash_valid = 1;
        squash_refetch = 1;
        squash.pos = ref_queue[1].entry.pos;
        squash.pos.offset = BLOCK_OFFSET_W'(8);
        ftq_table[squash.pos.ptr.idx].end_offset = '1;
      end
      3, 4: begin
        drive_idle();
        rename_ready = 1;
      end
      default: drive_cycle();
    endcase
  endtask

  // Two blocks of two 32-bit micro-ops at the model FTQ's next entries,
  // each ending at offset 8. The second block's FTQ fields fail their check.
  task automatic counted_end_blocks();
    for (int block = 0; block < 2; block++) begin
      ftq_table[gen_ptr.idx].start_va = random_va();
      ftq_table[gen_ptr.idx].taken = 1'b1;
      ftq_table[gen_ptr.idx].next_va = random_va();
      ftq_table[gen_ptr.idx].addr_fault = 1'b0;
      ftq_table[gen_ptr.idx].error = (block == 1);
      ftq_table[gen_ptr.idx].end_offset = BLOCK_OFFSET_W'(8);
      for (int k = 0; k < 2; k++) begin
        lth_uq_entry_t e;
        e = random_uop();
        e.rvc = 1'b0;
        e.pos.ptr = gen_ptr;
        e.pos.offset = BLOCK_OFFSET_W'(4 * k);
        e.end_of_block = (k == 1);
        source.push_back(e);
      end
      gen_ptr = gen_ptr + 1'b1;
    end
    gen_in_block = 0;
  endtask

  // Rename stalls while the first block's two lanes are kept through the
  // discard of the second block, so the end lane is counted into the
  // restart point. After recovery has answered the FTQ error, a squash just
  // behind the end lane extends the first block. The counted end lane must
  // be withdrawn and come back two cycles later without its end mark, and
  // rename then takes both lanes.
  task automatic drive_counted_end();
    case (directed_step)
      0: drive_idle();
      1: begin
        drive_idle();
        counted_end_blocks();
        offer_decode_lanes(4);
      end
      2: drive_idle();
      3: begin
        drive_idle();
        answer_request();
      end
      4: begin
        drive_idle();
        squash_valid = 1;
        squash_refetch = 1;
        squash.pos = ref_queue[1].entry.pos;
        squash.pos.offset = BLOCK_OFFSET_W'(8);
        ftq_table[squash.pos.ptr.idx].end_offset = '1;
      end
      5, 6: drive_idle();
      7: begin
        drive_idle();
        rename_ready = 1;
      end
      default: drive_cycle();
    endcase
  endtask

  // A block of three 32-bit micro-ops sits in the output lanes while rename
  // stalls, and an override cuts it at offset 8. The lane at 4 now ends the
  // block, so the queue marks it in place with the override's target, and
  // rename sees it marked in the squash cycle.
  task automatic drive_cut_end();
    case (directed_step)
      0: drive_idle();
      1: begin
        drive_idle();
        ftq_table[gen_ptr.idx].start_va = random_va();
        ftq_table[gen_ptr.idx].taken = 1'b0;
        ftq_table[gen_ptr.idx].next_va = random_va();
        ftq_table[gen_ptr.idx].addr_fault = 1'b0;
        ftq_table[gen_ptr.idx].error = 1'b0;
        ftq_table[gen_ptr.idx].end_offset = BLOCK_OFFSET_W'(12);
        for (int k = 0; k < 3; k++) begin
          lth_uq_entry_t e;
          e = random_uop();
          e.rvc = 1'b0;
          e.pos.ptr = gen_ptr;
          e.pos.offset = BLOCK_OFFSET_W'(4 * k);
          e.end_of_block = (k == 2);
          source.push_back(e);
        end
        gen_ptr = gen_ptr + 1'b1;
        gen_in_block = 0;
        offer_decode_lanes(3);
      end
      2: begin
        drive_idle();
        squash_valid = 1;
        squash_refetch = 0;
        squash.pos = ref_queue[0].entry.pos;
        squash.pos.offset = BLOCK_OFFSET_W'(8);
        ftq_table[squash.pos.ptr.idx].end_offset = BLOCK_OFFSET_W'(8);
        ftq_table[squash.pos.ptr.idx].taken = 1'b1;
        ftq_table[squash.pos.ptr.idx].next_va = random_va();
        predict_valid = 1;
        predict_va = va_extend(ftq_table[squash.pos.ptr.idx].next_va, ctx_mode(ctx));
        set_cut_pred(squash.pos);
      end
      3: drive_idle();
      4: begin
        drive_idle();
        rename_ready = 1;
      end
      default: drive_cycle();
    endcase
  endtask

  // A block predicted to end at offset 8 holds a 32-bit and a compressed
  // micro-op, and a 32-bit one at offset 6 across the predicted end. An
  // extending correction continues the entry from offset 8 and moves its
  // end to 10, and the micro-op at 6 then arrives as the block's last, with
  // random traffic behind it.
  lth_ftq_ptr_t extend_ptr;

  task automatic drive_extend_across();
    case (directed_step)
      0: drive_idle();
      1: begin
        drive_idle();
        ftq_table[gen_ptr.idx].start_va = random_va();
        ftq_table[gen_ptr.idx].taken = 1'b0;
        ftq_table[gen_ptr.idx].next_va = random_va();
        ftq_table[gen_ptr.idx].addr_fault = 1'b0;
        ftq_table[gen_ptr.idx].error = 1'b0;
        ftq_table[gen_ptr.idx].end_offset = BLOCK_OFFSET_W'(8);
        extend_ptr = gen_ptr;
        for (int k = 0; k < 3; k++) begin
          lth_uq_entry_t e;
          e = random_uop();
          e.rvc = (k == 1);
          if (e.rvc) e.raw[INST_W-1:HALF_W] = '0;
          e.pos.ptr = gen_ptr;
          e.pos.offset = BLOCK_OFFSET_W'((k == 0) ? 0 : (k == 1) ? 4 : 6);
          e.end_of_block = (k == 2);
          source.push_back(e);
        end
        gen_ptr = gen_ptr + 1'b1;
        gen_in_block = 0;
        offer_decode_lanes(2);
      end
      2: begin
        drive_idle();
        squash_valid = 1;
        squash_refetch = 1;
        squash.pos.ptr = extend_ptr;
        squash.pos.offset = BLOCK_OFFSET_W'(8);
        ftq_table[squash.pos.ptr.idx].end_offset = BLOCK_OFFSET_W'(10);
      end
      3: begin
        // The entry ends with the lane at 6, so the source goes on with the
        // next block rather than from the point
        drive_idle();
        gen_ptr = extend_ptr + 1'b1;
        gen_in_block = 0;
        rename_ready = 1;
        offer_decode_lanes(1);
      end
      default: drive_cycle();
    endcase
  endtask

  // Micro-op cache cases: blocks 0 and 1 of the model FTQ, with three and
  // two 32-bit micro-ops
  function automatic lth_uq_entry_t cache_case_uop(int block, int index);
    lth_uq_entry_t e;
    e = random_uop();
    e.rvc = 1'b0;
    e.pos.ptr.wrap = 1'b0;
    e.pos.ptr.idx = FTQ_IDX_W'(block);
    e.pos.offset = BLOCK_OFFSET_W'(4 * index);
    e.end_of_block = (index == ((block == 0) ? 2 : 1));
    return e;
  endfunction

  task automatic offer_block(bit on_cache_path, int block);
    for (int k = 0; k < ((block == 0) ? 3 : 2); k++) begin
      if (on_cache_path) begin
        uc_valid[k] = 1'b1;
        uc_entry[k] = cache_case_uop(block, k);
      end else begin
        decode_valid[k] = 1'b1;
        decode_entry[k] = cache_case_uop(block, k);
      end
    end
  endtask

  // The cache's block 1 waits, not taken, until the decoder has written
  // block 0. A squash of the cache's block 0 in the cycle it is offered
  // leaves both readies alone, and the queue drops the block itself.
  task automatic drive_cache_case();
    drive_idle();
    if (directed_step == 1) begin
      foreach (ftq_table[i]) ftq_table[i].error = 1'b0;
      for (int block = 0; block < 2; block++) begin
        ftq_table[block].start_va = random_va();
        ftq_table[block].taken = 1'b0;
        ftq_table[block].addr_fault = 1'b0;
        ftq_table[block].end_offset = BLOCK_OFFSET_W'((block == 0) ? 12 : 8);
      end
    end
    if (directed == DIRECTED_CACHE_WAITS) begin
      if (directed_step >= 1 && directed_step <= 3) offer_block(1, 1);
      if (directed_step == 2) offer_block(0, 0);
    end else if (directed_step == 1) begin
      offer_block(1, 0);
      squash_valid = 1;
      squash.pos = cache_case_uop(0, 0).pos;
      predict_valid = 1;
      predict_va = va_extend(random_va(), ctx_mode(ctx));
    end
    rename_ready = (directed_step >= 8);
  endtask

  // Block 0 is predicted to end at offset 10, inside its 32-bit micro-op at
  // 8. The decoder writes offsets 0 and 4, predecode's extension continues
  // the entry from 10 and the decoder then writes offset 8 with the end mark.
  // The micro-op cache's block 1 must follow at once.
  task automatic drive_extended_end();
    drive_idle();
    if (directed_step == 1) begin
      foreach (ftq_table[i]) ftq_table[i].error = 1'b0;
      for (int block = 0; block < 2; block++) begin
        ftq_table[block].start_va = random_va();
        ftq_table[block].taken = 1'b0;
        ftq_table[block].addr_fault = 1'b0;
        ftq_table[block].end_offset = BLOCK_OFFSET_W'((block == 0) ? 10 : 8);
      end
      for (int k = 0; k < 2; k++) begin
        decode_valid[k] = 1'b1;
        decode_entry[k] = cache_case_uop(0, k);
      end
    end
    if (directed_step == 2) begin
      squash_valid = 1;
      squash_refetch = 1;
      squash.pos = cache_case_uop(0, 0).pos;
      squash.pos.offset = BLOCK_OFFSET_W'(10);
      ftq_table[0].end_offset = BLOCK_OFFSET_W'(12);
      cut_pred_valid = 1;
      cut_pred.end_offset = BLOCK_OFFSET_W'(12);
      cut_pred.next_va = ftq_table[0].start_va + VA_W'(12);
    end
    if (directed_step == 3) begin
      decode_valid[0] = 1'b1;
      decode_entry[0] = cache_case_uop(0, 2);
    end
    if (directed_step == 4) offer_block(1, 1);
    rename_ready = (directed_step >= 8);
  endtask

  // The micro-op cache writes block 0 (offsets 0, 4 and 8, all 32-bit) in
  // the cycle an override cuts it at offset 6, inside the micro-op at 4,
  // which now ends the block. Block 1 must follow at once. Then a cut at
  // offset 2 of block 1 reaches its first micro-op in the output lanes,
  // which is marked in place as a fall-through. The correction that then
  // ends block 1 there, not taken, leaves the lane as rename holds it.
  task automatic drive_cut_across();
    drive_idle();
    if (directed_step == 1) begin
      foreach (ftq_table[i]) ftq_table[i].error = 1'b0;
      for (int block = 0; block < 3; block++) begin
        ftq_table[block].start_va = random_va();
        ftq_table[block].taken = 1'b0;
        ftq_table[block].addr_fault = 1'b0;
        ftq_table[block].end_offset = BLOCK_OFFSET_W'((block == 0) ? 12 : 8);
      end
      offer_block(1, 0);
    end
    // Block 2 follows block 1, which the two cuts left complete
    if (directed_step == 9) offer_block(1, 2);
    if (directed_step == 1 || directed_step == 3) begin
      int block;
      block = (directed_step == 1) ? 0 : 1;
      squash_valid = 1;
      squash.pos = cache_case_uop(block, 0).pos;
      squash.pos.offset = BLOCK_OFFSET_W'((block == 0) ? 6 : 2);
      ftq_table[block].end_offset = squash.pos.offset;
      ftq_table[block].taken = 1'b1;
      ftq_table[block].next_va = random_va();
      predict_valid = 1;
      predict_va = va_extend(ftq_table[block].next_va, ctx_mode(ctx));
      set_cut_pred(squash.pos);
    end
    if (directed_step == 2) offer_block(1, 1);
    // The correction that ends block 1 after its first micro-op, not taken
    if (directed_step == 5) begin
      squash_valid = 1;
      squash.pos = cache_case_uop(1, 0).pos;
      squash.pos.offset = BLOCK_OFFSET_W'(4);
      ftq_table[1].end_offset = BLOCK_OFFSET_W'(4);
      ftq_table[1].taken = 1'b0;
      ftq_table[1].next_va = ftq_table[1].start_va + VA_W'(4);
      predict_valid = 1;
      predict_va = va_extend(ftq_table[1].next_va, ctx_mode(ctx));
      set_cut_pred(squash.pos);
    end
    rename_ready = (directed_step >= 8);
  endtask

  // The micro-op in rename lane k ends its block and falls through
  task automatic check_falls_through(int step, int k);
    lth_uop_t u;
    if (directed_step != step) return;
    u = rename_uop[k];
    if (!rename_valid[k] || !u.end_of_block || u.pred_taken || u.pred_next_pc != u.pc + 4) begin
      fail($sformatf(
           "%s step %0d: lane %0d valid %b end %b taken %b pc %h next %h",
           directed.name(),
           step,
           k,
           rename_valid[k],
           u.end_of_block,
           u.pred_taken,
           u.pc,
           u.pred_next_pc
           ));
    end
  endtask

  task automatic drive_directed();
    case (directed)
      DIRECTED_TWO_CUTS: drive_two_cuts();
      DIRECTED_STALE_END: drive_stale_end();
      DIRECTED_COUNTED_END: drive_counted_end();
      DIRECTED_CUT_END: drive_cut_end();
      DIRECTED_EXTEND_ACROSS: drive_extend_across();
      DIRECTED_CACHE_WAITS, DIRECTED_CACHE_SQUASHED: drive_cache_case();
      DIRECTED_EXTENDED_END: drive_extended_end();
      DIRECTED_CUT_ACROSS: drive_cut_across();
      default: drive_cycle();
    endcase
  endtask

  // Readies and rename lanes of a micro-op cache case at one step
  task automatic check_cache_step(int step, bit want_uc_ready, bit want_decode_ready,
                                  int want_lanes);
    if (directed_step != step) return;
    if (uc_ready !== want_uc_ready || decode_ready !== want_decode_ready) begin
      fail($sformatf(
           "%s step %0d: readies %b and %b, expected %b and %b",
           directed.name(),
           step,
           uc_ready,
           decode_ready,
           want_uc_ready,
           want_decode_ready
           ));
    end
    if (rename_valid !== RENAME_WIDTH'((1 << want_lanes) - 1)) begin
      fail($sformatf(
           "%s step %0d: rename lanes %b, expected %0d",
           directed.name(),
           step,
           rename_valid,
           want_lanes
           ));
    end
    for (int k = 0; k < want_lanes; k++) begin
      int block;
      int index;
      block = (k < 3) ? 0 : 1;
      index = (k < 3) ? k : k - 3;
      if (rename_uop[k].ftq_idx != FTQ_IDX_W'(block) ||
          rename_uop[k].offset != BLOCK_OFFSET_W'(4 * index)) begin
        fail($sformatf(
             "%s step %0d: lane %0d holds %0d.%0d, expected %0d.%0d",
             directed.name(),
             step,
             k,
             rename_uop[k].ftq_idx,
             rename_uop[k].offset,
             block,
             4 * index
             ));
      end
    end
  endtask

  // Outcomes of the directed cases, seen before the rising edge
  task automatic check_directed();
    case (directed)
      DIRECTED_CACHE_WAITS: begin
        check_cache_step(1, 0, 1, 0);
        check_cache_step(2, 0, 1, 0);
        check_cache_step(3, 1, 0, 3);
        check_cache_step(4, 0, 1, 5);
        if (directed_step == 4) cov[COV_CACHE_BLOCK_WAITED]++;
      end
      DIRECTED_CACHE_SQUASHED: begin
        check_cache_step(1, 1, 0, 0);
        check_cache_step(2, 0, 1, 0);
        check_cache_step(5, 0, 1, 0);
        if (directed_step == 5) cov[COV_CACHE_BLOCK_SQUASHED]++;
      end
      DIRECTED_EXTENDED_END: begin
        check_cache_step(3, 0, 1, 2);
        check_cache_step(4, 1, 0, 3);
        check_cache_step(5, 0, 1, 5);
        check_cache_step(7, 0, 1, 5);
        if (directed_step == 5 && !rename_uop[2].end_of_block) begin
          fail("extended end: offset 8 of block 0 not marked");
        end
        if (directed_step == 5) cov[COV_EXTENDED_END_WRITTEN]++;
      end
      DIRECTED_CUT_ACROSS: begin
        check_cache_step(1, 1, 0, 0);
        if (directed_step == 2) begin
          if (uc_ready !== 1'b1) fail("cut across: block 1 not taken after the cut block 0");
          if (rename_valid !== RENAME_WIDTH'(3)) begin
            fail($sformatf("cut across: step 2 rename lanes %b", rename_valid));
          end
          cov[COV_CUT_ACROSS_WRITTEN]++;
        end
        check_falls_through(2, 1);
        // Block 1's micro-op at 4 is withdrawn by the cut at 2
        for (int step = 3; step <= 7; step++) begin
          if (directed_step == step && rename_valid !== RENAME_WIDTH'(7)) begin
            fail($sformatf("cut across: step %0d rename lanes %b", step, rename_valid));
          end
          check_falls_through(step, 2);
        end
        if (directed_step == 3) cov[COV_CUT_ACROSS_MARKED]++;
        if (directed_step == 5) cov[COV_CORRECTION_KEEPS_LANE]++;
        if (directed_step == 9 && uc_ready !== 1'b1) begin
          fail("cut across: block 2 not taken after the two cuts of block 1");
        end
      end
      default: begin
      end
    endcase
    if (directed == DIRECTED_STALE_END) begin
      bit want_valid;
      want_valid = (directed_step == 2 || directed_step == 4);
      if (directed_step >= 2 && directed_step <= 4 &&
          rename_valid !== RENAME_WIDTH'(want_valid)) begin
        fail($sformatf("stale end: step %0d rename lanes %b", directed_step, rename_valid));
      end
      if (directed_step == 4 && (rename_uop[0].offset != BLOCK_OFFSET_W'(4) ||
                                 rename_uop[0].end_of_block || rename_uop[0].pred_taken)) begin
        fail($sformatf(
             "stale end: lane 0 offset %0d end %b taken %b after forming again",
             rename_uop[0].offset,
             rename_uop[0].end_of_block,
             rename_uop[0].pred_taken
             ));
      end
      if (directed_step == 4) cov[COV_STALE_END_FORMED_AGAIN]++;
    end
    if (directed == DIRECTED_COUNTED_END) begin
      logic [RENAME_WIDTH-1:0] want_valid;
      want_valid = (directed_step == 4 || directed_step == 5) ? RENAME_WIDTH'(1) :
          RENAME_WIDTH'(3);
      if (directed_step >= 2 && directed_step <= 7 && rename_valid !== want_valid) begin
        fail($sformatf("counted end: step %0d rename lanes %b", directed_step, rename_valid));
      end
      if (directed_step == 2 && !u_dut.discard) fail("counted end: no discard at step 2");
      if (directed_step == 7 && (rename_uop[1].offset != BLOCK_OFFSET_W'(4) ||
                                 rename_uop[1].end_of_block || rename_uop[1].pred_taken)) begin
        fail($sformatf(
             "counted end: lane 1 offset %0d end %b taken %b after forming again",
             rename_uop[1].offset,
             rename_uop[1].end_of_block,
             rename_uop[1].pred_taken
             ));
      end
      if (directed_step == 7) cov[COV_COUNTED_END_FORMED_AGAIN]++;
    end
    if (directed == DIRECTED_CUT_END) begin
      if (directed_step >= 2 && directed_step <= 4 && rename_valid !== RENAME_WIDTH'(3)) begin
        fail($sformatf("cut end: step %0d rename lanes %b", directed_step, rename_valid));
      end
      if ((directed_step == 2 || directed_step == 3) &&
          (rename_uop[1].offset != BLOCK_OFFSET_W'(4) || !rename_uop[1].end_of_block ||
           !rename_uop[1].pred_taken)) begin
        fail($sformatf(
             "cut end: step %0d lane 1 offset %0d end %b taken %b",
             directed_step,
             rename_uop[1].offset,
             rename_uop[1].end_of_block,
             rename_uop[1].pred_taken
             ));
      end
      if (directed_step == 2) cov[COV_CUT_END_MARKED]++;
    end
    if (directed == DIRECTED_EXTEND_ACROSS) begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (rename_valid[k] && rename_ready && rename_uop[k].ftq_idx == extend_ptr.idx &&
            rename_uop[k].offset == BLOCK_OFFSET_W'(6) && directed_step < 20) begin
          if (!rename_uop[k].end_of_block) fail("extend across: the lane at 6 does not end its block");
          cov[COV_EXTEND_ACROSS_END]++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks before the rising edge
  // ---------------------------------------------------------------------------

  task automatic check_cycle();
    int expected_count;
    int first_bad;
    int reform;
    bit expected_ready;

    expected_count = lanes_shown();
    first_bad = first_bad_lane();
    reform = first_reform_lane();
    if (first_bad >= 0) begin
      if (first_bad != 0) cov[COV_DISCARD_KEEPS_LANES]++;
      else cov[COV_DISCARD_AT_LANE0]++;
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      bit want;
      // Lanes at or after a squash point are withdrawn in the squash cycle
      want = (k < expected_count) && !(first_bad >= 0 && k >= first_bad) &&
          !(reform >= 0 && k >= reform) &&
          !(squash_valid && pos_squashed(ref_queue[k].entry.pos, squash.pos));
      if (rename_valid[k] !== want) begin
        fail($sformatf(
             "lane %0d valid %b, expected %b (%0d queued)",
             k,
             rename_valid[k],
             want,
             ref_queue.size()
             ));
      end else if (want) begin
        lth_uop_t u;
        u = expected_uop(ref_queue[k].entry);
        if (rename_uop[k] !== u) begin
          fail($sformatf(
               "lane %0d micro-op %0d:%0d.%0d\n  got      end %b taken %b next %h pc %h\n  expected end %b taken %b next %h pc %h",
               k,
               ref_queue[k].entry.pos.ptr.wrap,
               ref_queue[k].entry.pos.ptr.idx,
               ref_queue[k].entry.pos.offset,
               rename_uop[k].end_of_block,
               rename_uop[k].pred_taken,
               rename_uop[k].pred_next_pc,
               rename_uop[k].pc,
               u.end_of_block,
               u.pred_taken,
               u.pred_next_pc,
               u.pc
               ));
        end
        if (u_dut.uq_parity_error_q[k] !== ref_queue[k].parity_bad) begin
          fail($sformatf("lane %0d parity error flag %b", k, u_dut.uq_parity_error_q[k]));
        end
        if (u.pred_taken) cov[COV_TAKEN_END]++;
        if (ctx_mode(ctx) == SATP_BARE) cov[COV_BARE_PC]++;
        if ((49'(ftq_table[ref_queue[k].entry.pos.ptr.idx].start_va) +
             49'(ref_queue[k].entry.pos.offset)) >> VA_W != 0) begin
          cov[COV_PC_LOW_CARRY]++;
        end
        if (!u.pred_taken && u.pc[XLEN-1] != u.pred_next_pc[XLEN-1]) cov[COV_PC_SIGN_CARRY]++;
      end
    end

    expected_ready = ref_ready;
    if (decode_ready !== expected_ready) begin
      fail($sformatf("decode ready %b, expected %b", decode_ready, expected_ready));
    end
    if (uc_ready !== 1'b0) fail("micro-op cache path ready");
    check_requests();
    check_reports();

    // Statistics
    if (!ref_ready && ref_queue.size() > 64 - BLOCK_MAX_INSTS) cov[COV_FULL]++;
    if (squash_valid) begin
      int squashed_lanes;
      squashed_lanes = 0;
      for (int k = 0; k < expected_count; k++) begin
        if (pos_squashed(ref_queue[k].entry.pos, squash.pos)) squashed_lanes++;
      end
      if (squashed_lanes != 0 && squashed_lanes < expected_count) cov[COV_SQUASH_OUTPUT_PART]++;
      if (expected_count != 0 && squashed_lanes == expected_count) cov[COV_SQUASH_ALL]++;
      if (!rename_ready && squashed_lanes != 0) cov[COV_SQUASH_WHILE_STALLED]++;
      if (squash.delivery_only) cov[COV_DELIVERY_ONLY]++;
      if (squash_refetch) cov[COV_REFETCH]++;
      else cov[COV_TRUNCATE]++;
    end
    if (rename_ready && expected_count == RENAME_WIDTH) cov[COV_SIX_TAKEN]++;
    if (decode_ready && lanes_offered > 1 &&
        decode_entry[0].pos.ptr != decode_entry[lanes_offered-1].pos.ptr) begin
      cov[COV_GROUP_SPANS_BLOCKS]++;
    end
    if (decode_ready && lanes_offered != 0 && ref_queue.size() == 0) cov[COV_WRITE_INTO_EMPTY]++;
  endtask

  // Requests are sampled before this cycle's squash is driven
  task automatic sample_requests();
    seen_restart = uq_restart_request;
    seen_ftq_error = ftq_error_request;
    seen_restart_pos = restart_pos;
    seen_prior = restart_prior;
    seen_restart_va = uq_restart_va;
    seen_ftq_error_pc = ftq_error_pc;
  endtask

  task automatic check_requests();
    bit want_restart;
    bit want_ftq_error;
    want_restart   = (ref_request == REQ_RESTART);
    want_ftq_error = (ref_request == REQ_FTQ_ERROR);
    if (seen_restart !== want_restart || seen_ftq_error !== want_ftq_error) begin
      fail($sformatf(
           "restart request %b and FTQ error request %b, expected %b and %b",
           seen_restart,
           seen_ftq_error,
           want_restart,
           want_ftq_error
           ));
    end else if (want_restart || want_ftq_error) begin
      if (seen_restart_pos !== ref_restart) begin
        fail($sformatf(
             "request point %0d:%0d.%0d, expected %0d:%0d.%0d",
             seen_restart_pos.ptr.wrap,
             seen_restart_pos.ptr.idx,
             seen_restart_pos.offset,
             ref_restart.ptr.wrap,
             ref_restart.ptr.idx,
             ref_restart.offset
             ));
      end
      // The conditional-branch mask is not modelled. A block refetched from
      // inside can run past eight instructions here, which the count field
      // cannot hold, so those points are left out.
      if (ref_prior_known && ref_prior_count < BLOCK_MAX_INSTS) begin
        cov[COV_PRIOR_COUNT_CHECKED]++;
        if (int'(seen_prior.count) != ref_prior_count) begin
          fail($sformatf("restart prior count %0d, expected %0d", seen_prior.count, ref_prior_count
               ));
        end
      end
      if (ref_restart_pc_known) begin
        cov[COV_RESTART_PC_CHECKED]++;
        if (want_restart && seen_restart_va !== ref_restart_pc[VA_W-1:0]) begin
          fail($sformatf("restart PC %h, expected %h", seen_restart_va, ref_restart_pc[VA_W-1:0]));
        end
        if (want_ftq_error && seen_ftq_error_pc !== ref_restart_pc) begin
          fail($sformatf("FTQ error PC %h, expected %h", seen_ftq_error_pc, ref_restart_pc));
        end
      end
    end
  endtask

  // One ARRAY_UQ report per parity discard, within three cycles of it
  task automatic check_reports();
    if (ras_err_valid === 1'b1) begin
      if (ref_reports_due == 0) begin
        fail($sformatf("unexpected error report, location %0d", ras_err.location));
      end else begin
        if (ras_err.array != ARRAY_UQ || ras_err.corrected !== 1'b1) begin
          fail($sformatf("error report class %0d corrected %b", ras_err.array, ras_err.corrected));
        end
        if (ref_report_location >= 0 && int'(ras_err.location) != ref_report_location) begin
          fail($sformatf(
               "error report location %0d, expected %0d", ras_err.location, ref_report_location));
        end
        ref_reports_due--;
      end
    end else if (ras_err_valid !== 1'b0) begin
      fail("error report valid unknown");
    end
    if (ref_reports_due != 0 && cycle > ref_report_deadline) begin
      fail("parity discard without an error report");
      ref_reports_due = 0;
    end

    if (inject_done === 1'b1) begin
      if (!inject_armed) fail("injection done while not armed");
      inject_done_seen = 1;
    end
    if (inject_armed && inject_written && !inject_done_seen && cycle > inject_deadline) begin
      fail("injection written without done");
      inject_armed = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference update at the rising edge
  // ---------------------------------------------------------------------------

  // Moves the restart point past a micro-op rename took or a discard kept
  task automatic count_delivered(ref_item_t item);
    lth_uop_t u;
    u = expected_uop(item.entry);
    if (item.entry.pos.ptr != ref_restart.ptr) begin
      ref_prior_count = 0;
      ref_prior_known = (item.entry.pos.offset == '0);
    end
    ref_prior_count++;
    if (u.end_of_block) begin
      ref_prior_count = 0;
      ref_prior_known = 1;
      ref_restart.ptr = item.entry.pos.ptr + 1'b1;
      ref_restart.offset = '0;
    end else begin
      ref_restart.ptr = item.entry.pos.ptr;
      ref_restart.offset = item.entry.pos.offset + (item.entry.rvc ? 2 : 4);
    end
    ref_restart_pc = u.pred_next_pc;
    ref_restart_pc_known = 1;
  endtask

  task automatic ref_step();
    int taken;
    int first_bad;
    int reform;
    int shown;
    bit discard;
    bit inject_request;

    ref_request = REQ_NONE;
    first_bad = first_bad_lane();
    discard = (first_bad >= 0);
    reform = first_reform_lane();
    shown = lanes_shown();
    ref_lane_limit = RENAME_WIDTH;
    for (int k = 0; k < shown; k++) begin
      if (marked_in_place(ref_queue[k])) begin
        ref_queue[k].formed_end = 1;
        ref_queue[k].formed_taken = cut_pred.taken;
      end
    end

    // Rename takes the lanes that survive the squash, up to a failing one or
    // one withdrawn for forming again
    taken = 0;
    if (rename_ready) begin
      int presented;
      presented = shown;
      if (discard) presented = first_bad;
      if (reform >= 0 && reform < presented) presented = reform;
      for (int k = 0; k < presented; k++) begin
        if (squash_valid && pos_squashed(ref_queue[0].entry.pos, squash.pos)) break;
        if (!ref_queue[0].counted) count_delivered(ref_queue[0]);
        void'(ref_queue.pop_front());
        taken++;
      end
    end

    if (trace) begin
      if (squash_valid) begin
        $display("%0d squash %0d:%0d.%0d delivery only %0b refetch %0b target %0b %h", cycle,
                 squash.pos.ptr.wrap, squash.pos.ptr.idx, squash.pos.offset, squash.delivery_only,
                 squash_refetch, predict_valid, predict_va);
      end
      if (discard) $display("%0d discard at lane %0d", cycle, first_bad);
      for (int lane = 0; lane < lanes_offered; lane++) begin
        if (decode_ready) begin
          $display("%0d write %0d:%0d.%0d end %0b", cycle, decode_entry[lane].pos.ptr.wrap,
                   decode_entry[lane].pos.ptr.idx, decode_entry[lane].pos.offset,
                   decode_entry[lane].end_of_block);
        end
      end
    end

    // Writes, then the squash. A discard drops this cycle's writes.
    if (decode_ready) begin
      bit first_written;
      first_written = (lanes_offered != 0) &&
          !(squash_valid && pos_squashed(source[0].pos, squash.pos)) && !discard;
      for (int lane = 0; lane < lanes_offered; lane++) begin
        ref_item_t item;
        item = '{default: 0};
        item.entry = source.pop_front();
        item.slot = -1;
        if (lane == 0 && ref_inject_pending && first_written) begin
          item.parity_bad = (inject_bit < 10'(ENTRY_W + 1));
          item.slot = (int'(head_at_start) + taken + ref_queue.size()) % UQ_DEPTH;
          inject_written = 1;
          inject_deadline = cycle + 3;
          if (item.parity_bad) cov[COV_PARITY_INJECT]++;
          else cov[COV_INJECT_PAST_WORD]++;
        end
        if (!discard) ref_queue.push_back(item);
      end
      // A squashed lane is never written, so an armed flip waits for a write
      if (first_written) ref_inject_pending = 0;
    end
    if (squash_valid) begin
      while (ref_queue.size() != 0 && pos_squashed(
          ref_queue[ref_queue.size()-1].entry.pos, squash.pos
      )) begin
        void'(ref_queue.pop_back());
      end
      // A squash at or before the point moves it. A cut goes on at the next
      // entry, which reuses the index when the cut empties its own.
      if (pos_squashed(ref_restart, squash.pos)) begin
        if (squash_refetch) begin
          ref_restart = squash.pos;
          ref_restart_pc_known = 0;
          ref_prior_known = 0;
        end else begin
          ref_prior_count = 0;
          ref_prior_known = 1;
          ref_restart.ptr = (squash.pos.offset == '0) ? squash.pos.ptr : squash.pos.ptr + 1'b1;
          ref_restart.offset = '0;
          ref_restart_pc = predict_va;
          ref_restart_pc_known = predict_valid;
        end
      end
    end

    // Discard: the lanes in front of the failing one stay and count as
    // delivered, and everything behind them is dropped
    if (discard) begin
      ref_item_t failing;
      int kept;
      kept = ((reform >= 0 && reform < first_bad) ? reform : first_bad) - taken;
      failing = ref_queue[kept];
      for (int k = 0; k < kept; k++) begin
        if (!ref_queue[k].counted) count_delivered(ref_queue[k]);
        ref_queue[k].counted = 1;
      end
      while (ref_queue.size() > kept) void'(ref_queue.pop_back());
      if (failing.parity_bad) begin
        ref_request = REQ_RESTART;
        ref_reports_due++;
        ref_report_deadline = cycle + 3;
        ref_report_location = failing.slot;
      end else if (ref_restart.offset == '0) begin
        ref_request = REQ_FTQ_ERROR;
        cov[COV_FTQ_ERROR_START]++;
      end else begin
        ref_request = REQ_RESTART;
        cov[COV_FTQ_ERROR_INSIDE]++;
      end
    end
    ref_ready = (64 - ref_queue.size()) >= BLOCK_MAX_INSTS;

    // A withdrawn lane and everything behind it leave the output lanes for
    // a cycle
    if (reform >= 0 && !discard && reform - taken < ref_queue.size()) begin
      ref_lane_limit = reform - taken;
      for (int k = ref_lane_limit; k < ref_queue.size(); k++) ref_queue[k].in_lanes = 0;
    end

    // Output lanes take the FTQ error flag and their end mark when they are
    // loaded
    for (int k = 0; k < lanes_shown(); k++) begin
      if (!ref_queue[k].in_lanes) begin
        ref_queue[k].in_lanes = 1;
        ref_queue[k].formed_end = expected_uop(ref_queue[k].entry).end_of_block;
        ref_queue[k].formed_taken = expected_uop(ref_queue[k].entry).pred_taken;
        ref_queue[k].ftq_bad = ftq_table[ref_queue[k].entry.pos.ptr.idx].error;
      end
    end

    inject_request = inject.arm && (inject.array == ARRAY_UQ);
    if (inject_request && !ref_inject_seen) ref_inject_pending = 1;
    ref_inject_seen = inject_request;
    if (inject_done_seen) begin
      if (!inject_written) fail("injection done before its write");
      inject_armed = 0;
      inject_done_seen = 0;
    end

    // Source after a squash: drop what is squashed, then refetch the block
    // from the squash offset or start the next block
    if (squash_valid) begin
      while (source.size() != 0 && pos_squashed(
          source[source.size()-1].pos, squash.pos
      )) begin
        void'(source.pop_back());
      end
      gen_stopped = 0;
      if (squash_refetch) begin
        gen_ptr = squash.pos.ptr;
        gen_offset = squash.pos.offset;
        gen_left = $urandom_range(8, 1);
        gen_count = 0;
        gen_in_block = 1;
      end else begin
        // An entry squashed at its start is emptied, and the FTQ gives its
        // index to the next block
        gen_ptr = (squash.pos.offset == '0) ? squash.pos.ptr : squash.pos.ptr + 1'b1;
        gen_in_block = 0;
        if (no_fault_in_flight() && $urandom_range(9) == 0) begin
          gen_fault_next = 1;
          fault_pc = {$urandom, $urandom};
        end
      end
    end

    if (taken != 0 || ref_queue.size() == 0 || inject_armed) idle_cycles = 0;
    else idle_cycles++;
    if (idle_cycles > WATCHDOG_CYCLES) $fatal(1, "no delivery for %0d cycles", idle_cycles);
  endtask

  function automatic bit no_fault_in_flight();
    foreach (ref_queue[i]) if (ftq_table[ref_queue[i].entry.pos.ptr.idx].addr_fault) return 0;
    foreach (source[i]) if (ftq_table[source[i].pos.ptr.idx].addr_fault) return 0;
    return 1;
  endfunction

  task automatic reset_models();
    ref_queue.delete();
    source.delete();
    ref_restart = '0;
    ref_restart_pc = '0;
    ref_restart_pc_known = 0;
    ref_prior_count = 0;
    ref_prior_known = 1;
    ref_request = REQ_NONE;
    ref_lane_limit = RENAME_WIDTH;
    ref_reports_due = 0;
    ref_report_location = -1;
    inject_armed = 0;
    inject_written = 0;
    inject_done_seen = 0;
    idle_error_left = 0;
    foreach (ftq_table[i]) ftq_table[i].error = 0;
    ref_ready = 0;
    ref_inject_seen = 0;
    ref_inject_pending = 0;
    gen_ptr = '0;
    gen_in_block = 0;
    gen_stopped = 0;
    gen_fault_next = 0;
    idle_cycles = 0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    drive_idle();
    reset_models();
    repeat (cycles) begin
      #1;
      if (decode_ready !== 1'b0 || uc_ready !== 1'b0 || rename_valid !== '0) begin
        fail("valid or ready high in reset");
      end
      @(negedge clk);
    end
    rst_n = 1;
    reset_done_this_cycle = 1;
  endtask

  // One cycle from a falling edge: stimulus, checks and the reference step
  // The micro-op cache cases drive a path that the reference queue does not
  // model, so they check their own outcome instead
  function automatic bit model_on();
    return directed < DIRECTED_CACHE_WAITS;
  endfunction

  task automatic run_cycle();
    drive_idle();
    #1;
    if (model_on()) begin
      sample_requests();
      head_at_start = u_dut.head_q;
    end
    if (directed != DIRECTED_NONE) drive_directed();
    else drive_cycle();
    #1;
    if (model_on()) check_cycle();
    check_directed();
    @(posedge clk);
    if (model_on()) ref_step();
    reset_done_this_cycle = 0;
    cycle++;
  endtask

  int unsigned seed;
  int unsigned cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_lth_uop_queue: seed %0d, %0d cycles", seed, cycles);

    errors = 0;
    cycle = 0;
    directed = DIRECTED_NONE;
    foreach (cov[i]) cov[i] = 0;
    foreach (ftq_table[i]) ftq_table[i] = '0;
    ctx.priv = PRIV_S;
    ctx.mode = SATP_SV39;
    ctx.asid = 16'd1;
    fault_pc = {$urandom, $urandom};
    source_rate = 8;
    rename_rate = 7;
    drive_idle();
    reset_done_this_cycle = 0;
    // A real falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1;
    #1 rst_n = 0;
    apply_reset(3);

    // Directed cases, each from reset and followed by random traffic
    for (int which = 1; which < directed.num(); which++) begin
      directed = directed_e'(which);
      for (directed_step = 0; directed_step < 40; directed_step++) begin
        if (directed_step != 0) @(negedge clk);
        run_cycle();
      end
      directed = DIRECTED_NONE;
      apply_reset(2);
    end

    while (cycle < int'(cycles)) begin
      if (cycle % 25000 == 20000) begin
        cov[COV_RESET_MID_TRAFFIC]++;
        apply_reset($urandom_range(4, 1));
      end else if (!reset_done_this_cycle) begin
        @(negedge clk);
      end
      run_cycle();
    end

    for (int i = 0; i < COV_COUNT; i++) begin
      cov_e item;
      item = cov_e'(i);
      $display("  %-26s %0d", item.name(), cov[i]);
      if (cov[i] == 0) fail($sformatf("scenario %s never happened", item.name()));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: tb_lth_uop_queue seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

  initial begin
    #(64'd20 * 64'd1000000);
    $fatal(1, "testbench time limit reached");
  end

endmodule

// Random testbench for lth_uop_queue with a block source, a model FTQ address
// table and a reference queue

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
  } ref_item_t;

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
    COV_COUNT
  } cov_e;

  logic clk;
  logic rst_n;

  lth_ctx_t ctx;
  logic squash_valid;
  bit squash_refetch;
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

  // Reference queue and statistics
  ref_item_t ref_queue[$];
  int cov[COV_COUNT];
  bit trace;
  lth_fetch_pos_t ref_restart;
  bit ref_ready;
  bit ref_inject_seen;
  bit ref_inject_pending;
  int errors;
  int cycle;
  int idle_cycles;

  lth_uop_queue u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .recovery_uq_ctx          (ctx),
      .recovery_uq_squash_valid (squash_valid),
      .recovery_uq_squash       (squash),
      .recovery_uq_hold_valid   (1'b0),
      .recovery_uq_continue     (squash_refetch),
      .recovery_uq_hold_ptr     ('0),
      .recovery_uq_hold_offset  ('0),
      .decode_uq_valid_d1       (decode_valid),
      .decode_uq_entry_d1       (decode_entry),
      .uq_decode_ready_d1       (decode_ready),
      .uc_uq_valid_u2           (uc_valid),
      .uc_uq_entry_u2           (uc_entry),
      .uq_uc_ready_u2           (uc_ready),
      .uq_ftq_addr_idx_q        (addr_idx),
      .ftq_uq_addr_q            (addr),
      .ftq_uq_fault_pc          (fault_pc),
      .uq_recovery_restart_valid(restart_valid),
      .uq_recovery_restart_pos  (restart_pos),
      .uq_rename_valid          (rename_valid),
      .uq_rename_uop            (rename_uop),
      .rename_uq_ready          (rename_ready),
      .recovery_uq_restart_valid  (1'b0),
      .recovery_uq_restart_va     ('0),
      .recovery_uq_cut_end        (squash_valid && !squash.delivery_only && !squash_refetch),
      .uq_recovery_restart_prior  (),
      .uq_recovery_restart_va     (),
      .uq_recovery_ftq_error_valid(),
      .uq_recovery_ftq_error_pc   (),
      .ras_uq_inject            (inject),
      .uq_ras_err_valid         (),
      .uq_ras_err               (),
      .uq_ras_inject_done       ()
  );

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
        gen_in_block   = 0;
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
    logic [VA_W-1:0] va;
    if (a.addr_fault) return fault_pc;
    va = a.start_va + VA_W'(e.pos.offset);
    return va_extend(va, mode);
  endfunction

  function automatic lth_uop_t expected_uop(lth_uq_entry_t e);
    lth_uop_t u;
    lth_ftq_addr_t a;
    lth_satp_mode_e mode;
    a = ftq_table[e.pos.ptr.idx];
    mode = ctx_mode(ctx);
    u.pc = expected_pc(e, a, mode);
    u.ftq_idx = e.pos.ptr.idx;
    u.offset = e.pos.offset;
    u.rvc = e.rvc;
    u.raw = e.raw;
    // The end comes from the FTQ entry, except on a faulting micro-op
    if (a.addr_fault || e.exc != EXC_NONE) begin
      u.end_of_block = e.end_of_block;
    end else begin
      u.end_of_block = (7'(e.pos.offset) + (e.rvc ? 7'd2 : 7'd4)) >= 7'(a.end_offset);
    end
    u.pred_taken = u.end_of_block && a.taken;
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

  task automatic drive_idle();
    squash_valid = 0;
    squash_refetch = 0;
    squash = '0;
    decode_valid = '0;
    decode_entry = '0;
    uc_valid = '0;
    uc_entry = '0;
    rename_ready = 0;
    inject = '0;
    inject.array = ARRAY_IC_TAG;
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
      if (ref_queue[k].entry.pos.ptr == point.ptr && !pos_squashed(ref_queue[k].entry.pos, point) &&
          !ftq_table[point.ptr.idx].addr_fault && point.offset <= BLOCK_OFFSET_W'(30)) begin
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
  endtask

  task automatic drive_cycle();
    bit no_fault_in_flight;
    drive_idle();

    // Recovery
    if ($urandom_range(
            59
        ) == 0 || (gen_stopped && ref_queue.size() == 0 && source.size() == 0 && $urandom_range(
            7
        ) == 0)) begin
      choose_squash();
    end

    // Rename: stalls come in bursts
    if ($urandom_range(99) < 3) rename_rate = $urandom_range(10);
    rename_ready = ($urandom_range(9) < rename_rate);

    // Decode lanes
    if ($urandom_range(99) < 3) source_rate = $urandom_range(10, 2);
    generate_uops();
    lanes_offered = 0;
    if ($urandom_range(9) < source_rate || reset_done_this_cycle) begin
      lanes_offered = $urandom_range(DECODE_WIDTH, 1);
      if (lanes_offered > source.size()) lanes_offered = source.size();
      for (int lane = 0; lane < lanes_offered; lane++) begin
        decode_valid[lane] = 1'b1;
        decode_entry[lane] = source[lane];
      end
      if (reset_done_this_cycle && lanes_offered != 0) cov[COV_FIRST_CYCLE_WRITE]++;
    end

    // Injection armed for another class, which the queue must ignore. The
    // queue's own parity errors discard and restart, which the top-level
    // injection tests check.
    if ($urandom_range(299) == 0) begin
      inject.arm = 1;
      inject.array = ARRAY_ITLB;
      inject.bit_index = 10'(ENTRY_W);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks before the rising edge
  // ---------------------------------------------------------------------------

  task automatic check_cycle();
    int expected_count;
    bit expected_ready;

    expected_count = (ref_queue.size() < RENAME_WIDTH) ? ref_queue.size() : RENAME_WIDTH;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      bit want;
      // Lanes at or after a squash point are withdrawn in the squash cycle
      want = (k < expected_count) &&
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
          fail($sformatf("lane %0d micro-op %0d:%0d.%0d\n  got      end %b taken %b next %h pc %h\n  expected end %b taken %b next %h pc %h",
                         k, ref_queue[k].entry.pos.ptr.wrap, ref_queue[k].entry.pos.ptr.idx,
                         ref_queue[k].entry.pos.offset, rename_uop[k].end_of_block,
                         rename_uop[k].pred_taken, rename_uop[k].pred_next_pc, rename_uop[k].pc,
                         u.end_of_block, u.pred_taken, u.pred_next_pc, u.pc));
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
    if (restart_valid !== 1'b0) fail("restart valid");
    // The position counts only with a restart, which this testbench never
    // raises since the queue's own errors discard and restart
    if (restart_valid && restart_pos !== ref_restart) begin
      fail($sformatf("restart position %p, expected %p", restart_pos, ref_restart));
    end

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

  // ---------------------------------------------------------------------------
  // Reference update at the rising edge
  // ---------------------------------------------------------------------------

  task automatic ref_step();
    int taken;
    lth_fetch_pos_t candidate;
    bit inject_request;

    // Rename takes the lanes that survive the squash
    taken = 0;
    candidate = ref_restart;
    if (rename_ready) begin
      int presented;
      presented = (ref_queue.size() < RENAME_WIDTH) ? ref_queue.size() : RENAME_WIDTH;
      for (int k = 0; k < presented; k++) begin
        if (squash_valid && pos_squashed(ref_queue[0].entry.pos, squash.pos)) break;
        if (expected_uop(ref_queue[0].entry).end_of_block) begin
          candidate.ptr = ref_queue[0].entry.pos.ptr + 1'b1;
          candidate.offset = '0;
        end else begin
          candidate.ptr = ref_queue[0].entry.pos.ptr;
          candidate.offset = ref_queue[0].entry.pos.offset + (ref_queue[0].entry.rvc ? 2 : 4);
        end
        void'(ref_queue.pop_front());
        taken++;
      end
    end

    if (trace) begin
      if (squash_valid) begin
        $display("%0d squash %0d:%0d.%0d refetch %0b", cycle, squash.pos.ptr.wrap,
                 squash.pos.ptr.idx, squash.pos.offset, squash_refetch);
      end
      for (int lane = 0; lane < lanes_offered; lane++) begin
        if (decode_ready) begin
          $display("%0d write %0d:%0d.%0d end %0b", cycle, decode_entry[lane].pos.ptr.wrap,
                   decode_entry[lane].pos.ptr.idx, decode_entry[lane].pos.offset,
                   decode_entry[lane].end_of_block);
        end
      end
    end

    // Writes, then the squash
    if (decode_ready) begin
      bit first_written;
      first_written = (lanes_offered != 0) &&
          !(squash_valid && pos_squashed(source[0].pos, squash.pos));
      for (int lane = 0; lane < lanes_offered; lane++) begin
        ref_item_t item;
        item.entry = source.pop_front();
        item.parity_bad = (lane == 0) && ref_inject_pending;
        ref_queue.push_back(item);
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
      if (pos_squashed(candidate, squash.pos)) candidate = squash.pos;
    end
    ref_restart = candidate;
    ref_ready = (64 - ref_queue.size()) >= BLOCK_MAX_INSTS;

    inject_request = inject.arm && (inject.array == ARRAY_UQ);
    if (inject_request && !ref_inject_seen) ref_inject_pending = 1;
    ref_inject_seen = inject_request;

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

    if (taken != 0 || ref_queue.size() == 0) idle_cycles = 0;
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

  int unsigned seed;
  int unsigned cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_lth_uop_queue: seed %0d, %0d cycles", seed, cycles);

    errors = 0;
    cycle  = 0;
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

    while (cycle < int'(cycles)) begin
      if (cycle % 25000 == 20000) begin
        cov[COV_RESET_MID_TRAFFIC]++;
        apply_reset($urandom_range(4, 1));
      end else if (cycle != 0) begin
        @(negedge clk);
      end
      drive_cycle();
      #1;
      check_cycle();
      @(posedge clk);
      ref_step();
      reset_done_this_cycle = 0;
      cycle++;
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

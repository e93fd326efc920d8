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
  localparam int unsigned POS_W = $bits(lth_fetch_pos_t);
  // Entries this far from the head are past the bank read registers
  localparam int unsigned BACKDOOR_MIN_INDEX = RENAME_WIDTH + UQ_WRITE_WIDTH;

  // A micro-op in the reference queue. The FTQ error flag is the one the
  // address table gave when the micro-op entered the output lanes.
  typedef struct {
    lth_uq_entry_t entry;
    bit parity_bad;
    bit loaded;
    bit addr_bad;
    bit counted;
  } ref_item_t;

  typedef enum int {
    REQ_NONE,
    REQ_RESTART,
    REQ_FTQ_ERROR
  } request_e;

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
    COV_INJECT,
    COV_INJECT_DONE,
    COV_INJECT_OUT_OF_RANGE,
    COV_INJECT_CANCEL,
    COV_BACKDOOR,
    COV_PARITY_DISCARD,
    COV_FTQ_ERROR_DISCARD,
    COV_DISCARD_PART_TAKEN,
    COV_DISCARD_STALLED,
    COV_DISCARD_WITH_SQUASH,
    COV_DISCARD_KEPT,
    COV_RESTART_TAKEN,
    COV_RESTART_LOSES,
    COV_RESTART_COVERED,
    COV_FTQ_ERROR_TAKEN,
    COV_FTQ_ERROR_REWIND,
    COV_RESTART_MID_BLOCK,
    COV_RESTART_PRIOR_COND,
    COV_BACK_END_DELIVERED,
    COV_COUNT
  } cov_e;

  logic clk;
  logic rst_n;

  lth_ctx_t ctx;
  logic squash_valid;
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
  logic restart_va_valid;
  logic [XLEN-1:0] restart_va;
  logic cut_end;
  logic restart_valid;
  lth_fetch_pos_t restart_pos;
  lth_block_prior_t restart_prior;
  logic ftq_error_valid;
  logic [XLEN-1:0] ftq_error_pc;
  logic err_valid;
  lth_err_report_t err;
  logic inject_done;
  logic [RENAME_WIDTH-1:0] rename_valid;
  lth_uop_t [RENAME_WIDTH-1:0] rename_uop;
  logic rename_ready;
  lth_inject_t inject;

  // Reference queue and statistics
  ref_item_t ref_queue[$];
  int cov[COV_COUNT];
  bit trace;
  lth_fetch_pos_t ref_restart;
  lth_block_prior_t ref_prior;
  logic [XLEN-1:0] ref_next_pc;
  request_e ref_request;
  bit ref_err_valid;
  int ref_err_location;
  int ref_head;
  bit ref_ready;
  bit ref_inject_seen;
  bit ref_inject_pending;
  bit ref_inject_done;
  bit ref_inject_in_range;
  // Register bank model: the arm stays up until the queue reports done
  bit inject_armed;
  lth_array_e inject_array;
  int inject_bit;
  int inject_cancel_cycle;
  // Recovery model: a queue request seen in this cycle is applied next cycle
  request_e pending_request;
  lth_fetch_pos_t pending_pos;
  logic [XLEN-1:0] pending_pc;
  // Last micro-op rename took, for back-end redirects at delivered ones
  bit delivered_valid;
  lth_uq_entry_t delivered_last;
  int errors;
  int cycle;
  int idle_cycles;

  lth_uop_queue u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .recovery_uq_ctx            (ctx),
      .recovery_uq_squash_valid   (squash_valid),
      .recovery_uq_squash         (squash),
      .decode_uq_valid_d1         (decode_valid),
      .decode_uq_entry_d1         (decode_entry),
      .uq_decode_ready_d1         (decode_ready),
      .uc_uq_valid_u2             (uc_valid),
      .uc_uq_entry_u2             (uc_entry),
      .uq_uc_ready_u2             (uc_ready),
      .uq_ftq_addr_idx_q          (addr_idx),
      .ftq_uq_addr_q              (addr),
      .ftq_uq_fault_pc            (fault_pc),
      .recovery_uq_restart_valid  (restart_va_valid),
      .recovery_uq_restart_va     (restart_va),
      .recovery_uq_cut_end        (cut_end),
      .uq_recovery_restart_valid  (restart_valid),
      .uq_recovery_restart_pos    (restart_pos),
      .uq_recovery_restart_prior  (restart_prior),
      .uq_recovery_ftq_error_valid(ftq_error_valid),
      .uq_recovery_ftq_error_pc   (ftq_error_pc),
      .uq_rename_valid            (rename_valid),
      .uq_rename_uop              (rename_uop),
      .rename_uq_ready            (rename_ready),
      .ras_uq_inject              (inject),
      .uq_ras_err_valid           (err_valid),
      .uq_ras_err                 (err),
      .uq_ras_inject_done         (inject_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model FTQ address table, read combinationally like the real one
  // ---------------------------------------------------------------------------

  lth_ftq_addr_t ftq_table[FTQ_DEPTH];

  // The table is written from tasks, so every write also bumps a version
  // number that this block reads, which makes it evaluate again
  int table_version;
  bit repair_valid;
  logic [FTQ_IDX_W-1:0] repair_idx;

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      addr[k] = ftq_table[addr_idx[k]];
      if (table_version < 0) addr[k] = '0;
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
    ftq_table[gen_ptr.idx].error = ($urandom_range(149) == 0);
    table_version++;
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
    u.end_of_block = e.end_of_block;
    u.pred_taken = e.end_of_block && a.taken;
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
  bit squash_refetch;
  bit squash_from_request;
  bit reset_done_this_cycle;

  task automatic drive_idle();
    squash_valid = 0;
    squash = '0;
    squash_refetch = 0;
    squash_from_request = 0;
    restart_va_valid = 0;
    restart_va = '0;
    cut_end = 0;
    decode_valid = '0;
    decode_entry = '0;
    uc_valid = '0;
    uc_entry = '0;
    rename_ready = 0;
    inject = '0;
    inject.array = ARRAY_IC_TAG;
  endtask

  // A redirect that is not delivery-only restarts prediction at a new target
  // and, unless the entry goes on at the squash point, ends the entry there
  task automatic set_redirect(bit continues);
    restart_va_valid = 1;
    restart_va = {$urandom, $urandom};
    cut_end = !continues;
  endtask

  // The context changes only at a redirect older than every micro-op
  task automatic maybe_change_context(lth_fetch_pos_t point);
    int total;
    total = ref_queue.size() + source.size();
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

  // Picks a squash point among the micro-ops in flight, or now and then a
  // back-end redirect at the last micro-op rename took
  task automatic choose_squash();
    int total;
    int pick;
    lth_fetch_pos_t point;
    lth_uq_entry_t picked;
    bit everything;
    total = ref_queue.size() + source.size();
    everything = ($urandom_range(4) == 0);
    if (delivered_valid && ($urandom_range(5) == 0)) begin
      // Exception at the micro-op, or a mispredict that ends the entry after it
      point = delivered_last.pos;
      if ($urandom_range(1) == 1) begin
        point.offset = point.offset + (delivered_last.rvc ? BLOCK_OFFSET_W'(2) : BLOCK_OFFSET_W'(4));
      end
      squash_valid = 1;
      squash.pos = point;
      squash.delivery_only = 0;
      squash_refetch = 0;
      set_redirect(0);
      maybe_change_context(point);
      cov[COV_BACK_END_DELIVERED]++;
      return;
    end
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
      end
    end
    squash_valid = 1;
    squash.pos = point;
    squash.delivery_only = ($urandom_range(3) == 0);
    squash_refetch = (total != 0) && ($urandom_range(1) == 1) &&
        (point.offset <= BLOCK_OFFSET_W'(30));
    if (!squash.delivery_only) set_redirect(squash_refetch);
    maybe_change_context(point);
  endtask

  // Recovery: the queue request of the last cycle against this cycle's other
  // redirect, the older point winning. A request already covered by the
  // squash in effect when it was raised is dropped.
  task automatic apply_request();
    if (pending_request == REQ_NONE) return;
    if (squash_valid && pos_squashed(pending_pos, squash.pos)) begin
      cov[COV_RESTART_LOSES]++;
      return;
    end
    squash_valid = 1;
    squash.pos = pending_pos;
    squash_from_request = 1;
    restart_va_valid = 0;
    restart_va = '0;
    cut_end = 0;
    if (pending_request == REQ_RESTART) begin
      squash.delivery_only = 1;
      squash_refetch = 1;
      cov[COV_RESTART_TAKEN]++;
    end else begin
      squash.delivery_only = 0;
      squash_refetch = 0;
      restart_va_valid = 1;
      restart_va = pending_pc;
      cut_end = 1;
      cov[COV_FTQ_ERROR_TAKEN]++;
    end
  endtask

  function automatic int lanes_held();
    return (ref_queue.size() < RENAME_WIDTH) ? ref_queue.size() : RENAME_WIDTH;
  endfunction

  function automatic bit bad_at_output();
    for (int k = 0; k < lanes_held(); k++) begin
      if (ref_queue[k].parity_bad || ref_queue[k].addr_bad) return 1;
    end
    return 0;
  endfunction

  task automatic drive_cycle();
    drive_idle();
    if (repair_valid) begin
      ftq_table[repair_idx].error = 1'b0;
      table_version++;
      repair_valid = 0;
    end

    // Recovery. A micro-op that fails at the output often meets a redirect
    // in the same cycle.
    if ($urandom_range(
            59
        ) == 0 || (gen_stopped && ref_queue.size() == 0 && source.size() == 0 && $urandom_range(
            7
        ) == 0) || (bad_at_output() && $urandom_range(
            2
        ) == 0) || ((ref_request != REQ_NONE) && $urandom_range(
            2
        ) == 0) || ((pending_request != REQ_NONE) && $urandom_range(
            3
        ) == 0)) begin
      choose_squash();
    end
    apply_request();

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

    // FTQ fields of a block in flight fail their check from now on. The
    // micro-ops already in the output lanes keep the flag they were read with.
    if ($urandom_range(399) == 0 && ref_queue.size() != 0) begin
      ftq_table[ref_queue[$urandom_range(ref_queue.size()-1)].entry.pos.ptr.idx].error = 1'b1;
      table_version++;
    end

    // Backdoor flip of a stored micro-op that has not reached the bank read
    // registers, away from its position field
    if ($urandom_range(199) == 0 && ref_queue.size() > BACKDOOR_MIN_INDEX) begin
      int index;
      int slot;
      int flip;
      index = $urandom_range(ref_queue.size() - 1, BACKDOOR_MIN_INDEX);
      if (!ref_queue[index].parity_bad) begin
        slot = (ref_head + index) % 64;
        flip = ($urandom_range(3) == 0) ? ENTRY_W : $urandom_range(ENTRY_W - POS_W - 1);
        backdoor_flip(slot % UQ_WRITE_WIDTH, slot / UQ_WRITE_WIDTH, flip);
        ref_queue[index].parity_bad = 1;
        cov[COV_BACKDOOR]++;
      end
    end

    // Register bank: arm now and then, with the parity bit, a data bit away
    // from the position, or a bit past the word; cancel now and then
    if (!inject_armed && $urandom_range(299) == 0) begin
      int pick;
      inject_armed = 1;
      inject_array = ($urandom_range(3) == 0) ? ARRAY_ITLB : ARRAY_UQ;
      pick = $urandom_range(5);
      inject_bit = (pick == 0) ?
          1000 : ((pick == 1) ? $urandom_range(ENTRY_W - POS_W - 1) : ENTRY_W);
      inject_cancel_cycle = ($urandom_range(7) == 0) ? cycle + $urandom_range(2) : -1;
    end else if (inject_armed && (cycle == inject_cancel_cycle || inject_array != ARRAY_UQ)) begin
      inject_armed = 0;
      if (inject_array == ARRAY_UQ) cov[COV_INJECT_CANCEL]++;
    end
    inject.arm = inject_armed;
    inject.array = inject_armed ? inject_array : ARRAY_IC_TAG;
    inject.bit_index = 10'(inject_bit);
  endtask

  function automatic void backdoor_flip(int bank, int row, int bit_index);
    case (bank)
      0: u_dut.g_bank[0].u_bank.backdoor_flip(row, bit_index);
      1: u_dut.g_bank[1].u_bank.backdoor_flip(row, bit_index);
      2: u_dut.g_bank[2].u_bank.backdoor_flip(row, bit_index);
      3: u_dut.g_bank[3].u_bank.backdoor_flip(row, bit_index);
      4: u_dut.g_bank[4].u_bank.backdoor_flip(row, bit_index);
      5: u_dut.g_bank[5].u_bank.backdoor_flip(row, bit_index);
      6: u_dut.g_bank[6].u_bank.backdoor_flip(row, bit_index);
      default: u_dut.g_bank[7].u_bank.backdoor_flip(row, bit_index);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Checks before the rising edge
  // ---------------------------------------------------------------------------

  // First output lane that failed a check, or the number of lanes held
  function automatic int first_bad_lane();
    for (int k = 0; k < lanes_held(); k++) begin
      if (ref_queue[k].parity_bad || ref_queue[k].addr_bad) return k;
    end
    return lanes_held();
  endfunction

  task automatic check_cycle();
    int expected_count;
    int first_bad;
    bit expected_ready;

    expected_count = lanes_held();
    first_bad = first_bad_lane();
    if (trace) begin
      $display("%0d lanes %0d parity %b addr %b, model first bad %0d", cycle, u_dut.out_count_q,
               u_dut.uq_parity_error_q, u_dut.out_addr_error_q, first_bad);
      for (int k = 0; k < expected_count; k++) begin
        $display("%0d   item %0d:%0d.%0d parity %0b addr %0b table %0b", cycle,
                 ref_queue[k].entry.pos.ptr.wrap, ref_queue[k].entry.pos.ptr.idx,
                 ref_queue[k].entry.pos.offset, ref_queue[k].parity_bad, ref_queue[k].addr_bad,
                 ftq_table[ref_queue[k].entry.pos.ptr.idx].error);
      end
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      bit want;
      // Lanes at or after a squash point are withdrawn in the squash cycle,
      // and lanes from the first failing one on are never offered
      want = (k < first_bad) && !(squash_valid && pos_squashed(ref_queue[k].entry.pos, squash.pos));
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
          fail($sformatf("lane %0d micro-op\n  got      %p\n  expected %p", k, rename_uop[k], u));
        end
        if (u_dut.uq_parity_error_q[k] !== 1'b0 || u_dut.out_addr_error_q[k] !== 1'b0) begin
          fail($sformatf("lane %0d offered with an error flag", k));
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
    if (restart_valid !== (ref_request == REQ_RESTART)) begin
      fail($sformatf("restart valid %b, expected %s", restart_valid, ref_request.name()));
    end
    if (ftq_error_valid !== (ref_request == REQ_FTQ_ERROR)) begin
      fail($sformatf("FTQ error valid %b, expected %s", ftq_error_valid, ref_request.name()));
    end
    if (restart_pos !== ref_restart) begin
      fail($sformatf("restart position %p, expected %p", restart_pos, ref_restart));
    end
    if (restart_prior !== ref_prior) begin
      fail($sformatf("restart prior %p, expected %p", restart_prior, ref_prior));
    end
    if (ref_request == REQ_FTQ_ERROR && ftq_error_pc !== ref_next_pc) begin
      fail($sformatf("FTQ error PC %h, expected %h", ftq_error_pc, ref_next_pc));
    end
    if (ref_request != REQ_NONE && ref_restart.offset != '0) begin
      cov[COV_RESTART_MID_BLOCK]++;
      if (ref_prior.cond_mask != '0) cov[COV_RESTART_PRIOR_COND]++;
    end
    if (err_valid !== ref_err_valid) begin
      fail($sformatf("error report valid %b, expected %b", err_valid, ref_err_valid));
    end else if (ref_err_valid && (err.array != ARRAY_UQ || err.corrected != 1'b1 ||
                                   int'(err.location) != ref_err_location)) begin
      fail($sformatf("error report %p, expected slot %0d", err, ref_err_location));
    end
    if (inject_done !== ref_inject_done) begin
      fail($sformatf("injection done %b, expected %b", inject_done, ref_inject_done));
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
    if (first_bad < expected_count) begin
      if (ref_queue[first_bad].addr_bad) cov[COV_FTQ_ERROR_DISCARD]++;
      else cov[COV_PARITY_DISCARD]++;
      if (rename_ready && first_bad != 0) cov[COV_DISCARD_PART_TAKEN]++;
      if (!rename_ready) cov[COV_DISCARD_STALLED]++;
      if (squash_valid && !squash_from_request) cov[COV_DISCARD_WITH_SQUASH]++;
    end
    if (rename_ready && expected_count == RENAME_WIDTH && first_bad == RENAME_WIDTH) begin
      cov[COV_SIX_TAKEN]++;
    end
    if (decode_ready && lanes_offered > 1 &&
        decode_entry[0].pos.ptr != decode_entry[lanes_offered-1].pos.ptr) begin
      cov[COV_GROUP_SPANS_BLOCKS]++;
    end
    if (decode_ready && lanes_offered != 0 && ref_queue.size() == 0) cov[COV_WRITE_INTO_EMPTY]++;
  endtask

  // ---------------------------------------------------------------------------
  // Reference update at the rising edge
  // ---------------------------------------------------------------------------

  function automatic bit is_cond(lth_uq_entry_t e);
    if (e.rvc) return (e.raw[1:0] == 2'b01) && (e.raw[15:13] inside {3'b110, 3'b111});
    return (e.raw[6:0] == 7'b1100011) && !(e.raw[14:12] inside {3'd2, 3'd3});
  endfunction

  task automatic ref_step();
    int taken;
    int kept;
    int first_bad;
    int first_parity;
    bit discard;
    lth_fetch_pos_t candidate;
    lth_block_prior_t prior;
    logic [XLEN-1:0] next_pc;
    bit inject_request;
    bit wrote;
    bit drop_writes;
    bit first_bad_ftq;

    // Writes are dropped from a discard until its request has been raised
    drop_writes = (ref_request != REQ_NONE);

    // The queue request of this cycle reaches recovery at this edge, unless
    // the squash in effect already covers it
    pending_request = REQ_NONE;
    if (ref_request != REQ_NONE) begin
      if (squash_valid && pos_squashed(ref_restart, squash.pos)) begin
        cov[COV_RESTART_COVERED]++;
      end else begin
        pending_request = ref_request;
        pending_pos = ref_restart;
        pending_pc = ref_next_pc;
      end
    end

    // Dequeue checks
    first_bad = first_bad_lane();
    discard = first_bad < lanes_held();
    first_parity = -1;
    for (int k = lanes_held() - 1; k >= 0; k--) begin
      if (ref_queue[k].parity_bad) first_parity = k;
    end
    ref_err_valid = (first_parity >= 0);
    if (first_parity >= 0) ref_err_location = (ref_head + first_parity) % 64;
    first_bad_ftq = discard && ref_queue[first_bad].addr_bad;

    // Rename takes the lanes before the first failing one that survive the
    // squash. In a discard cycle without ready they stay offered instead. The
    // restart point follows them (a kept lane only once), with the
    // instructions of its block so far and the PC after the last one.
    taken = 0;
    kept = 0;
    candidate = ref_restart;
    prior = ref_prior;
    next_pc = ref_next_pc;
    if (rename_ready || discard) begin
      for (int k = 0; k < first_bad; k++) begin
        lth_uq_entry_t e;
        e = ref_queue[kept].entry;
        if (squash_valid && pos_squashed(e.pos, squash.pos)) break;
        if (!ref_queue[kept].counted) begin
          next_pc = expected_uop(e).pred_next_pc;
          if (e.pos.ptr != candidate.ptr) prior = '0;
          if (e.end_of_block) begin
            candidate.ptr = e.pos.ptr + 1'b1;
            candidate.offset = '0;
            prior = '0;
          end else begin
            candidate.ptr = e.pos.ptr;
            candidate.offset = e.pos.offset + (e.rvc ? 2 : 4);
            prior.count = prior.count + 1'b1;
            if (is_cond(e)) prior.cond_mask[e.pos.offset/2] = 1'b1;
          end
        end
        if (rename_ready) begin
          delivered_valid = 1;
          delivered_last  = e;
          void'(ref_queue.pop_front());
          taken++;
        end else begin
          ref_queue[kept].counted = 1;
          kept++;
        end
      end
    end
    ref_head = ref_head + taken;

    if (trace) begin
      if (squash_valid) begin
        $display("%0d squash %0d:%0d.%0d refetch %0b", cycle, squash.pos.ptr.wrap,
                 squash.pos.ptr.idx, squash.pos.offset, squash_refetch);
      end
      if (discard) $display("%0d discard at lane %0d, %0d taken", cycle, first_bad, taken);
      for (int lane = 0; lane < lanes_offered; lane++) begin
        if (decode_ready) begin
          $display("%0d write %0d:%0d.%0d end %0b", cycle, decode_entry[lane].pos.ptr.wrap,
                   decode_entry[lane].pos.ptr.idx, decode_entry[lane].pos.offset,
                   decode_entry[lane].end_of_block);
        end
      end
    end

    // A discard drops everything held and the lanes written in its cycle
    inject_request = inject.arm && (inject.array == ARRAY_UQ);
    wrote = 0;
    if (discard) begin
      while (ref_queue.size() > kept) void'(ref_queue.pop_back());
      if (kept != 0) cov[COV_DISCARD_KEPT]++;
    end
    if (discard || drop_writes) begin
      for (int lane = 0; lane < lanes_offered; lane++) begin
        if (decode_ready) void'(source.pop_front());
      end
    end else if (decode_ready) begin
      wrote = (lanes_offered != 0) && !(squash_valid && pos_squashed(source[0].pos, squash.pos));
      for (int lane = 0; lane < lanes_offered; lane++) begin
        ref_item_t item;
        item.entry = source.pop_front();
        item.parity_bad = (lane == 0) && ref_inject_pending && inject_request && ref_inject_in_range;
        item.loaded = 0;
        item.addr_bad = 0;
        item.counted = 0;
        ref_queue.push_back(item);
      end
    end
    if (squash_valid && !discard) begin
      while (ref_queue.size() != 0 && pos_squashed(ref_queue[ref_queue.size()-1].entry.pos,
                                                   squash.pos)) begin void'(ref_queue.pop_back());
          end
    end

    // Restart point after a squash at or before it
    if (squash_valid && pos_squashed(candidate, squash.pos)) begin
      candidate = squash.pos;
      if (!squash.delivery_only) begin
        if (cut_end && squash.pos.offset != 0) begin
          candidate.ptr = squash.pos.ptr + 1'b1;
          candidate.offset = '0;
          prior = '0;
        end else if (squash.pos.offset == 0) begin
          prior = '0;
        end
        if (restart_va_valid && (cut_end || squash.pos.offset == 0)) next_pc = restart_va;
      end
    end
    ref_restart = candidate;
    ref_prior   = prior;
    ref_next_pc = next_pc;

    // An FTQ-field error cuts its entry only when none of the entry was
    // offered, otherwise the queue only delivers again
    if (!discard) ref_request = REQ_NONE;
    else if (first_bad_ftq && candidate.offset == 0) ref_request = REQ_FTQ_ERROR;
    else ref_request = REQ_RESTART;
    if (discard && first_bad_ftq && candidate.offset != 0) cov[COV_FTQ_ERROR_REWIND]++;
    ref_ready = (64 - ref_queue.size()) >= BLOCK_MAX_INSTS;

    // Injection: one flip for each arm, done with the write that took it.
    // The register bank drops the arm once it sees done.
    if (ref_inject_done) inject_armed = 0;
    ref_inject_done = ref_inject_pending && inject_request && wrote;
    if (ref_inject_done) begin
      cov[COV_INJECT_DONE]++;
      if (!ref_inject_in_range) cov[COV_INJECT_OUT_OF_RANGE]++;
      else cov[COV_INJECT]++;
    end
    if (inject_request && !ref_inject_seen) begin
      ref_inject_pending  = 1;
      ref_inject_in_range = (inject.bit_index <= ENTRY_W);
    end else if (wrote || !inject_request) begin
      ref_inject_pending = 0;
    end
    ref_inject_seen = inject_request;

    // Micro-ops that enter the output lanes take the address table's flag
    for (int k = 0; k < lanes_held(); k++) begin
      if (!ref_queue[k].loaded) begin
        ref_queue[k].loaded   = 1;
        ref_queue[k].addr_bad = ftq_table[ref_queue[k].entry.pos.ptr.idx].error;
      end
    end

    // A rewind into the middle of an entry has the FTQ check and repair the
    // entry's fields before they are read again. The repair is applied with
    // the next cycle's inputs, away from the clock edge.
    repair_valid = squash_valid && squash.delivery_only && squash.pos.offset != 0;
    repair_idx   = squash.pos.ptr.idx;

    // Source after a squash: drop what is squashed, then refetch the block
    // from the squash offset or start a block after it. An entry cut at its
    // first byte is used again.
    if (squash_valid) begin
      while (source.size() != 0 && pos_squashed(
          source[source.size()-1].pos, squash.pos
      )) begin
        void'(source.pop_back());
      end
      gen_stopped = 0;
      if (squash_refetch && !ftq_table[squash.pos.ptr.idx].addr_fault) begin
        gen_ptr = squash.pos.ptr;
        gen_offset = squash.pos.offset;
        gen_left = $urandom_range(8, 1);
        gen_count = 0;
        gen_in_block = 1;
      end else begin
        gen_ptr = (squash.pos.offset == 0) ? squash.pos.ptr : squash.pos.ptr + 1'b1;
        gen_in_block = 0;
        if (squash.pos.offset != 0) begin
          ftq_table[squash.pos.ptr.idx].taken   = ($urandom_range(1) == 1);
          ftq_table[squash.pos.ptr.idx].next_va = random_va();
          table_version++;
        end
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
    ref_prior = '0;
    ref_next_pc = '0;
    ref_request = REQ_NONE;
    ref_err_valid = 0;
    ref_err_location = 0;
    ref_head = 0;
    ref_ready = 0;
    ref_inject_seen = 0;
    ref_inject_pending = 0;
    ref_inject_done = 0;
    ref_inject_in_range = 0;
    inject_armed = 0;
    pending_request = REQ_NONE;
    repair_valid = 0;
    delivered_valid = 0;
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
    inject_bit   = 0;
    inject_array = ARRAY_IC_TAG;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tb_lth_uop_queue: seed %0d, %0d cycles", seed, cycles);

    errors = 0;
    cycle  = 0;
    foreach (cov[i]) cov[i] = 0;
    foreach (ftq_table[i]) ftq_table[i] = '0;
    table_version = 0;
    repair_valid = 0;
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

// Assertions on the I-cache handshakes, MSHRs, fills, invalidations and parity
module lth_icache_checker
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic recovery_icache_squash_valid,
    // Only the position is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_icache_squash,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ftq_icache_req_valid_f0,
    input logic icache_ftq_req_ready_f0,
    input logic icache_ftq_prefetch_ready,
    input logic icache_itlb_req_valid_f1,
    input logic icache_itlb_pf_valid,
    input logic icache_predecode_valid_f2,
    input lth_fetch_line_t icache_predecode_line_f2,
    input logic predecode_icache_ready_f2,
    input logic icache_l2_req_valid,
    input lth_l2_req_t icache_l2_req,
    input logic l2_icache_req_ready,
    input logic l2_icache_resp_valid,
    // Only the beat number and the MSHR are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_l2_resp_t l2_icache_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic icache_l2_resp_ready,
    input logic l2_icache_inv_valid,
    input logic icache_l2_inv_ready,
    input logic icache_l2_inv_ack,

    // Internal state
    input lth_icache_mshr_e mshr_state[MSHR_COUNT],
    input lth_icache_line_pa_t mshr_line[MSHR_COUNT],
    input logic [MSHR_COUNT-1:0] mshr_marked,
    input logic [MSHR_COUNT-1:0] mshr_waiter,
    input logic [MSHR_COUNT-1:0] mshr_allocate_prefetch,
    input logic [MSHR_COUNT-1:0] mshr_allocate_demand,
    input logic mshr_take,
    input logic mshr_drop,
    input logic mshr_installed,
    input logic [MSHR_IDX_W-1:0] mshr_waiter_index,
    input logic all_arrays_read_valid,
    input logic install_valid,
    input logic [IC_SET_W-1:0] install_set,
    input logic [IC_WAY_W-1:0] install_way,
    input logic [IC_TAG_W-1:0] install_tag,
    input logic [IC_SETS-1:0][IC_WAYS-1:0] valid_bits,
    input logic [IC_WAYS-1:0] lookup_way_hit,
    input logic lookup_compare,
    input logic [IC_OUT_DEPTH-1:0] out_valid,
    input logic rewind_valid,
    input lth_icache_bq_ptr_t rewind_slot,
    input lth_icache_bq_ptr_t queue_head,
    input lth_icache_bq_ptr_t queue_tail,
    input lth_icache_bq_ptr_t queue_issue,
    input logic queue_issue_pending,
    input logic queue_issue_f0,
    // Only the position is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_icache_access_t queue_issue_access,
    input logic queue_issue_dropped,
    /* verilator lint_on UNUSEDSIGNAL */

    // Parity
    input logic [IC_SET_W-1:0] all_arrays_read_set,
    input logic [IC_HALVES-1:0] all_arrays_read_halves,
    input lth_icache_tag_word_t [IC_WAYS-1:0] arrays_tag,
    input logic [IC_WAYS-1:0][LINE_BITS-1:0] arrays_data,
    input logic [IC_WAYS-1:0] arrays_tag_error,
    input logic lookup_load,
    input logic lookup_deliver_hit,
    input logic [IC_WAY_W-1:0] lookup_hit_way,
    input logic parity_clear_valid,
    input logic [IC_SET_W-1:0] parity_clear_set,
    input logic [IC_WAYS-1:0] parity_clear_ways,
    input logic probe_clear_valid,
    input logic [IC_SET_W-1:0] probe_clear_set,
    input logic [IC_WAYS-1:0] probe_clear_ways,
    input logic [1:0] parity_queue_overflow,
    input logic parity_read_hold,

    // RAM port
    input logic lookup_grant,
    input logic lookup_first,
    input logic fill_waiting,
    input logic probe_read_waiting,

    // Installed flag of the accesses handed to the output queue
    input logic recovery_icache_fencei_valid,
    input logic lookup_deliver,
    input logic lookup_deliver_fill,
    // Only the position, installed flag, set and way are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_fetch_line_t lookup_line
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Shadow of the installed tags, to catch a line installed twice in a set
  logic [IC_TAG_W-1:0] shadow_tag[IC_SETS][IC_WAYS];
  logic duplicate_install;
  // The specification's acknowledge bound, whatever the squash rate
  localparam int unsigned INV_ACK_CYCLES = 20;

  int unsigned inv_taken;
  int unsigned inv_acked;
  int unsigned inv_age;
  int unsigned inv_allowance;
  logic [MSHR_COUNT-1:0] lines_unique;

  // Ways whose last read failed parity, kept with the access that read them
  logic read_valid_q;
  logic [IC_SET_W-1:0] read_set_q;
  logic [IC_HALVES-1:0] read_halves_q;
  logic [IC_WAYS-1:0] read_fail;
  logic [IC_WAYS-1:0] lookup_fail_q;
  logic [IC_WAYS-1:0] read_fail_valid;

  always_ff @(posedge clk) begin
    read_valid_q <= all_arrays_read_valid && rst_n;
    read_set_q <= all_arrays_read_set;
    read_halves_q <= all_arrays_read_halves;
    if (lookup_load) begin
      lookup_fail_q <= read_fail;
    end
  end

  always_comb begin
    for (int w = 0; w < IC_WAYS; w++) begin
      read_fail[w] = arrays_tag_error[w];
      for (int g = 0; g < IC_DATA_PARITY_W; g++) begin
        if (read_halves_q[g*IC_HALVES/IC_DATA_PARITY_W] &&
            ((^arrays_data[w][g*IC_PARITY_GRAIN+:IC_PARITY_GRAIN]) != arrays_tag[w].data_parity[g]))
        begin
          read_fail[w] = 1'b1;
        end
      end
      read_fail_valid[w] = read_valid_q && valid_bits[read_set_q][w] && read_fail[w];
    end
  end

  always_ff @(posedge clk) begin
    if (install_valid) begin
      shadow_tag[install_set][install_way] <= install_tag;
    end
  end

  always_comb begin
    duplicate_install = 1'b0;
    for (int w = 0; w < IC_WAYS; w++) begin
      if (install_valid && (IC_WAY_W'(w) != install_way) && valid_bits[install_set][w] &&
          (shadow_tag[install_set][w] == install_tag)) begin
        duplicate_install = 1'b1;
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      lines_unique[m] = 1'b1;
      for (int n = 0; n < MSHR_COUNT; n++) begin
        if ((n != m) && (mshr_state[m] != MSHR_FREE) && (mshr_state[n] != MSHR_FREE) &&
            (mshr_state[m] != MSHR_FULL) && (mshr_state[n] != MSHR_FULL) &&
            !mshr_marked[m] && !mshr_marked[n] && (mshr_line[m] == mshr_line[n])) begin
          lines_unique[m] = 1'b0;
        end
      end
    end
  end

  // Every fill, clear or fence.i that changes a way moves its epoch on. An
  // access keeps the epoch of its way from the cycle it enters the output
  // queue, and is first presented as installed only if that epoch still
  // holds. A fill that the access takes in its own install cycle counts
  // that install.
  localparam int unsigned ACCESS_ID_W = $bits(lth_ftq_ptr_t) + BLOCK_OFFSET_W;
  typedef logic [ACCESS_ID_W-1:0] access_id_t;
  logic [15:0] way_epoch[IC_SETS][IC_WAYS];
  logic [15:0] fencei_epoch;
  logic [31:0] access_epoch[2**ACCESS_ID_W];
  access_id_t delivered_id;
  access_id_t presented_id;
  logic presented_held_q;
  access_id_t presented_id_q;
  logic presented_current;

  assign delivered_id = {lookup_line.ptr, lookup_line.first_offset};
  assign presented_id = {icache_predecode_line_f2.ptr, icache_predecode_line_f2.first_offset};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fencei_epoch <= '0;
      presented_held_q <= 1'b0;
    end else begin
      fencei_epoch <= fencei_epoch + 16'(recovery_icache_fencei_valid);
      presented_held_q <= icache_predecode_valid_f2 && !predecode_icache_ready_f2;
    end
  end

  always_ff @(posedge clk) begin
    presented_id_q <= presented_id;
    if (install_valid) begin
      way_epoch[install_set][install_way] <= way_epoch[install_set][install_way] + 1'b1;
    end
    for (int w = 0; w < IC_WAYS; w++) begin
      if (parity_clear_valid && parity_clear_ways[w]) begin
        way_epoch[parity_clear_set][w] <= way_epoch[parity_clear_set][w] + 1'b1;
      end
    end
    if (rst_n && lookup_deliver && lookup_line.installed) begin
      access_epoch[delivered_id] <= {
        fencei_epoch, way_epoch[lookup_line.set][lookup_line.way] + 16'(lookup_deliver_fill)
      };
    end
  end

  always_comb begin
    presented_current = 1'b1;
    if (icache_predecode_valid_f2 && icache_predecode_line_f2.installed &&
        !(presented_held_q && (presented_id_q == presented_id))) begin
      presented_current = (access_epoch[presented_id] == {
        fencei_epoch, way_epoch[icache_predecode_line_f2.set][icache_predecode_line_f2.way]
      });
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_taken <= 0;
      inv_acked <= 0;
      inv_age <= 0;
      inv_allowance <= 0;
    end else begin
      inv_taken <= inv_taken + 32'(l2_icache_inv_valid && icache_l2_inv_ready);
      if (l2_icache_inv_valid && icache_l2_inv_ready) begin
        inv_age <= 0;
        inv_allowance <= INV_ACK_CYCLES;
      end else if (inv_taken != inv_acked) begin
        inv_age <= inv_age + 1;
      end
      inv_acked <= inv_acked + 32'(icache_l2_inv_ack);
      if (parity_read_hold && (inv_taken != inv_acked)) begin
        inv_allowance <= inv_allowance + 1;
      end
    end
  end

  // Lookup grants that hold a fill or probe read back, since the last squash
  logic port_hold;
  logic [3:0] port_holds;
  logic [3:0] port_holds_q;

  assign port_hold  = lookup_grant && (fill_waiting || probe_read_waiting);
  assign port_holds = (recovery_icache_squash_valid ? 4'd0 : port_holds_q) + 4'(port_hold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_holds_q <= '0;
    end else if (port_holds <= 4'(IC_FIRST_HOLDS)) begin
      port_holds_q <= port_holds;
    end
  end

  // Assertions sample the asynchronous reset as a disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The flag is set by the falling edge of reset, so the quiet checks start at
  // the first clock edge of reset. When random initial state leaves the
  // synchronized reset low from time zero there is no falling edge, the first
  // clock edge resets the unit, and the checks start at the second edge.
  // verilator lint_off PROCASSINIT
  // Testbench-only flag: the declaration gives its start value
  logic reset_applied_q = 1'b0;
  // verilator lint_on PROCASSINIT
  // The flag samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_applied_q <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Nothing is taken or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n && reset_applied_q |-> !icache_ftq_req_ready_f0 && !icache_ftq_prefetch_ready &&
               !icache_itlb_req_valid_f1 && !icache_itlb_pf_valid &&
               !icache_predecode_valid_f2 && !icache_l2_req_valid && !icache_l2_resp_ready &&
               !icache_l2_inv_ready && !icache_l2_inv_ack);

  // Handshakes
  a_line_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      icache_predecode_valid_f2 && !predecode_icache_ready_f2 && !recovery_icache_squash_valid
  ) |-> icache_predecode_valid_f2 && (icache_predecode_line_f2 == $past(
      icache_predecode_line_f2
  )));

  a_l2_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      icache_l2_req_valid && !l2_icache_req_ready
  ) |-> icache_l2_req_valid && (icache_l2_req == $past(
      icache_l2_req
  )));

  a_l2_resp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) icache_l2_resp_ready);

  a_line_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    icache_predecode_valid_f2 |->
      ((icache_predecode_line_f2.start_va + VA_W'(icache_predecode_line_f2.first_offset)) >>
       LINE_OFFSET_W) == VA_W'(icache_predecode_line_f2.line_va));

  a_out_packed :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid[1] || out_valid[0]);

  a_ftq_ready_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_head == queue_tail) |-> icache_ftq_req_ready_f0 || !ftq_icache_req_valid_f0);

  a_rewind_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    rewind_valid |-> IC_BQ_PTR_W'(rewind_slot - queue_head) < IC_BQ_PTR_W'(queue_tail - queue_head));

  a_issue_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    IC_BQ_PTR_W'(queue_issue - queue_head) <= IC_BQ_PTR_W'(queue_tail - queue_head));

  // The lookup does not squash at f0, so the fetch queue must not issue an
  // access that the squash of this cycle removes. The FTQ request is exempt,
  // being already the first block after the squash.
  a_issue_not_squashed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (recovery_icache_squash_valid && queue_issue_f0 && queue_issue_pending) |->
      !pos_squashed(
      {queue_issue_access.ptr, queue_issue_access.first_offset}, recovery_icache_squash.pos
  ));

  // A block the micro-op cache took issues no further access
  a_issue_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    (queue_issue_f0 && queue_issue_pending) |-> !queue_issue_dropped);

  // L2 beats only for an MSHR that expects them, in order
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    l2_icache_resp_valid |->
      (!l2_icache_resp.beat && (mshr_state[l2_icache_resp.mshr] == MSHR_SENT)) ||
      (l2_icache_resp.beat && (mshr_state[l2_icache_resp.mshr] == MSHR_HALF)));

  a_request_sent_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    icache_l2_req_valid |-> (mshr_state[icache_l2_req.mshr] == MSHR_SENT));

  // MSHR ownership
  // A miss can send a fresh request beside an MSHR in its completion cycle
  a_lines_unique :
  assert property (@(posedge clk) disable iff (!rst_n) &lines_unique);

  a_one_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mshr_waiter));

  a_prefetch_not_demand_mshr :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_allocate_prefetch[IC_DEMAND_MSHR]);

  a_one_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      mshr_allocate_prefetch | mshr_allocate_demand
  ));

  a_waiter_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mshr_waiter == '0) || (mshr_state[mshr_waiter_index] != MSHR_FREE));

  a_fill_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mshr_waiter != '0) && (mshr_state[mshr_waiter_index] == MSHR_FULL) |-> mshr_take || mshr_drop);

  a_marked_not_installed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mshr_take && mshr_marked[mshr_waiter_index]) |-> !mshr_installed);

  // Arrays: one access a cycle, one copy of a line per set, one hit way
  a_one_ram_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(install_valid && all_arrays_read_valid));

  a_no_duplicate_install :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_install);

  // A way that a fill wrote after the read is left out of the compare
  a_one_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_compare |-> $onehot0(lookup_way_hit));

  // Only the redirect's accesses go ahead of a waiting fill or probe read,
  // and in at most IC_FIRST_HOLDS cycles after each squash
  a_hold_for_redirect :
  assert property (@(posedge clk) disable iff (!rst_n) port_hold |-> lookup_first);

  a_holds_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) port_holds <= 4'(IC_FIRST_HOLDS));

  // Invalidations: one in progress, one acknowledge each
  a_inv_ack_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (inv_acked <= inv_taken) && (inv_taken - inv_acked <= 1));

  // Only parity holds stretch the bound
  a_inv_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (inv_taken == inv_acked) || (inv_age < inv_allowance));

  a_inv_ack_owed :
  assert property (@(posedge clk) disable iff (!rst_n) icache_l2_inv_ack |-> (inv_taken > inv_acked));

  // Parity: a way that failed on the read never supplies the hit, so no
  // failing data reaches predecode, and every failing valid way is cleared
  a_no_failed_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_deliver_hit |-> !lookup_fail_q[lookup_hit_way]);

  a_failed_way_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    (read_fail_valid != '0) |-> parity_clear_valid && (parity_clear_set == read_set_q) &&
                                ((parity_clear_ways & read_fail_valid) == read_fail_valid));

  a_probe_clear_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_clear_valid |-> parity_clear_valid && (parity_clear_set == probe_clear_set) &&
                          ((parity_clear_ways & probe_clear_ways) == probe_clear_ways));

  // No access is first presented as installed after its way lost the line
  a_presented_installed_current :
  assert property (@(posedge clk) disable iff (!rst_n) presented_current);

  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n) parity_queue_overflow == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind lth_icache lth_icache_checker u_lth_icache_checker (
    .clk(clk),
    .rst_n(rst_n),
    .recovery_icache_squash_valid(recovery_icache_squash_valid),
    .recovery_icache_squash(recovery_icache_squash),
    .ftq_icache_req_valid_f0(ftq_icache_req_valid_f0),
    .icache_ftq_req_ready_f0(icache_ftq_req_ready_f0),
    .icache_ftq_prefetch_ready(icache_ftq_prefetch_ready),
    .icache_itlb_req_valid_f1(icache_itlb_req_valid_f1),
    .icache_itlb_pf_valid(icache_itlb_pf_valid),
    .icache_predecode_valid_f2(icache_predecode_valid_f2),
    .icache_predecode_line_f2(icache_predecode_line_f2),
    .predecode_icache_ready_f2(predecode_icache_ready_f2),
    .icache_l2_req_valid(icache_l2_req_valid),
    .icache_l2_req(icache_l2_req),
    .l2_icache_req_ready(l2_icache_req_ready),
    .l2_icache_resp_valid(l2_icache_resp_valid),
    .l2_icache_resp(l2_icache_resp),
    .icache_l2_resp_ready(icache_l2_resp_ready),
    .l2_icache_inv_valid(l2_icache_inv_valid),
    .icache_l2_inv_ready(icache_l2_inv_ready),
    .icache_l2_inv_ack(icache_l2_inv_ack),
    .mshr_state(u_mshr.state_q),
    .mshr_line(u_mshr.line_q),
    .mshr_marked(u_mshr.marked_q),
    .mshr_waiter(u_mshr.waiter_q),
    .mshr_allocate_prefetch(u_mshr.allocate_prefetch),
    .mshr_allocate_demand(u_mshr.allocate_demand),
    .mshr_take(mshr_lookup_ready_f2 && !lookup_mshr_drop_f2),
    .mshr_drop(lookup_mshr_drop_f2),
    .mshr_installed(mshr_lookup_installed_f2),
    .mshr_waiter_index(u_mshr.waiter_index),
    .all_arrays_read_valid(all_arrays_read_valid),
    .install_valid(mshr_all_install_valid),
    .install_set(mshr_all_install_set),
    .install_way(arrays_mshr_install_way),
    .install_tag(mshr_arrays_install_tag),
    .valid_bits(u_arrays.valid_q),
    .lookup_way_hit(u_lookup.way_hit),
    .lookup_compare              (u_lookup.r2_valid_q && (u_lookup.r2_state_q == F2_LOOKUP) &&
                                  (u_lookup.r2_exc_q == EXC_NONE)),
    .out_valid(u_lookup.out_valid_q),
    .rewind_valid(lookup_queue_rewind_valid),
    .rewind_slot(lookup_queue_rewind_slot),
    .queue_head(u_fetch_queue.head_q),
    .queue_tail(u_fetch_queue.tail_q),
    .queue_issue(u_fetch_queue.issue_q),
    .queue_issue_pending(u_fetch_queue.issue_pending),
    .queue_issue_f0(lookup_queue_issue_f0),
    .queue_issue_access(queue_lookup_access_f0),
    .queue_issue_dropped(u_fetch_queue.entry_dropped[u_fetch_queue.issue_at_index]),
    .all_arrays_read_set(all_arrays_read_set),
    .all_arrays_read_halves(all_arrays_read_halves),
    .arrays_tag(arrays_all_tag),
    .arrays_data(arrays_all_data),
    .arrays_tag_error(arrays_parity_tag_error),
    .lookup_load(u_lookup.r2_load),
    .lookup_deliver_hit(u_lookup.deliver_hit),
    .lookup_hit_way(u_lookup.hit_way),
    .parity_clear_valid(parity_all_clear_valid),
    .parity_clear_set(parity_all_clear_set),
    .parity_clear_ways(parity_all_clear_ways),
    .probe_clear_valid(probe_parity_clear_valid),
    .probe_clear_set(probe_parity_clear_set),
    .probe_clear_ways(probe_parity_clear_ways),
    .parity_queue_overflow(u_parity.queue_overflow),
    .parity_read_hold(parity_arrays_read_hold),
    .lookup_grant(arrays_lookup_grant_f0),
    .lookup_first(queue_lookup_first_f0),
    .fill_waiting(mshr_arrays_install_request),
    .probe_read_waiting(probe_read_request),
    .recovery_icache_fencei_valid(recovery_icache_fencei_valid),
    .lookup_deliver(u_lookup.deliver),
    .lookup_deliver_fill(u_lookup.deliver_fill),
    .lookup_line(u_lookup.r2_line)
);

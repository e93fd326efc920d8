// L1 instruction cache: 64 KiB, 4 ways, 64-byte lines, VIPT
//
// Blocks from the FTQ are split into line accesses that read all four ways
// at f0, translate at f1 and compare physical tags at f2. Misses go to four
// MSHRs that fill from the L2 and hand the line to the waiting fetch.
// Invalidation probes, fills and prefetch tag probes share the one RAM port
// with fetch: a fill wins, then a probe, then fetch, then prefetch. The line
// accesses of the block a redirect fetches go ahead of fills and probes, so
// background traffic does not add to the redirect latency, until a probe has
// waited long enough that its reads go first. Every read is
// checked for parity in the next cycle, and a failing way is cleared before
// f2 can hit on it, so the fetch refetches the line from the L2.
module lth_icache
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The ITLB applies the context, and only its mode is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_ctx_t recovery_icache_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic recovery_icache_squash_valid,
    input lth_squash_t recovery_icache_squash,
    input logic recovery_icache_fencei_valid,

    input logic ftq_icache_req_valid_f0,
    input lth_fetch_req_t ftq_icache_req_f0,
    output logic icache_ftq_req_ready_f0,
    output logic icache_ftq_oldest_valid,
    output lth_ftq_ptr_t icache_ftq_oldest_ptr,
    input logic ftq_icache_prefetch_valid,
    // Only the line of the prefetch address matters
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [VA_W-1:0] ftq_icache_prefetch_va,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic icache_ftq_prefetch_ready,

    output logic icache_itlb_req_valid_f1,
    output logic [VPN_W-1:0] icache_itlb_vpn_f1,
    input lth_itlb_resp_t itlb_icache_resp_f1,
    output logic icache_itlb_pf_valid,
    output logic [VPN_W-1:0] icache_itlb_pf_vpn,
    input lth_itlb_resp_t itlb_icache_pf_resp,

    output logic icache_predecode_valid_f2,
    output lth_fetch_line_t icache_predecode_line_f2,
    input logic predecode_icache_ready_f2,
    output logic icache_predecode_oldest_valid,
    output lth_ftq_ptr_t icache_predecode_oldest_ptr,

    output logic icache_l2_req_valid,
    output lth_l2_req_t icache_l2_req,
    input logic l2_icache_req_ready,
    input logic l2_icache_resp_valid,
    input lth_l2_resp_t l2_icache_resp,
    output logic icache_l2_resp_ready,

    input logic l2_icache_inv_valid,
    input logic [LINE_ADDR_W-1:0] l2_icache_inv_line,
    output logic icache_l2_inv_ready,
    output logic icache_l2_inv_ack,

    // Lines lost by a fill's eviction (port 0) or an invalidation probe (port 1)
    output logic [1:0] icache_uc_purge_valid,
    output logic [1:0][IC_SET_W-1:0] icache_uc_purge_set,
    output logic [1:0][IC_WAYS-1:0] icache_uc_purge_ways,
    // Blocks the micro-op cache took, a cycle after its decision
    input logic uc_icache_take_valid_u2,
    input lth_ftq_ptr_t uc_icache_take_ptr_u2,
    // Start line (0) and spill line (1) of each micro-op cache hit
    input logic [1:0] uc_icache_touch_valid,
    input logic [IC_SET_W-1:0] uc_icache_touch_set[2],
    input logic [IC_WAY_W-1:0] uc_icache_touch_way[2],

    input lth_inject_t ras_icache_inject,
    output logic icache_ras_poison_fill,

    output logic icache_ras_tag_err_valid,
    output lth_err_report_t icache_ras_tag_err,
    output logic icache_ras_tag_inject_done,
    output logic icache_ras_data_err_valid,
    output lth_err_report_t icache_ras_data_err,
    output logic icache_ras_data_inject_done
);

  lth_satp_mode_e fetch_mode;

  // Fetch queue to lookup
  logic queue_lookup_valid_f0;
  lth_icache_access_t queue_lookup_access_f0;
  logic queue_lookup_first_f0;
  logic lookup_queue_issue_f0;
  logic [IC_BQ_DEPTH-1:0] queue_lookup_drop;
  logic lookup_queue_rewind_valid;
  lth_icache_bq_ptr_t lookup_queue_rewind_slot;
  logic lookup_queue_rewind_second;
  logic lookup_queue_done_valid;
  lth_icache_bq_ptr_t lookup_queue_done_slot;
  logic lookup_queue_done_second;

  // RAM port arbitration
  logic [IC_FIRST_HOLD_W-1:0] first_holds_q;
  logic [IC_PROBE_WAIT_W-1:0] probe_wait_q;
  logic probe_overdue;
  logic first_room_f0;
  logic first_priority_f0;
  logic background_request;
  logic mshr_arrays_install_request;
  logic arrays_mshr_install_grant;
  logic lookup_arrays_request_f0;
  logic probe_arrays_read_request;
  logic prefetch_arrays_read_request;
  logic arrays_lookup_grant_f0;
  logic arrays_probe_read_grant;
  logic arrays_prefetch_read_grant;
  logic all_arrays_read_valid;
  logic [IC_SET_W-1:0] all_arrays_read_set;
  logic [IC_HALVES-1:0] all_arrays_read_halves;
  logic [IC_SET_W-1:0] probe_arrays_read_set;
  logic [IC_SET_W-1:0] prefetch_arrays_read_set;
  lth_icache_tag_word_t [IC_WAYS-1:0] arrays_all_tag;
  logic [IC_WAYS-1:0][LINE_BITS-1:0] arrays_all_data;

  // Valid bits and replacement
  logic [IC_SET_W-1:0] lookup_arrays_set_f2;
  logic [IC_WAYS-1:0] arrays_lookup_valid_f2;
  logic lookup_arrays_touch_f2;
  logic [IC_WAY_W-1:0] lookup_arrays_touch_way_f2;
  logic [IC_SET_W-1:0] probe_arrays_set;
  logic [IC_WAYS-1:0] arrays_probe_valid;
  logic [IC_SET_W-1:0] prefetch_arrays_set;
  logic [IC_WAYS-1:0] arrays_prefetch_valid;

  // Fills
  logic mshr_all_install_valid;
  logic [IC_SET_W-1:0] mshr_all_install_set;
  logic [IC_TAG_W-1:0] mshr_arrays_install_tag;
  logic [LINE_BITS-1:0] mshr_arrays_install_data;
  logic [IC_WAY_W-1:0] arrays_mshr_install_way;
  logic arrays_all_evict_valid;

  // Demand misses
  lth_icache_line_pa_t lookup_mshr_line_f2;
  logic mshr_lookup_match_f2;
  logic mshr_lookup_pending_f2;
  logic mshr_lookup_free_f2;
  logic lookup_mshr_attach_f2;
  logic lookup_mshr_allocate_f2;
  logic lookup_mshr_drop_f2;
  logic mshr_lookup_ready_f2;
  logic [LINE_BITS-1:0] mshr_lookup_data_f2;
  logic [L2_BEATS-1:0] mshr_lookup_poison_f2;
  logic mshr_lookup_installed_f2;
  logic [IC_SET_W-1:0] mshr_lookup_set_f2;
  logic [IC_WAY_W-1:0] mshr_lookup_way_f2;

  // Invalidations
  logic probe_mshr_mark_valid;
  lth_icache_line_pa_t probe_mshr_mark_line;
  logic probe_parity_clear_valid;
  logic [IC_SET_W-1:0] probe_parity_clear_set;
  logic [IC_WAYS-1:0] probe_parity_clear_ways;

  // Parity check: valid clears of probes and failing ways together
  logic [IC_WAYS-1:0] arrays_parity_tag_error;
  logic [IC_SET_W-1:0] parity_arrays_set;
  logic [IC_WAYS-1:0] arrays_parity_valid;
  logic parity_all_clear_valid;
  logic [IC_SET_W-1:0] parity_all_clear_set;
  logic [IC_WAYS-1:0] parity_all_clear_ways;
  logic [IC_WAYS-1:0] parity_all_fail_ways;
  logic parity_arrays_read_hold;
  logic [IC_WAYS-1:0] prefetch_checked_valid;
  logic lookup_read_request_f0;
  logic probe_read_request;
  logic prefetch_read_request;

  // Prefetch
  logic lookup_prefetch_next_valid;
  lth_icache_line_pa_t lookup_prefetch_next_line;
  logic [IC_SET_W-1:0] lookup_prefetch_next_set;
  lth_icache_line_pa_t prefetch_mshr_line;
  logic mshr_prefetch_inflight;
  logic mshr_prefetch_free;
  logic prefetch_mshr_allocate;
  logic [IC_SET_W-1:0] prefetch_mshr_set;

  lth_icache_fetch_queue u_fetch_queue (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_icache_squash_valid(recovery_icache_squash_valid),
      .recovery_icache_squash      (recovery_icache_squash),
      .ftq_icache_req_valid_f0     (ftq_icache_req_valid_f0),
      .ftq_icache_req_f0           (ftq_icache_req_f0),
      .icache_ftq_req_ready_f0     (icache_ftq_req_ready_f0),
      .icache_ftq_oldest_valid     (icache_ftq_oldest_valid),
      .icache_ftq_oldest_ptr       (icache_ftq_oldest_ptr),
      .queue_lookup_valid_f0       (queue_lookup_valid_f0),
      .queue_lookup_access_f0      (queue_lookup_access_f0),
      .queue_lookup_first_f0       (queue_lookup_first_f0),
      .lookup_queue_issue_f0       (lookup_queue_issue_f0),
      .queue_lookup_drop           (queue_lookup_drop),
      .lookup_queue_rewind_valid   (lookup_queue_rewind_valid),
      .lookup_queue_rewind_slot    (lookup_queue_rewind_slot),
      .lookup_queue_rewind_second  (lookup_queue_rewind_second),
      .lookup_queue_done_valid     (lookup_queue_done_valid),
      .lookup_queue_done_slot      (lookup_queue_done_slot),
      .lookup_queue_done_second    (lookup_queue_done_second),
      .uc_queue_take_valid_u2      (uc_icache_take_valid_u2),
      .uc_queue_take_ptr_u2        (uc_icache_take_ptr_u2)
  );

  assign fetch_mode = ctx_mode(recovery_icache_ctx);

  // Reads wait while parity reports back up
  assign lookup_read_request_f0 = lookup_arrays_request_f0 && !parity_arrays_read_hold;
  assign probe_read_request = probe_arrays_read_request && !parity_arrays_read_hold;
  assign prefetch_read_request = prefetch_arrays_read_request && !parity_arrays_read_hold;

  // RAM port: fill, then invalidation probe, then fetch, then prefetch. An
  // access of the redirect's block goes ahead of a waiting fill or probe
  // read, in at most IC_FIRST_HOLDS cycles after each squash.
  assign first_room_f0 = recovery_icache_squash_valid || (first_holds_q != '0);
  assign background_request = mshr_arrays_install_request || probe_read_request;

  // Squashes every other cycle would otherwise hold a probe back for as long
  // as they last. Once its reads have waited IC_PROBE_WAIT_CYCLES in all, we
  // give them the port ahead of fills and redirect accesses, which bounds the
  // acknowledge whatever the squash rate.
  assign probe_overdue = probe_read_request && (probe_wait_q == IC_PROBE_WAIT_W'(IC_PROBE_WAIT_CYCLES));
  assign first_priority_f0 = lookup_read_request_f0 && queue_lookup_first_f0 && first_room_f0 &&
      !probe_overdue;

  assign arrays_mshr_install_grant = !first_priority_f0 && !probe_overdue;
  assign arrays_probe_read_grant = probe_overdue ||
      (probe_read_request && !mshr_arrays_install_request && !first_priority_f0);
  assign arrays_lookup_grant_f0 = lookup_read_request_f0 &&
      (first_priority_f0 || !background_request);
  assign arrays_prefetch_read_grant = prefetch_read_request && !background_request &&
      !lookup_read_request_f0;

  // Only grants that hold a fill or probe read back count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_holds_q <= '0;
    end else if (recovery_icache_squash_valid) begin
      first_holds_q <= IC_FIRST_HOLD_W'(IC_FIRST_HOLDS) -
          IC_FIRST_HOLD_W'(first_priority_f0 && background_request);
    end else if (first_priority_f0 && background_request) begin
      first_holds_q <= first_holds_q - 1'b1;
    end
  end

  // Probe wait, counted over the whole invalidation. Cycles of a parity hold
  // do not count, because the hold stops every read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_wait_q <= '0;
    end else if (!probe_arrays_read_request) begin
      probe_wait_q <= '0;
    end else if (probe_read_request && !arrays_probe_read_grant) begin
      probe_wait_q <= probe_wait_q + 1'b1;
    end
  end

  assign all_arrays_read_valid = arrays_probe_read_grant || arrays_lookup_grant_f0 ||
      arrays_prefetch_read_grant;

  always_comb begin
    if (arrays_probe_read_grant) begin
      all_arrays_read_set = probe_arrays_read_set;
      all_arrays_read_halves = '0;
    end else if (arrays_lookup_grant_f0) begin
      all_arrays_read_set = line_set(queue_lookup_access_f0.line_va);
      all_arrays_read_halves = queue_lookup_access_f0.half_read;
    end else begin
      all_arrays_read_set = prefetch_arrays_read_set;
      all_arrays_read_halves = '0;
    end
  end

  lth_icache_arrays u_arrays (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_icache_fencei_valid(recovery_icache_fencei_valid),
      .ras_icache_inject           (ras_icache_inject),
      .icache_ras_tag_inject_done  (icache_ras_tag_inject_done),
      .icache_ras_data_inject_done (icache_ras_data_inject_done),
      .all_arrays_read_valid       (all_arrays_read_valid),
      .all_arrays_read_set         (all_arrays_read_set),
      .all_arrays_read_halves      (all_arrays_read_halves),
      .arrays_all_tag              (arrays_all_tag),
      .arrays_all_data             (arrays_all_data),
      .arrays_parity_tag_error     (arrays_parity_tag_error),
      .mshr_all_install_valid      (mshr_all_install_valid),
      .mshr_all_install_set        (mshr_all_install_set),
      .mshr_arrays_install_tag     (mshr_arrays_install_tag),
      .mshr_arrays_install_data    (mshr_arrays_install_data),
      .arrays_mshr_install_way     (arrays_mshr_install_way),
      .arrays_all_evict_valid      (arrays_all_evict_valid),
      .lookup_arrays_set_f2        (lookup_arrays_set_f2),
      .arrays_lookup_valid_f2      (arrays_lookup_valid_f2),
      .probe_arrays_set            (probe_arrays_set),
      .arrays_probe_valid          (arrays_probe_valid),
      .prefetch_arrays_set         (prefetch_arrays_set),
      .arrays_prefetch_valid       (arrays_prefetch_valid),
      .parity_arrays_set           (parity_arrays_set),
      .arrays_parity_valid         (arrays_parity_valid),
      .probe_all_clear_valid       (parity_all_clear_valid),
      .probe_all_clear_set         (parity_all_clear_set),
      .probe_all_clear_ways        (parity_all_clear_ways),
      .lookup_arrays_touch_f2      (lookup_arrays_touch_f2),
      .lookup_arrays_touch_way_f2  (lookup_arrays_touch_way_f2),
      .uc_icache_touch_valid       (uc_icache_touch_valid),
      .uc_icache_touch_set         (uc_icache_touch_set),
      .uc_icache_touch_way         (uc_icache_touch_way)
  );

  lth_icache_lookup u_lookup (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_icache_mode        (fetch_mode),
      .recovery_icache_squash_valid(recovery_icache_squash_valid),
      .recovery_icache_squash      (recovery_icache_squash),
      .recovery_icache_fencei_valid(recovery_icache_fencei_valid),
      .queue_lookup_valid_f0       (queue_lookup_valid_f0),
      .queue_lookup_access_f0      (queue_lookup_access_f0),
      .lookup_arrays_request_f0    (lookup_arrays_request_f0),
      .arrays_lookup_grant_f0      (arrays_lookup_grant_f0),
      .lookup_queue_issue_f0       (lookup_queue_issue_f0),
      .queue_lookup_drop           (queue_lookup_drop),
      .lookup_queue_rewind_valid   (lookup_queue_rewind_valid),
      .lookup_queue_rewind_slot    (lookup_queue_rewind_slot),
      .lookup_queue_rewind_second  (lookup_queue_rewind_second),
      .lookup_queue_done_valid     (lookup_queue_done_valid),
      .lookup_queue_done_slot      (lookup_queue_done_slot),
      .lookup_queue_done_second    (lookup_queue_done_second),
      .arrays_lookup_tag_f1        (arrays_all_tag),
      .arrays_lookup_data_f1       (arrays_all_data),
      .icache_itlb_req_valid_f1    (icache_itlb_req_valid_f1),
      .icache_itlb_vpn_f1          (icache_itlb_vpn_f1),
      .itlb_icache_resp_f1         (itlb_icache_resp_f1),
      .lookup_arrays_set_f2        (lookup_arrays_set_f2),
      .arrays_lookup_valid_f2      (arrays_lookup_valid_f2),
      .lookup_arrays_touch_f2      (lookup_arrays_touch_f2),
      .lookup_arrays_touch_way_f2  (lookup_arrays_touch_way_f2),
      .mshr_all_install_valid      (mshr_all_install_valid),
      .mshr_all_install_set        (mshr_all_install_set),
      .arrays_mshr_install_way     (arrays_mshr_install_way),
      .probe_all_clear_valid       (parity_all_clear_valid),
      .probe_all_clear_set         (parity_all_clear_set),
      .probe_all_clear_ways        (parity_all_clear_ways),
      .lookup_mshr_line_f2         (lookup_mshr_line_f2),
      .mshr_lookup_match_f2        (mshr_lookup_match_f2),
      .mshr_lookup_pending_f2      (mshr_lookup_pending_f2),
      .mshr_lookup_free_f2         (mshr_lookup_free_f2),
      .lookup_mshr_attach_f2       (lookup_mshr_attach_f2),
      .lookup_mshr_allocate_f2     (lookup_mshr_allocate_f2),
      .lookup_mshr_drop_f2         (lookup_mshr_drop_f2),
      .mshr_lookup_ready_f2        (mshr_lookup_ready_f2),
      .mshr_lookup_data_f2         (mshr_lookup_data_f2),
      .mshr_lookup_poison_f2       (mshr_lookup_poison_f2),
      .mshr_lookup_installed_f2    (mshr_lookup_installed_f2),
      .mshr_lookup_set_f2          (mshr_lookup_set_f2),
      .mshr_lookup_way_f2          (mshr_lookup_way_f2),
      .icache_predecode_valid_f2   (icache_predecode_valid_f2),
      .icache_predecode_line_f2    (icache_predecode_line_f2),
      .predecode_icache_ready_f2   (predecode_icache_ready_f2)
  );

  // Oldest access still held. An access in the output queue may belong to a
  // block that has already left the fetch queue.
  assign icache_predecode_oldest_valid = icache_predecode_valid_f2 || icache_ftq_oldest_valid;
  assign icache_predecode_oldest_ptr = icache_predecode_valid_f2 ? icache_predecode_line_f2.ptr :
      icache_ftq_oldest_ptr;

  lth_icache_mshr u_mshr (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_icache_fencei_valid(recovery_icache_fencei_valid),
      .probe_mshr_mark_valid       (probe_mshr_mark_valid),
      .probe_mshr_mark_line        (probe_mshr_mark_line),
      .lookup_mshr_line_f2         (lookup_mshr_line_f2),
      .lookup_mshr_set_f2          (lookup_arrays_set_f2),
      .mshr_lookup_match_f2        (mshr_lookup_match_f2),
      .mshr_lookup_pending_f2      (mshr_lookup_pending_f2),
      .mshr_lookup_free_f2         (mshr_lookup_free_f2),
      .lookup_mshr_attach_f2       (lookup_mshr_attach_f2),
      .lookup_mshr_allocate_f2     (lookup_mshr_allocate_f2),
      .lookup_mshr_drop_f2         (lookup_mshr_drop_f2),
      .mshr_lookup_ready_f2        (mshr_lookup_ready_f2),
      .mshr_lookup_data_f2         (mshr_lookup_data_f2),
      .mshr_lookup_poison_f2       (mshr_lookup_poison_f2),
      .mshr_lookup_installed_f2    (mshr_lookup_installed_f2),
      .mshr_lookup_set_f2          (mshr_lookup_set_f2),
      .mshr_lookup_way_f2          (mshr_lookup_way_f2),
      .prefetch_mshr_line          (prefetch_mshr_line),
      .mshr_prefetch_inflight      (mshr_prefetch_inflight),
      .mshr_prefetch_free          (mshr_prefetch_free),
      .prefetch_mshr_allocate      (prefetch_mshr_allocate),
      .prefetch_mshr_set           (prefetch_mshr_set),
      .mshr_arrays_install_request (mshr_arrays_install_request),
      .arrays_mshr_install_grant   (arrays_mshr_install_grant),
      .mshr_all_install_valid      (mshr_all_install_valid),
      .mshr_all_install_set        (mshr_all_install_set),
      .mshr_arrays_install_tag     (mshr_arrays_install_tag),
      .mshr_arrays_install_data    (mshr_arrays_install_data),
      .arrays_mshr_install_way     (arrays_mshr_install_way),
      .icache_l2_req_valid         (icache_l2_req_valid),
      .icache_l2_req               (icache_l2_req),
      .l2_icache_req_ready         (l2_icache_req_ready),
      .l2_icache_resp_valid        (l2_icache_resp_valid),
      .l2_icache_resp              (l2_icache_resp),
      .icache_l2_resp_ready        (icache_l2_resp_ready)
  );

  lth_icache_inv_probe u_inv_probe (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .l2_icache_inv_valid      (l2_icache_inv_valid),
      .l2_icache_inv_line       (l2_icache_inv_line),
      .icache_l2_inv_ready      (icache_l2_inv_ready),
      .icache_l2_inv_ack        (icache_l2_inv_ack),
      .probe_mshr_mark_valid    (probe_mshr_mark_valid),
      .probe_mshr_mark_line     (probe_mshr_mark_line),
      .probe_arrays_read_request(probe_arrays_read_request),
      .probe_arrays_read_set    (probe_arrays_read_set),
      .arrays_probe_read_grant  (arrays_probe_read_grant),
      .arrays_probe_tag         (arrays_all_tag),
      .probe_arrays_set         (probe_arrays_set),
      .arrays_probe_valid       (arrays_probe_valid),
      .probe_all_clear_valid    (probe_parity_clear_valid),
      .probe_all_clear_set      (probe_parity_clear_set),
      .probe_all_clear_ways     (probe_parity_clear_ways)
  );

  lth_icache_parity u_parity (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .all_arrays_read_valid    (all_arrays_read_valid),
      .all_arrays_read_set      (all_arrays_read_set),
      .all_arrays_read_halves   (all_arrays_read_halves),
      .arrays_parity_tag        (arrays_all_tag),
      .arrays_parity_data       (arrays_all_data),
      .arrays_parity_tag_error  (arrays_parity_tag_error),
      .parity_arrays_set        (parity_arrays_set),
      .arrays_parity_valid      (arrays_parity_valid),
      .probe_parity_clear_valid (probe_parity_clear_valid),
      .probe_parity_clear_set   (probe_parity_clear_set),
      .probe_parity_clear_ways  (probe_parity_clear_ways),
      .parity_all_clear_valid   (parity_all_clear_valid),
      .parity_all_clear_set     (parity_all_clear_set),
      .parity_all_clear_ways    (parity_all_clear_ways),
      .parity_all_fail_ways     (parity_all_fail_ways),
      .parity_arrays_read_hold  (parity_arrays_read_hold),
      .icache_ras_tag_err_valid (icache_ras_tag_err_valid),
      .icache_ras_tag_err       (icache_ras_tag_err),
      .icache_ras_data_err_valid(icache_ras_data_err_valid),
      .icache_ras_data_err      (icache_ras_data_err)
  );

  // A prefetch compares the tags of the read being checked, and a failing
  // way must not make its line look present
  assign prefetch_checked_valid = arrays_prefetch_valid & ~parity_all_fail_ways;

  // Next line after a demand miss, when it lies in the same page
  assign lookup_prefetch_next_valid = lookup_mshr_allocate_f2 &&
      (lookup_mshr_line_f2[PAGE_OFFSET_W-LINE_OFFSET_W-1:0] != '1);
  assign lookup_prefetch_next_line = lookup_mshr_line_f2 + 1'b1;
  assign lookup_prefetch_next_set = lookup_arrays_set_f2 + 1'b1;

  lth_icache_prefetch u_prefetch (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .recovery_icache_squash_valid(recovery_icache_squash_valid),
      .ftq_icache_prefetch_valid   (ftq_icache_prefetch_valid),
      .ftq_icache_prefetch_va      (ftq_icache_prefetch_va),
      .icache_ftq_prefetch_ready   (icache_ftq_prefetch_ready),
      .lookup_prefetch_next_valid  (lookup_prefetch_next_valid),
      .lookup_prefetch_next_line   (lookup_prefetch_next_line),
      .lookup_prefetch_next_set    (lookup_prefetch_next_set),
      .icache_itlb_pf_valid        (icache_itlb_pf_valid),
      .icache_itlb_pf_vpn          (icache_itlb_pf_vpn),
      .itlb_icache_pf_resp         (itlb_icache_pf_resp),
      .prefetch_arrays_read_request(prefetch_arrays_read_request),
      .prefetch_arrays_read_set    (prefetch_arrays_read_set),
      .arrays_prefetch_read_grant  (arrays_prefetch_read_grant),
      .arrays_prefetch_tag         (arrays_all_tag),
      .prefetch_arrays_set         (prefetch_arrays_set),
      .arrays_prefetch_valid       (prefetch_checked_valid),
      .prefetch_mshr_line          (prefetch_mshr_line),
      .mshr_prefetch_inflight      (mshr_prefetch_inflight),
      .mshr_prefetch_free          (mshr_prefetch_free),
      .prefetch_mshr_allocate      (prefetch_mshr_allocate),
      .prefetch_mshr_set           (prefetch_mshr_set),
      .lookup_mshr_allocate_f2     (lookup_mshr_allocate_f2),
      .mshr_all_install_valid      (mshr_all_install_valid),
      .mshr_all_install_set        (mshr_all_install_set)
  );

  // Micro-op cache purges: a fill's eviction, and every way that an
  // invalidation probe or a parity error clears
  assign icache_uc_purge_valid = {parity_all_clear_valid, arrays_all_evict_valid};
  assign icache_uc_purge_set   = {parity_all_clear_set, mshr_all_install_set};
  assign icache_uc_purge_ways  = {parity_all_clear_ways, IC_WAYS'(1) << arrays_mshr_install_way};

  // Poisoned fills for the RAS counter. Beat 0 always comes first, so its
  // poison bit waits per MSHR for beat 1 to end the fill.
  logic [MSHR_COUNT-1:0] fill_poison_q;
  logic poison_fill_q;
  logic fill_beat_fire;

  assign fill_beat_fire = l2_icache_resp_valid && icache_l2_resp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_poison_q <= '0;
      poison_fill_q <= 1'b0;
    end else begin
      poison_fill_q <= fill_beat_fire && l2_icache_resp.beat &&
          (l2_icache_resp.poison || fill_poison_q[l2_icache_resp.mshr]);
      if (fill_beat_fire && !l2_icache_resp.beat) begin
        fill_poison_q[l2_icache_resp.mshr] <= l2_icache_resp.poison;
      end
    end
  end

  assign icache_ras_poison_fill = poison_fill_q;

endmodule

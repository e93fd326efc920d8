// Miss status holding registers, their line buffers and the L2 channels
//
// Each MSHR holds one line request from allocation until its fill completes
// after the second beat: the waiting fetch takes the line in the first cycle
// after that beat, and the line is installed once the arrays grant the write,
// unless the MSHR was marked (by an invalidation of its line, fence.i or a
// poisoned beat). The MSHR frees after the install, or at once when marked.
// A later miss joins only an unmarked MSHR that is still waiting for its
// second beat.
module lth_icache_mshr
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic recovery_icache_fencei_valid,

    // Invalidation taken
    input logic probe_mshr_mark_valid,
    input lth_icache_line_pa_t probe_mshr_mark_line,

    // Demand miss at f2
    input lth_icache_line_pa_t lookup_mshr_line_f2,
    input logic [IC_SET_W-1:0] lookup_mshr_set_f2,
    output logic mshr_lookup_match_f2,
    output logic mshr_lookup_pending_f2,
    output logic mshr_lookup_free_f2,
    input logic lookup_mshr_attach_f2,
    input logic lookup_mshr_allocate_f2,
    input logic lookup_mshr_drop_f2,
    output logic mshr_lookup_ready_f2,
    output logic [LINE_BITS-1:0] mshr_lookup_data_f2,
    output logic [L2_BEATS-1:0] mshr_lookup_poison_f2,
    output logic mshr_lookup_installed_f2,
    output logic [IC_SET_W-1:0] mshr_lookup_set_f2,
    output logic [IC_WAY_W-1:0] mshr_lookup_way_f2,

    // Prefetch
    input lth_icache_line_pa_t prefetch_mshr_line,
    output logic mshr_prefetch_inflight,
    output logic mshr_prefetch_free,
    input logic prefetch_mshr_allocate,
    input logic [IC_SET_W-1:0] prefetch_mshr_set,

    // Fill into the arrays
    output logic mshr_arrays_install_request,
    input logic arrays_mshr_install_grant,
    output logic mshr_all_install_valid,
    output logic [IC_SET_W-1:0] mshr_all_install_set,
    output logic [IC_TAG_W-1:0] mshr_arrays_install_tag,
    output logic [LINE_BITS-1:0] mshr_arrays_install_data,
    input logic [IC_WAY_W-1:0] arrays_mshr_install_way,

    // L2
    output logic icache_l2_req_valid,
    output lth_l2_req_t icache_l2_req,
    input logic l2_icache_req_ready,
    input logic l2_icache_resp_valid,
    input lth_l2_resp_t l2_icache_resp,
    output logic icache_l2_resp_ready
);

  // MSHR state
  lth_icache_mshr_e state_q[MSHR_COUNT];
  lth_icache_line_pa_t line_q[MSHR_COUNT];
  logic [IC_SET_W-1:0] set_q[MSHR_COUNT];
  logic [MSHR_COUNT-1:0] marked_q;
  logic [MSHR_COUNT-1:0] waiter_q;
  logic [MSHR_COUNT-1:0][L2_BEATS-1:0] poison_q;
  logic [MSHR_COUNT-1:0][LINE_BITS-1:0] buffer_q;

  // L2 request register
  logic request_valid_q;
  lth_l2_req_t request_q;

  // Lookups
  logic [MSHR_COUNT-1:0] busy;
  logic [MSHR_COUNT-1:0] free;
  logic [MSHR_COUNT-1:0] demand_match;
  logic [MSHR_COUNT-1:0] prefetch_match;
  logic [MSHR_IDX_W-1:0] match_index;
  logic [MSHR_IDX_W-1:0] demand_index;
  logic [MSHR_IDX_W-1:0] prefetch_index;
  logic prefetch_free;

  // Fill, marks and release
  logic [MSHR_COUNT-1:0] install_candidate;
  logic [MSHR_COUNT-1:0] install_pending;
  logic [MSHR_IDX_W-1:0] pending_index;
  logic [MSHR_IDX_W-1:0] data_index;
  logic [MSHR_IDX_W-1:0] install_index;
  logic [MSHR_COUNT-1:0] installing;
  logic [MSHR_COUNT-1:0] mark_now;
  logic [MSHR_COUNT-1:0] attach_now;
  logic [MSHR_COUNT-1:0] allocate_demand;
  logic [MSHR_COUNT-1:0] allocate_prefetch;
  logic [MSHR_COUNT-1:0] requesting;
  logic [MSHR_IDX_W-1:0] request_index;
  logic request_load;
  logic [MSHR_COUNT-1:0] beat_now;
  logic [MSHR_IDX_W-1:0] waiter_index;

  always_comb begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      busy[m] = state_q[m] != MSHR_FREE;
      free[m] = state_q[m] == MSHR_FREE;
      demand_match[m] = busy[m] && (state_q[m] != MSHR_FULL) && !marked_q[m] &&
          (line_q[m] == lookup_mshr_line_f2);
      prefetch_match[m] = busy[m] && !marked_q[m] && (line_q[m] == prefetch_mshr_line);
      install_candidate[m] = (state_q[m] == MSHR_FULL) && !marked_q[m];
      install_pending[m] = install_candidate[m] && (line_q[m] == lookup_mshr_line_f2) &&
          (set_q[m] == lookup_mshr_set_f2);
      requesting[m] = state_q[m] == MSHR_REQUEST;
    end
  end

  // Lowest-index picks
  always_comb begin
    match_index = '0;
    demand_index = '0;
    prefetch_index = '0;
    install_index = '0;
    pending_index = '0;
    request_index = '0;
    waiter_index = '0;
    for (int m = MSHR_COUNT - 1; m >= 0; m--) begin
      if (demand_match[m]) begin
        match_index = MSHR_IDX_W'(m);
      end
      if (free[m]) begin
        demand_index = MSHR_IDX_W'(m);
      end
      if (free[m] && (m != IC_DEMAND_MSHR)) begin
        prefetch_index = MSHR_IDX_W'(m);
      end
      if (install_candidate[m]) begin
        install_index = MSHR_IDX_W'(m);
      end
      if (install_pending[m]) begin
        pending_index = MSHR_IDX_W'(m);
      end
      if (requesting[m]) begin
        request_index = MSHR_IDX_W'(m);
      end
      if (waiter_q[m]) begin
        waiter_index = MSHR_IDX_W'(m);
      end
    end
    if (free[IC_DEMAND_MSHR]) begin
      demand_index = MSHR_IDX_W'(IC_DEMAND_MSHR);
    end
  end

  always_comb begin
    prefetch_free = 1'b0;
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (free[m] && (m != IC_DEMAND_MSHR)) begin
        prefetch_free = 1'b1;
      end
    end
  end

  assign mshr_lookup_match_f2 = |demand_match;
  assign mshr_lookup_pending_f2 = |install_pending;
  assign mshr_lookup_free_f2 = |free;
  assign mshr_prefetch_inflight = |prefetch_match;
  assign mshr_prefetch_free = prefetch_free;

  // Fill. An install may wait for the arrays, so two can be pending, and the
  // lower index goes first.
  assign mshr_arrays_install_request = |install_candidate;
  assign mshr_all_install_valid = mshr_arrays_install_request && arrays_mshr_install_grant;
  assign mshr_all_install_set = set_q[install_index];
  assign mshr_arrays_install_tag = line_tag(line_q[install_index]);
  assign mshr_arrays_install_data = buffer_q[install_index];

  // L2 request register
  assign request_load = !request_valid_q || l2_icache_req_ready;
  assign icache_l2_req_valid = request_valid_q;
  assign icache_l2_req = request_q;
  assign icache_l2_resp_ready = rst_n;

  always_comb begin
    for (int m = 0; m < MSHR_COUNT; m++) begin
      installing[m] = mshr_all_install_valid && (install_index == MSHR_IDX_W'(m));
      beat_now[m] = l2_icache_resp_valid && (l2_icache_resp.mshr == MSHR_IDX_W'(m)) &&
          (((state_q[m] == MSHR_SENT) && !l2_icache_resp.beat) ||
           ((state_q[m] == MSHR_HALF) && l2_icache_resp.beat));
      mark_now[m] = busy[m] && (recovery_icache_fencei_valid ||
                                (probe_mshr_mark_valid && (line_q[m] == probe_mshr_mark_line)) ||
                                (beat_now[m] && l2_icache_resp.poison));
      attach_now[m] = lookup_mshr_attach_f2 && (match_index == MSHR_IDX_W'(m));
      allocate_demand[m] = lookup_mshr_allocate_f2 && (demand_index == MSHR_IDX_W'(m));
      allocate_prefetch[m] = prefetch_mshr_allocate && !lookup_mshr_allocate_f2 &&
          (prefetch_index == MSHR_IDX_W'(m));
    end
  end

  // Line for the waiting fetch, which takes it in the completion cycle. A
  // fence.i in that cycle cancels the install. A fetch that finds its line
  // still waiting for the install reads it from here as well.
  assign mshr_lookup_ready_f2 = (state_q[waiter_index] == MSHR_FULL) && waiter_q[waiter_index];
  assign data_index = (waiter_q != '0) ? waiter_index : pending_index;
  assign mshr_lookup_data_f2 = buffer_q[data_index];
  assign mshr_lookup_poison_f2 = poison_q[waiter_index];
  assign mshr_lookup_set_f2 = set_q[waiter_index];
  assign mshr_lookup_way_f2 = arrays_mshr_install_way;
  assign mshr_lookup_installed_f2 = installing[waiter_index] && !recovery_icache_fencei_valid;

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHR_COUNT; m++) begin
        state_q[m] <= MSHR_FREE;
      end
      marked_q <= '0;
      waiter_q <= '0;
      poison_q <= '0;
      request_valid_q <= 1'b0;
    end else begin
      if (request_load) begin
        request_valid_q <= |requesting;
      end
      for (int m = 0; m < MSHR_COUNT; m++) begin
        if (allocate_demand[m] || allocate_prefetch[m]) begin
          state_q[m]  <= MSHR_REQUEST;
          marked_q[m] <= 1'b0;
          waiter_q[m] <= allocate_demand[m];
          poison_q[m] <= '0;
        end else begin
          if (request_load && requesting[m] && (request_index == MSHR_IDX_W'(m))) begin
            state_q[m] <= MSHR_SENT;
          end else if (beat_now[m]) begin
            state_q[m] <= l2_icache_resp.beat ? MSHR_FULL : MSHR_HALF;
            poison_q[m][l2_icache_resp.beat] <= l2_icache_resp.poison;
          end else if ((state_q[m] == MSHR_FULL) && (installing[m] || marked_q[m])) begin
            state_q[m] <= MSHR_FREE;
          end
          if (mark_now[m]) begin
            marked_q[m] <= 1'b1;
          end
          if (attach_now[m]) begin
            waiter_q[m] <= 1'b1;
          end else if (waiter_q[m] && (lookup_mshr_drop_f2 || (state_q[m] == MSHR_FULL))) begin
            waiter_q[m] <= 1'b0;
          end
        end
      end
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    if (request_load && (|requesting)) begin
      request_q.line_addr <= line_q[request_index];
      request_q.mshr <= request_index;
    end
    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (allocate_demand[m]) begin
        line_q[m] <= lookup_mshr_line_f2;
        set_q[m]  <= lookup_mshr_set_f2;
      end else if (allocate_prefetch[m]) begin
        line_q[m] <= prefetch_mshr_line;
        set_q[m]  <= prefetch_mshr_set;
      end
      if (beat_now[m] && !l2_icache_resp.beat) begin
        buffer_q[m][IC_HALF_BITS-1:0] <= l2_icache_resp.data;
      end
      if (beat_now[m] && l2_icache_resp.beat) begin
        buffer_q[m][LINE_BITS-1:IC_HALF_BITS] <= l2_icache_resp.data;
      end
    end
  end

endmodule

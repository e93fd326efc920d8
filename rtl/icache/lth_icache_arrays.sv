// Tag and data RAMs, valid bits and tree pseudo-LRU of the I-cache
//
// Each way has a 256 x 64 tag RAM (tag, the line's 16 data parity bits and
// spare bits) and two 256 x 256 data RAMs, one per half line. One access a
// cycle reaches the RAMs: a read of all ways for fetch or a tag probe, or the
// write of one way by a fill. Valid bits and replacement state are flops with
// their own read ports for f2, the probes, the parity check and the fill's
// victim choice.
module lth_icache_arrays
  import lth_pkg::*;
  import lth_icache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic recovery_icache_fencei_valid,
    input lth_inject_t ras_icache_inject,
    output logic icache_ras_tag_inject_done,
    output logic icache_ras_data_inject_done,

    // Read of every way: tags always, data halves as asked
    input logic all_arrays_read_valid,
    input logic [IC_SET_W-1:0] all_arrays_read_set,
    input logic [IC_HALVES-1:0] all_arrays_read_halves,
    output lth_icache_tag_word_t [IC_WAYS-1:0] arrays_all_tag,
    output logic [IC_WAYS-1:0][LINE_BITS-1:0] arrays_all_data,
    output logic [IC_WAYS-1:0] arrays_parity_tag_error,

    // Fill of the victim way
    input logic mshr_all_install_valid,
    input logic [IC_SET_W-1:0] mshr_all_install_set,
    input logic [IC_TAG_W-1:0] mshr_arrays_install_tag,
    input logic [LINE_BITS-1:0] mshr_arrays_install_data,
    output logic [IC_WAY_W-1:0] arrays_mshr_install_way,
    output logic arrays_all_evict_valid,

    // Valid bit read ports
    input  logic [IC_SET_W-1:0] lookup_arrays_set_f2,
    output logic [ IC_WAYS-1:0] arrays_lookup_valid_f2,
    input  logic [IC_SET_W-1:0] probe_arrays_set,
    output logic [ IC_WAYS-1:0] arrays_probe_valid,
    input  logic [IC_SET_W-1:0] prefetch_arrays_set,
    output logic [ IC_WAYS-1:0] arrays_prefetch_valid,
    input  logic [IC_SET_W-1:0] parity_arrays_set,
    output logic [ IC_WAYS-1:0] arrays_parity_valid,

    // Valid clears and replacement touches
    input logic probe_all_clear_valid,
    input logic [IC_SET_W-1:0] probe_all_clear_set,
    input logic [IC_WAYS-1:0] probe_all_clear_ways,
    input logic lookup_arrays_touch_f2,
    input logic [IC_WAY_W-1:0] lookup_arrays_touch_way_f2,
    input logic [1:0] uc_icache_touch_valid,
    input logic [IC_SET_W-1:0] uc_icache_touch_set[2],
    input logic [IC_WAY_W-1:0] uc_icache_touch_way[2]
);

  localparam int unsigned TAG_STORED_W = IC_TAG_WORD_W + 1;
  localparam int unsigned TAG_BIT_W = $clog2(TAG_STORED_W + 1);
  localparam int unsigned DATA_STORED_W = IC_HALF_BITS;
  localparam int unsigned DATA_BIT_W = $clog2(DATA_STORED_W + 1);
  localparam int unsigned INJECT_BIT_W = $bits(ras_icache_inject.bit_index);

  logic [IC_SETS-1:0][IC_WAYS-1:0] valid_q;
  logic [IC_SETS-1:0][IC_PLRU_W-1:0] plru_q;
  logic [IC_SETS-1:0][IC_PLRU_W-1:0] plru_d;

  // Replacement touches of the previous cycle, not yet in plru_q
  logic fill_touch_q;
  logic [IC_SET_W-1:0] fill_touch_set_q;
  logic [IC_WAY_W-1:0] fill_touch_way_q;
  logic hit_touch_q;
  logic [IC_SET_W-1:0] hit_touch_set_q;
  logic [IC_WAY_W-1:0] hit_touch_way_q;
  logic [1:0] uc_touch_q;
  logic [IC_SET_W-1:0] uc_touch_set_q[2];
  logic [IC_WAY_W-1:0] uc_touch_way_q[2];
  logic [IC_PLRU_W-1:0] install_plru;

  // Victim choice
  logic [IC_WAYS-1:0] install_row_valid;
  logic [IC_WAY_W-1:0] install_way;
  logic install_has_invalid;

  // RAM ports
  lth_icache_tag_word_t install_tag_word;
  logic [IC_WAYS-1:0] tag_request;
  logic [IC_WAYS-1:0][IC_HALVES-1:0] data_request;
  logic [IC_SET_W-1:0] ram_set;
  logic [IC_WAYS-1:0][IC_TAG_WORD_W-1:0] tag_rdata;

  // The data halves keep their parity in the tag word, so their wrappers
  // report none
  logic [IC_WAYS-1:0] tag_parity_error;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IC_WAYS-1:0][IC_HALVES-1:0] data_parity_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // Error injection, one flip per arm request
  logic inject_arm_q;
  logic inject_tag_pending_q;
  logic inject_data_pending_q;
  logic [INJECT_BIT_W-1:0] inject_tag_bit_q;
  logic [INJECT_BIT_W-1:0] inject_data_bit_q;
  logic inject_edge;
  logic [IC_WAYS-1:0] tag_inject_done;
  logic [IC_WAYS-1:0][IC_HALVES-1:0] data_inject_done;
  logic tag_inject_done_q;
  logic data_inject_done_q;
  logic [TAG_BIT_W-1:0] tag_inject_bit;
  logic [IC_HALVES-1:0] data_inject_half;
  logic [DATA_BIT_W-1:0] data_inject_bit;

  // Victim: the lowest invalid way, else the pseudo-LRU way. The touches
  // still waiting in registers are applied on the way in, in the same order
  // as below, so the choice is the one an up-to-date state would give.
  assign install_row_valid = valid_q[mshr_all_install_set];
  always_comb begin
    install_plru = plru_q[mshr_all_install_set];
    for (int t = 0; t < 2; t++) begin
      if (uc_touch_q[t] && (uc_touch_set_q[t] == mshr_all_install_set)) begin
        install_plru = plru_touch(install_plru, uc_touch_way_q[t]);
      end
    end
    if (fill_touch_q && (fill_touch_set_q == mshr_all_install_set)) begin
      install_plru = plru_touch(install_plru, fill_touch_way_q);
    end
    if (hit_touch_q && (hit_touch_set_q == mshr_all_install_set)) begin
      install_plru = plru_touch(install_plru, hit_touch_way_q);
    end
  end

  always_comb begin
    install_has_invalid = 1'b0;
    install_way = plru_victim(install_plru);
    for (int w = IC_WAYS - 1; w >= 0; w--) begin
      if (!install_row_valid[w]) begin
        install_has_invalid = 1'b1;
        install_way = IC_WAY_W'(w);
      end
    end
  end

  assign arrays_mshr_install_way = install_way;
  assign arrays_all_evict_valid = mshr_all_install_valid && !install_has_invalid;

  // Valid bit reads
  assign arrays_lookup_valid_f2 = valid_q[lookup_arrays_set_f2];
  assign arrays_probe_valid = valid_q[probe_arrays_set];
  assign arrays_prefetch_valid = valid_q[prefetch_arrays_set];
  assign arrays_parity_valid = valid_q[parity_arrays_set];

  // RAM access
  assign install_tag_word.tag = mshr_arrays_install_tag;
  assign install_tag_word.data_parity = line_parity(mshr_arrays_install_data);
  assign install_tag_word.spare = '0;
  assign ram_set = mshr_all_install_valid ? mshr_all_install_set : all_arrays_read_set;

  always_comb begin
    for (int w = 0; w < IC_WAYS; w++) begin
      tag_request[w] = (mshr_all_install_valid && (install_way == IC_WAY_W'(w))) ||
          all_arrays_read_valid;
      for (int h = 0; h < IC_HALVES; h++) begin
        data_request[w][h] = (mshr_all_install_valid && (install_way == IC_WAY_W'(w))) ||
            (all_arrays_read_valid && all_arrays_read_halves[h]);
      end
    end
  end

  // Injection target bits: data bits past the first half go to the second
  assign inject_edge = ras_icache_inject.arm && !inject_arm_q;
  assign tag_inject_bit = (32'(inject_tag_bit_q) < TAG_STORED_W) ? TAG_BIT_W'(inject_tag_bit_q) :
                                                                    '1;
  always_comb begin
    data_inject_half = '0;
    data_inject_bit  = '1;
    if (32'(inject_data_bit_q) < DATA_STORED_W) begin
      data_inject_half[0] = 1'b1;
      data_inject_bit = DATA_BIT_W'(inject_data_bit_q);
    end else if (32'(inject_data_bit_q) < 2 * DATA_STORED_W) begin
      data_inject_half[1] = 1'b1;
      data_inject_bit = DATA_BIT_W'(32'(inject_data_bit_q) - DATA_STORED_W);
    end else begin
      data_inject_half[0] = 1'b1;
    end
  end

  for (genvar w = 0; w < IC_WAYS; w++) begin : g_way
    lth_sram_1p #(
        .DEPTH(IC_SETS),
        .WIDTH(IC_TAG_WORD_W)
    ) u_tag_ram (
        .clk               (clk),
        .req               (tag_request[w]),
        .we                (mshr_all_install_valid),
        .addr              (ram_set),
        .wdata             (install_tag_word),
        .rdata             (tag_rdata[w]),
        .rdata_parity_error(tag_parity_error[w]),
        .inject_arm        (inject_tag_pending_q && (install_way == IC_WAY_W'(w))),
        .inject_bit        (tag_inject_bit),
        .inject_done       (tag_inject_done[w])
    );

    assign arrays_all_tag[w] = tag_rdata[w];
    assign arrays_parity_tag_error[w] = tag_parity_error[w];

    for (genvar h = 0; h < IC_HALVES; h++) begin : g_half
      lth_sram_1p #(
          .DEPTH       (IC_SETS),
          .WIDTH       (IC_HALF_BITS),
          .STORE_PARITY(1'b0)
      ) u_data_ram (
          .clk(clk),
          .req(data_request[w][h]),
          .we(mshr_all_install_valid),
          .addr(ram_set),
          .wdata(mshr_arrays_install_data[h*IC_HALF_BITS+:IC_HALF_BITS]),
          .rdata(arrays_all_data[w][h*IC_HALF_BITS+:IC_HALF_BITS]),
          .rdata_parity_error(data_parity_error[w][h]),
          .inject_arm        (inject_data_pending_q && data_inject_half[h] &&
                              (install_way == IC_WAY_W'(w))),
          .inject_bit(data_inject_bit),
          .inject_done(data_inject_done[w][h])
      );
    end
  end

  // Valid bits: fence.i clears all, a fill sets its way ahead of a probe
  // clear of the same way, because the probe compared the old tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (recovery_icache_fencei_valid) begin
      valid_q <= '0;
    end else begin
      if (probe_all_clear_valid) begin
        valid_q[probe_all_clear_set] <= valid_q[probe_all_clear_set] & ~probe_all_clear_ways;
      end
      if (mshr_all_install_valid) begin
        valid_q[mshr_all_install_set][install_way] <= 1'b1;
      end
    end
  end

  // Replacement: touches are registered and written a cycle later, in the
  // order micro-op cache start line, its spill line, fill, fetch hit, so a
  // fetch's own hit ends up the most recent. Registering keeps the fill
  // grant, which arrives late from the f0 arbitration, and the micro-op
  // cache's touches off the 256 rows of next-state logic.
  always_comb begin
    plru_d = plru_q;
    for (int t = 0; t < 2; t++) begin
      if (uc_touch_q[t]) begin
        plru_d[uc_touch_set_q[t]] = plru_touch(plru_d[uc_touch_set_q[t]], uc_touch_way_q[t]);
      end
    end
    if (fill_touch_q) begin
      plru_d[fill_touch_set_q] = plru_touch(plru_d[fill_touch_set_q], fill_touch_way_q);
    end
    if (hit_touch_q) begin
      plru_d[hit_touch_set_q] = plru_touch(plru_d[hit_touch_set_q], hit_touch_way_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_q <= '0;
      fill_touch_q <= 1'b0;
      hit_touch_q <= 1'b0;
      uc_touch_q <= '0;
    end else begin
      plru_q <= plru_d;
      fill_touch_q <= mshr_all_install_valid;
      hit_touch_q <= lookup_arrays_touch_f2;
      uc_touch_q <= uc_icache_touch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mshr_all_install_valid) begin
      fill_touch_set_q <= mshr_all_install_set;
      fill_touch_way_q <= install_way;
    end
    if (lookup_arrays_touch_f2) begin
      hit_touch_set_q <= lookup_arrays_set_f2;
      hit_touch_way_q <= lookup_arrays_touch_way_f2;
    end
    for (int t = 0; t < 2; t++) begin
      if (uc_icache_touch_valid[t]) begin
        uc_touch_set_q[t] <= uc_icache_touch_set[t];
        uc_touch_way_q[t] <= uc_icache_touch_way[t];
      end
    end
  end

  // Injection requests: one flip per rising edge of arm, forgotten when arm
  // falls before the fill that would take it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_arm_q <= 1'b0;
      inject_tag_pending_q <= 1'b0;
      inject_data_pending_q <= 1'b0;
      inject_tag_bit_q <= '0;
      inject_data_bit_q <= '0;
      tag_inject_done_q <= 1'b0;
      data_inject_done_q <= 1'b0;
    end else begin
      inject_arm_q <= ras_icache_inject.arm;
      tag_inject_done_q <= |tag_inject_done;
      data_inject_done_q <= |data_inject_done;
      if (inject_edge && (ras_icache_inject.array == ARRAY_IC_TAG)) begin
        inject_tag_pending_q <= 1'b1;
        inject_tag_bit_q <= ras_icache_inject.bit_index;
      end else if ((|tag_inject_done) || !ras_icache_inject.arm) begin
        inject_tag_pending_q <= 1'b0;
      end
      if (inject_edge && (ras_icache_inject.array == ARRAY_IC_DATA)) begin
        inject_data_pending_q <= 1'b1;
        inject_data_bit_q <= ras_icache_inject.bit_index;
      end else if ((|data_inject_done) || !ras_icache_inject.arm) begin
        inject_data_pending_q <= 1'b0;
      end
    end
  end

  assign icache_ras_tag_inject_done  = tag_inject_done_q;
  assign icache_ras_data_inject_done = data_inject_done_q;

endmodule

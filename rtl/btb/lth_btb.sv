// Two-level BTB: 2,048 level-1 entries answered at p2 and 6,144 level-2
// entries answered at p3, kept exclusive by promotion with victim swap.
//
// Both levels of the lookup's bank are read at p1 and compared at p2. Every
// way of every bank and level is its own one-port RAM, so a commit-time update
// is a single way write, made one cycle after it is taken, into the bank that
// p1 is not reading. Promotions and parity invalidations found by lookups are
// written in free cycles of their bank, and the update port waits meanwhile.
module lth_btb
  import lth_pkg::*;
  import lth_btb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pred_btb_req_valid_p0,
    input logic [VA_W-1:0] pred_btb_req_pc_p0,
    output logic btb_pred_resp_valid_p2,
    output lth_btb_resp_t btb_pred_resp_p2,
    output logic btb_pred_resp_valid_p3,
    output lth_btb_resp_t btb_pred_resp_p3,

    input logic pred_btb_update_valid,
    // keep only steers the predictor top's queue
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_btb_update_t pred_btb_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic btb_pred_update_ready,

    output logic btb_pred_init_done,

    output logic btb_ras_err_valid,
    output lth_err_report_t btb_ras_err,
    input lth_inject_t ras_btb_inject,
    output logic btb_ras_inject_done
);

  localparam int unsigned INJECT_BIT_W = $clog2(BTB_STORED_W + 1);
  localparam int unsigned RAMS = PRED_BANKS * (BTB_L1_WAYS + BTB_L2_WAYS);
  localparam int unsigned L2_BASE = PRED_BANKS * BTB_L1_WAYS;

  // Init walk
  logic init_done_q;
  logic [BTB_L2_ROW_W-1:0] walk_row_q;
  logic walking;
  logic walk_l1;

  // Lookup pipeline
  logic live_p0;
  logic req_valid_p1_q;
  logic live_p1_q;
  logic bank_p1_q;
  logic [BTB_L1_ROW_W-1:0] row1_p1_q;
  logic [BTB_TAG_W-1:0] tag_p1_q;
  logic [VA_W-1:0] pc_p1_q;
  logic req_valid_p2_q;
  logic live_p2_q;
  logic bank_p2_q;
  logic [BTB_L1_ROW_W-1:0] row1_p2_q;
  logic [BTB_TAG_W-1:0] tag_p2_q;
  lth_btb_region_t region_p2_q;
  logic req_valid_p3_q;
  lth_btb_resp_t resp_p3_q;
  logic err_valid_p3_q;
  lth_err_report_t err_p3_q;

  // Update pipeline
  logic update_take;
  // The promoted flag and the spare meta bits do not steer the write
  /* verilator lint_off UNUSEDSIGNAL */
  lth_btb_meta_t update_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic update_l1;
  logic update_writes;
  logic update_alloc;
  logic update_valid_u1_q;
  logic update_l1_u1_q;
  logic update_bank_u1_q;
  logic [BTB_WAY_W-1:0] update_way_u1_q;
  logic [BTB_L1_ROW_W-1:0] update_row1_u1_q;
  logic [BTB_L2_ROW_W-1:0] update_row2_u1_q;
  lth_btb_word_t update_word_u1_q;

  // RAM ports
  logic [PRED_BANKS-1:0][BTB_L1_WAYS-1:0] l1_we;
  logic [PRED_BANKS-1:0][BTB_L1_WAYS-1:0][BTB_L1_ROW_W-1:0] l1_addr;
  lth_btb_word_t [PRED_BANKS-1:0][BTB_L1_WAYS-1:0] l1_wdata;
  lth_btb_word_t [PRED_BANKS-1:0][BTB_L1_WAYS-1:0] l1_rdata;
  logic [PRED_BANKS-1:0][BTB_L1_WAYS-1:0] l1_rerr;
  logic [PRED_BANKS-1:0][BTB_L2_WAYS-1:0] l2_we;
  logic [PRED_BANKS-1:0][BTB_L2_WAYS-1:0][BTB_L2_ROW_W-1:0] l2_addr;
  lth_btb_word_t [PRED_BANKS-1:0][BTB_L2_WAYS-1:0] l2_wdata;
  lth_btb_word_t [PRED_BANKS-1:0][BTB_L2_WAYS-1:0] l2_rdata;
  logic [PRED_BANKS-1:0][BTB_L2_WAYS-1:0] l2_rerr;
  logic [PRED_BANKS-1:0] bank_read;
  logic [PRED_BANKS-1:0] own_read;
  logic [RAMS-1:0] ram_we;
  logic [RAMS-1:0] ram_inject;
  logic [RAMS-1:0] ram_inject_done;
  logic inject_active;
  logic [INJECT_BIT_W-1:0] inject_bit;

  // p2 stage
  logic l1_hit_p2;
  lth_btb_entry_t l1_entry_p2;
  logic l2_hit_p2;
  lth_btb_entry_t l2_entry_p2;
  lth_btb_meta_t meta_p2;
  logic own_ok_p2;
  logic own_start_p2;
  lth_btb_own_t own_p2;
  logic victim_step_p2;
  logic err_valid_p2;
  lth_err_report_t err_p2;

  // Own writes and replacement counters
  logic own_pending;
  logic own_beat;
  logic own_last_beat;
  logic own_bank;
  logic [BTB_L1_ROW_W-1:0] own_row1;
  logic [BTB_L1_WAYS-1:0] own_l1_we;
  lth_btb_word_t [BTB_L1_WAYS-1:0] own_l1_wdata;
  logic own_l2_read;
  logic [BTB_L2_WAYS-1:0] own_l2_we;
  logic [BTB_L2_ROW_W-1:0] own_l2_row;
  lth_btb_word_t [BTB_L2_WAYS-1:0] own_l2_wdata;
  logic [BTB_L1_WAY_W-1:0] victim_count_q;
  logic [BTB_L2_WAY_W-1:0] alloc_count_q;

  // Init walk
  assign walking = !init_done_q;
  assign walk_l1 = walking && (walk_row_q < BTB_L2_ROW_W'(BTB_L1_ROWS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      walk_row_q  <= '0;
    end else if (walking) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == BTB_L2_ROW_W'(BTB_L2_ROWS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign btb_pred_init_done = init_done_q;

  // p0 to p1
  assign live_p0 = pred_btb_req_valid_p0 && init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_p1_q <= 1'b0;
      live_p1_q <= 1'b0;
    end else begin
      req_valid_p1_q <= pred_btb_req_valid_p0;
      live_p1_q <= live_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (live_p0) begin
      bank_p1_q <= btb_bank(pred_btb_req_pc_p0);
      row1_p1_q <= btb_row1(pred_btb_req_pc_p0);
      tag_p1_q  <= btb_tag(pred_btb_req_pc_p0);
      pc_p1_q   <= pred_btb_req_pc_p0;
    end
  end

  // p1 to p2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_p2_q <= 1'b0;
      live_p2_q <= 1'b0;
    end else begin
      req_valid_p2_q <= req_valid_p1_q;
      live_p2_q <= live_p1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (live_p1_q) begin
      bank_p2_q <= bank_p1_q;
      row1_p2_q <= row1_p1_q;
      tag_p2_q <= tag_p1_q;
      region_p2_q <= btb_region(pc_p1_q);
    end
  end

  // Commit-time update, written one cycle after it is taken
  assign btb_pred_update_ready = init_done_q && !own_pending;
  assign update_take = pred_btb_update_valid && btb_pred_update_ready;
  assign update_meta = lth_btb_meta_t'(pred_btb_update.meta);
  assign update_l1 = (update_meta.level == LEVEL_L1);
  assign update_writes = update_l1 || (update_meta.way < BTB_WAY_W'(BTB_L2_WAYS));
  assign update_alloc = update_take &&
      ((update_meta.level == LEVEL_MISS) || (update_meta.level == lth_btb_level_e'(2'd3)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_u1_q <= 1'b0;
    end else begin
      update_valid_u1_q <= update_take && update_writes;
    end
  end

  always_ff @(posedge clk) begin
    if (update_take) begin
      update_l1_u1_q <= update_l1;
      update_bank_u1_q <= btb_bank(pred_btb_update.start_va);
      update_way_u1_q <= update_l1 ? {1'b0, update_meta.way[BTB_L1_WAY_W-1:0]} : update_meta.way;
      update_row1_u1_q <= btb_row1(pred_btb_update.start_va);
      update_row2_u1_q <= btb_row2(
          btb_tag(pred_btb_update.start_va), btb_row1(pred_btb_update.start_va)
      );
      update_word_u1_q <= btb_encode(pred_btb_update.entry, pred_btb_update.start_va);
    end
  end

  // Replacement counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_count_q <= '0;
      alloc_count_q  <= '0;
    end else begin
      if (victim_step_p2) begin
        victim_count_q <= victim_count_q + 1'b1;
      end
      if (update_alloc) begin
        alloc_count_q <= (alloc_count_q == BTB_L2_WAY_W'(BTB_L2_WAYS - 1)) ? '0 :
            alloc_count_q + 1'b1;
      end
    end
  end

  // RAM port select: walk, lookup read, update write, own write
  always_comb begin
    for (int b = 0; b < PRED_BANKS; b++) begin
      bank_read[b] = live_p1_q && (bank_p1_q == 1'(b));
      own_read[b]  = own_l2_read && (own_bank == 1'(b));
      for (int w = 0; w < BTB_L1_WAYS; w++) begin
        l1_we[b][w] = 1'b0;
        l1_addr[b][w] = row1_p1_q;
        l1_wdata[b][w] = '0;
        if (walking) begin
          l1_we[b][w]   = walk_l1;
          l1_addr[b][w] = walk_row_q[BTB_L1_ROW_W-1:0];
        end else if (bank_read[b]) begin
          l1_addr[b][w] = row1_p1_q;
        end else if (update_valid_u1_q && update_l1_u1_q && (update_bank_u1_q == 1'(b)) &&
                     (update_way_u1_q == BTB_WAY_W'(w))) begin
          l1_we[b][w] = 1'b1;
          l1_addr[b][w] = update_row1_u1_q;
          l1_wdata[b][w] = update_word_u1_q;
        end else if (own_bank == 1'(b)) begin
          l1_we[b][w] = own_l1_we[w];
          l1_addr[b][w] = own_row1;
          l1_wdata[b][w] = own_l1_wdata[w];
        end
      end
      for (int w = 0; w < BTB_L2_WAYS; w++) begin
        l2_we[b][w] = 1'b0;
        l2_addr[b][w] = {tag_p1_q[0], row1_p1_q};
        l2_wdata[b][w] = '0;
        if (walking) begin
          l2_we[b][w]   = 1'b1;
          l2_addr[b][w] = walk_row_q;
        end else if (bank_read[b]) begin
          l2_addr[b][w] = btb_row2(tag_p1_q, row1_p1_q);
        end else if (update_valid_u1_q && !update_l1_u1_q && (update_bank_u1_q == 1'(b)) &&
                     (update_way_u1_q == BTB_WAY_W'(w))) begin
          l2_we[b][w] = 1'b1;
          l2_addr[b][w] = update_row2_u1_q;
          l2_wdata[b][w] = update_word_u1_q;
        end else if (own_bank == 1'(b)) begin
          l2_we[b][w] = own_l2_we[w];
          l2_addr[b][w] = own_l2_row;
          l2_wdata[b][w] = own_l2_wdata[w];
        end
      end
    end
  end

  // Injection lands on the first RAM written: level 1 first, then bank, then way
  always_comb begin
    for (int b = 0; b < PRED_BANKS; b++) begin
      for (int w = 0; w < BTB_L1_WAYS; w++) begin
        ram_we[b*BTB_L1_WAYS+w] = l1_we[b][w];
      end
      for (int w = 0; w < BTB_L2_WAYS; w++) begin
        ram_we[L2_BASE+b*BTB_L2_WAYS+w] = l2_we[b][w];
      end
    end
  end

  assign inject_active = ras_btb_inject.arm && (ras_btb_inject.array == ARRAY_BTB);
  assign ram_inject = inject_active ? (ram_we & ~(ram_we - 1'b1)) : '0;
  // An index past the stored word must flip nothing, so it is sent as one
  // the wrappers never match
  assign inject_bit = (ras_btb_inject.bit_index < 10'(BTB_STORED_W)) ?
      INJECT_BIT_W'(ras_btb_inject.bit_index) : '1;
  assign btb_ras_inject_done = |ram_inject_done;

  // Arrays, one RAM per way, bank and level
  for (genvar b = 0; b < PRED_BANKS; b++) begin : g_bank
    for (genvar w = 0; w < BTB_L1_WAYS; w++) begin : g_l1
      lth_sram_1p #(
          .DEPTH(BTB_L1_ROWS),
          .WIDTH(BTB_WORD_W)
      ) u_ram (
          .clk               (clk),
          .req               (bank_read[b] || l1_we[b][w]),
          .we                (l1_we[b][w]),
          .addr              (l1_addr[b][w]),
          .wdata             (l1_wdata[b][w]),
          .rdata             (l1_rdata[b][w]),
          .rdata_parity_error(l1_rerr[b][w]),
          .inject_arm        (ram_inject[b*BTB_L1_WAYS+w]),
          .inject_bit        (inject_bit),
          .inject_done       (ram_inject_done[b*BTB_L1_WAYS+w])
      );
    end
    for (genvar w = 0; w < BTB_L2_WAYS; w++) begin : g_l2
      lth_sram_1p #(
          .DEPTH(BTB_L2_ROWS),
          .WIDTH(BTB_WORD_W)
      ) u_ram (
          .clk               (clk),
          .req               (bank_read[b] || own_read[b] || l2_we[b][w]),
          .we                (l2_we[b][w]),
          .addr              (l2_addr[b][w]),
          .wdata             (l2_wdata[b][w]),
          .rdata             (l2_rdata[b][w]),
          .rdata_parity_error(l2_rerr[b][w]),
          .inject_arm        (ram_inject[L2_BASE+b*BTB_L2_WAYS+w]),
          .inject_bit        (inject_bit),
          .inject_done       (ram_inject_done[L2_BASE+b*BTB_L2_WAYS+w])
      );
    end
  end

  // p2 compare
  assign own_ok_p2 = (!own_pending || own_last_beat) &&
      !(update_valid_u1_q && (update_bank_u1_q == bank_p2_q) &&
        (update_row1_u1_q == row1_p2_q)) &&
      !(own_beat && (own_bank == bank_p2_q) && (own_row1 == row1_p2_q));

  lth_btb_lookup u_lookup (
      .live           (live_p2_q),
      .bank           (bank_p2_q),
      .row1           (row1_p2_q),
      .tag            (tag_p2_q),
      .region         (region_p2_q),
      .l1_word        (l1_rdata[bank_p2_q]),
      .l1_parity_error(l1_rerr[bank_p2_q]),
      .l2_word        (l2_rdata[bank_p2_q]),
      .l2_parity_error(l2_rerr[bank_p2_q]),
      .victim_count   (victim_count_q),
      .alloc_count    (alloc_count_q),
      .own_ok         (own_ok_p2),
      .l1_hit         (l1_hit_p2),
      .l1_entry       (l1_entry_p2),
      .l2_hit         (l2_hit_p2),
      .l2_entry       (l2_entry_p2),
      .meta           (meta_p2),
      .own_start      (own_start_p2),
      .own            (own_p2),
      .victim_step    (victim_step_p2),
      .err_valid      (err_valid_p2),
      .err            (err_p2)
  );

  assign btb_pred_resp_valid_p2 = req_valid_p2_q;
  assign btb_pred_resp_p2.hit   = l1_hit_p2;
  assign btb_pred_resp_p2.entry = l1_entry_p2;
  assign btb_pred_resp_p2.meta  = BTB_META_W'(meta_p2);

  // Own writes
  lth_btb_own_write u_own_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (own_start_p2),
      .own_in         (own_p2),
      .read_busy      (live_p1_q),
      .read_bank      (bank_p1_q),
      .update_write   (update_valid_u1_q),
      .l2_rdata       (l2_rdata[own_bank]),
      .l2_parity_error(l2_rerr[own_bank]),
      .pending        (own_pending),
      .beat_write     (own_beat),
      .last_beat      (own_last_beat),
      .bank           (own_bank),
      .row1           (own_row1),
      .l1_we          (own_l1_we),
      .l1_wdata       (own_l1_wdata),
      .l2_read        (own_l2_read),
      .l2_we          (own_l2_we),
      .l2_row         (own_l2_row),
      .l2_wdata       (own_l2_wdata)
  );

  // p3 answer and error report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_p3_q <= 1'b0;
      err_valid_p3_q <= 1'b0;
    end else begin
      req_valid_p3_q <= req_valid_p2_q;
      err_valid_p3_q <= err_valid_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid_p2_q) begin
      resp_p3_q.hit   <= l2_hit_p2;
      resp_p3_q.entry <= l2_entry_p2;
      resp_p3_q.meta  <= BTB_META_W'(meta_p2);
    end
    if (err_valid_p2) begin
      err_p3_q <= err_p2;
    end
  end

  assign btb_pred_resp_valid_p3 = req_valid_p3_q;
  assign btb_pred_resp_p3 = resp_p3_q;
  assign btb_ras_err_valid = err_valid_p3_q;
  assign btb_ras_err = err_p3_q;

endmodule

// Indirect-target predictor: one tagged table of full targets
//
// A lookup at p0 hashes the block address with the folded history of the
// 44-bit TAGE table and reads the block's bank. p1 checks tag and parity, and
// the target leaves from flops at p2. A mispredicted indirect jump writes its
// real target at commit, into the row and tag that the lookup computed.
module lth_ittage
  import lth_pkg::*;
  import lth_tage_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup and answer
    input logic pred_ittage_req_valid_p0,
    input logic [VA_W-1:0] pred_ittage_req_pc_p0,
    // Only the folds of one table are used
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_ghist_state_t pred_ittage_req_hist_p0,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ittage_pred_resp_valid_p2,
    output lth_ittage_resp_t ittage_pred_resp_p2,

    // Commit-time update
    input logic pred_ittage_update_valid,
    // The history and the keep flag do not change the write
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_ittage_update_t pred_ittage_update,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ittage_pred_update_ready,
    output logic ittage_pred_init_done,

    // Parity reports and injection
    output logic ittage_ras_err_valid,
    output lth_err_report_t ittage_ras_err,
    input lth_inject_t ras_ittage_inject,
    output logic ittage_ras_inject_done
);

  localparam int unsigned ROW_BITS = $bits(lth_ittage_row_t);

  logic init_done_q;
  logic [ITTAGE_ROW_W-1:0] walk_row_q;
  logic walking;

  logic read_p0;
  logic bank_p0;
  logic [ITTAGE_ROW_W-1:0] row_p0;
  logic [ITTAGE_TAG_W-1:0] tag_p0;

  logic valid_p1_q;
  logic read_p1_q;
  logic bank_p1_q;
  logic [ITTAGE_ROW_W-1:0] row_p1_q;
  logic [ITTAGE_TAG_W-1:0] tag_p1_q;
  lth_ittage_row_t rdata_p1;
  logic perr_p1;
  logic hit_p1;
  lth_ittage_resp_t resp_p1;
  logic err_valid_p1;

  logic valid_p2_q;
  lth_ittage_resp_t resp_p2_q;
  logic err_valid_p2_q;
  logic [ITTAGE_ROW_W:0] err_location_p2_q;

  logic update_take;
  // The hit flag is for the predictor top
  /* verilator lint_off UNUSEDSIGNAL */
  lth_ittage_meta_t update_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_valid;
  logic write_bank;
  logic [ITTAGE_ROW_W-1:0] write_row;
  lth_ittage_row_t write_data;
  logic inject_arm;

  // Reset walk
  assign walking = !init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (walking) begin
      walk_row_q  <= walk_row_q + 1'b1;
      init_done_q <= (walk_row_q == ITTAGE_ROW_W'(ITTAGE_ROWS - 1));
    end
  end

  assign ittage_pred_init_done = init_done_q;
  assign ittage_pred_update_ready = init_done_q;

  // p0 hashes
  assign read_p0 = pred_ittage_req_valid_p0 && init_done_q;
  assign bank_p0 = pred_ittage_req_pc_p0[PRED_BANK_BIT];
  assign row_p0 = ittage_row(
      pred_ittage_req_pc_p0, pred_ittage_req_hist_p0.fold_idx[ITTAGE_HIST_TABLE]
  );
  assign tag_p0 = ittage_tag(
      pred_ittage_req_pc_p0, pred_ittage_req_hist_p0.fold_tag[ITTAGE_HIST_TABLE]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1_q <= 1'b0;
      read_p1_q  <= 1'b0;
    end else begin
      valid_p1_q <= pred_ittage_req_valid_p0;
      read_p1_q  <= read_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_p0) begin
      bank_p1_q <= bank_p0;
      row_p1_q  <= row_p0;
      tag_p1_q  <= tag_p0;
    end
  end

  // Update: write the real target after a mispredict, clean a failing row
  assign update_take = pred_ittage_update_valid && init_done_q;
  assign update_meta = lth_ittage_meta_t'(pred_ittage_update.meta);
  assign write_bank  = pred_ittage_update.start_va[PRED_BANK_BIT];
  assign write_row   = update_meta.row;
  assign write_valid = update_take && (pred_ittage_update.mispredict || update_meta.perr);

  always_comb begin
    write_data = '0;
    if (pred_ittage_update.mispredict) begin
      write_data.valid = 1'b1;
      write_data.tag = update_meta.tag;
      write_data.target = pred_ittage_update.target;
    end
  end

  assign inject_arm = ras_ittage_inject.arm && (ras_ittage_inject.array == ARRAY_ITTAGE) &&
      init_done_q;

  lth_tage_array #(
      .ROWS (ITTAGE_ROWS),
      .WIDTH(ROW_BITS),
      .PARTS(1),
      .CLEAN('0)
  ) u_table (
      .clk              (clk),
      .walk_valid       (walking),
      .walk_row         (walk_row_q),
      .read_valid       (read_p0),
      .read_bank        (bank_p0),
      .read_row         (row_p0),
      .read_data        (rdata_p1),
      .read_parity_error(perr_p1),
      .write_valid      (write_valid),
      .write_bank       (write_bank),
      .write_row        (write_row),
      .write_data       (write_data),
      .inject_arm       (inject_arm),
      .inject_bit       (ras_ittage_inject.bit_index),
      .inject_done      (ittage_ras_inject_done)
  );

  // p1 tag and parity check
  assign hit_p1 = read_p1_q && rdata_p1.valid && (rdata_p1.tag == tag_p1_q) && !perr_p1;
  assign err_valid_p1 = read_p1_q && perr_p1;

  always_comb begin
    lth_ittage_meta_t meta;
    meta = '0;
    meta.hit = hit_p1;
    meta.perr = err_valid_p1;
    if (read_p1_q) begin
      meta.row = row_p1_q;
      meta.tag = tag_p1_q;
    end
    resp_p1.hit = hit_p1;
    resp_p1.target = hit_p1 ? rdata_p1.target : '0;
    resp_p1.meta = ITTAGE_META_W'(meta);
  end

  // p2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2_q <= 1'b0;
      err_valid_p2_q <= 1'b0;
    end else begin
      valid_p2_q <= valid_p1_q;
      err_valid_p2_q <= err_valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1_q) begin
      resp_p2_q <= resp_p1;
    end
    if (err_valid_p1) begin
      err_location_p2_q <= {row_p1_q, bank_p1_q};
    end
  end

  assign ittage_pred_resp_valid_p2 = valid_p2_q;
  assign ittage_pred_resp_p2 = resp_p2_q;
  assign ittage_ras_err_valid = err_valid_p2_q;
  assign ittage_ras_err.array = ARRAY_ITTAGE;
  assign ittage_ras_err.location = ERR_LOCATION_W'(err_location_p2_q);
  assign ittage_ras_err.corrected = 1'b1;

endmodule

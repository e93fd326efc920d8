// TAGE direction predictor for the two branch slots of a fetch block
//
// A lookup at p0 reads the bimodal base and the six tagged tables of the
// block's bank, hashed with the history (already repaired in a repair
// cycle), and p1 picks the longest tag match and the alternate, so the
// answer leaves from flops at p2. The metadata names the rows an update may
// write, so updates are written in the cycle they are taken into the bank
// that p0 is not reading. After reset every row is walked clean before init
// done rises.
module lth_tage
  import lth_pkg::*;
  import lth_tage_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup and answer
    input logic pred_tage_req_valid_p0,
    input logic [VA_W-1:0] pred_tage_req_pc_p0,
    output logic tage_pred_resp_valid_p2,
    output lth_tage_resp_t tage_pred_resp_p2,

    // Speculative history
    output lth_ghist_state_t tage_pred_hist,
    output lth_ghist_state_t tage_pred_lookup_hist_p0,
    input logic pred_tage_hist_push_valid_p2,
    input lth_hist_push_t pred_tage_hist_push_p2,
    input logic pred_tage_repair_valid,
    input lth_ghist_repair_t pred_tage_repair,

    // Commit-time update
    input logic pred_tage_update_valid,
    input lth_tage_update_t pred_tage_update,
    output logic tage_pred_update_ready,
    output logic tage_pred_init_done,

    // Parity reports and injection
    output logic tage_ras_err_valid,
    output lth_err_report_t tage_ras_err,
    input lth_inject_t ras_tage_inject,
    output logic tage_ras_inject_done
);

  localparam int unsigned BIM_PARTS = 2;
  localparam int unsigned WALK_ROWS = BIM_ROWS / BIM_PARTS;
  localparam int unsigned WALK_W = $clog2(WALK_ROWS);
  localparam int unsigned TABLE_WALK_W = $clog2(TAGE_ROWS);
  localparam int unsigned TABLE_ROW_BITS = $bits(lth_tage_row_t);
  localparam int unsigned BIM_ROW_BITS = $bits(lth_bim_row_t);

  // Reset walk
  logic init_done_q;
  logic [WALK_W-1:0] walk_row_q;
  logic walking;

  // Lookup
  logic read_p0;
  logic bank_p0;
  logic [TAGE_TABLES-1:0][TAGE_ROW_W-1:0] row_p0;
  logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0] tag_p0;
  logic [BIM_INDEX_W-1:0] bim_row_p0;

  logic valid_p1_q;
  logic read_p1_q;
  logic bank_p1_q;
  logic [TAGE_TABLES-1:0][TAGE_ROW_W-1:0] row_p1_q;
  logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0] tag_p1_q;
  logic [BIM_INDEX_W-1:0] bim_row_p1_q;

  lth_tage_row_t [TAGE_TABLES-1:0] table_rdata_p1;
  logic [TAGE_TABLES-1:0] table_perr_p1;
  lth_bim_row_t bim_rdata_p1;
  logic bim_perr_p1;
  logic [BTB_SLOTS-1:0] taken_p1;
  lth_tage_meta_t meta_p1;
  logic err_valid_p1;
  logic [TAGE_TABLE_W-1:0] err_component_p1;
  lth_err_report_t err_p1;

  logic valid_p2_q;
  lth_tage_resp_t resp_p2_q;
  logic err_valid_p2_q;
  lth_err_report_t err_p2_q;

  // Update
  logic update_take;
  logic write_bank;
  logic [TAGE_TABLES-1:0] table_write;
  logic [TAGE_TABLES-1:0][TAGE_ROW_W-1:0] table_write_row;
  lth_tage_row_t [TAGE_TABLES-1:0] table_write_data;
  logic bim_write;
  logic [BIM_INDEX_W-1:0] bim_write_row;
  lth_bim_row_t bim_write_data;

  // Injection
  logic inject_pending;
  logic bim_inject_arm;
  logic [TAGE_TABLES-1:0] table_inject_arm;
  logic bim_inject_done;
  logic [TAGE_TABLES-1:0] table_inject_done;

  // History
  lth_ghist u_ghist (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (pred_tage_hist_push_valid_p2),
      .push        (pred_tage_hist_push_p2),
      .repair_valid(pred_tage_repair_valid),
      .repair      (pred_tage_repair),
      .state       (tage_pred_hist),
      .lookup      (tage_pred_lookup_hist_p0)
  );

  // Reset walk, one row of every RAM a cycle
  assign walking = !init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (walking) begin
      walk_row_q  <= walk_row_q + 1'b1;
      init_done_q <= (walk_row_q == WALK_W'(WALK_ROWS - 1));
    end
  end

  assign tage_pred_init_done = init_done_q;
  assign tage_pred_update_ready = init_done_q;

  // p0 hashes
  assign read_p0 = pred_tage_req_valid_p0 && init_done_q;
  assign bank_p0 = pred_tage_req_pc_p0[PRED_BANK_BIT];
  assign bim_row_p0 = bim_index(pred_tage_req_pc_p0);

  for (genvar k = 0; k < TAGE_TABLES; k++) begin : g_hash
    assign row_p0[k] = tage_row(pred_tage_req_pc_p0, tage_pred_lookup_hist_p0.fold_idx[k]);
    assign tag_p0[k] = tage_tag(pred_tage_req_pc_p0, tage_pred_lookup_hist_p0.fold_tag[k]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1_q <= 1'b0;
      read_p1_q  <= 1'b0;
    end else begin
      valid_p1_q <= pred_tage_req_valid_p0;
      read_p1_q  <= read_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_p0) begin
      bank_p1_q <= bank_p0;
      row_p1_q <= row_p0;
      tag_p1_q <= tag_p0;
      bim_row_p1_q <= bim_row_p0;
    end
  end

  // Update writes
  assign update_take = pred_tage_update_valid && init_done_q;

  lth_tage_update u_update (
      .update_valid(update_take),
      .update      (pred_tage_update),
      .write_bank  (write_bank),
      .table_write (table_write),
      .table_row   (table_write_row),
      .table_data  (table_write_data),
      .bim_write   (bim_write),
      .bim_row     (bim_write_row),
      .bim_data    (bim_write_data)
  );

  // Injection lands on the first array written: bimodal, then table 1 up
  assign inject_pending = ras_tage_inject.arm && (ras_tage_inject.array == ARRAY_TAGE) &&
      init_done_q;
  assign bim_inject_arm = inject_pending && bim_write;

  always_comb begin
    logic taken_earlier;
    taken_earlier = bim_write;
    for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
      table_inject_arm[k] = inject_pending && table_write[k] && !taken_earlier;
      taken_earlier = taken_earlier || table_write[k];
    end
  end

  assign tage_ras_inject_done = bim_inject_done || (table_inject_done != '0);

  // Arrays
  lth_tage_array #(
      .ROWS (BIM_ROWS),
      .WIDTH(BIM_ROW_BITS),
      .PARTS(BIM_PARTS),
      .CLEAN({BTB_SLOTS{BIM_WEAK_NOT_TAKEN}})
  ) u_bimodal (
      .clk              (clk),
      .walk_valid       (walking),
      .walk_row         (walk_row_q),
      .read_valid       (read_p0),
      .read_bank        (bank_p0),
      .read_row         (bim_row_p0),
      .read_data        (bim_rdata_p1),
      .read_parity_error(bim_perr_p1),
      .write_valid      (bim_write),
      .write_bank       (write_bank),
      .write_row        (bim_write_row),
      .write_data       (bim_write_data),
      .inject_arm       (bim_inject_arm),
      .inject_bit       (ras_tage_inject.bit_index),
      .inject_done      (bim_inject_done)
  );

  for (genvar k = 0; k < TAGE_TABLES; k++) begin : g_table
    lth_tage_array #(
        .ROWS (TAGE_ROWS),
        .WIDTH(TABLE_ROW_BITS),
        .PARTS(1),
        .CLEAN('0)
    ) u_table (
        .clk              (clk),
        .walk_valid       (walking),
        .walk_row         (walk_row_q[TABLE_WALK_W-1:0]),
        .read_valid       (read_p0),
        .read_bank        (bank_p0),
        .read_row         (row_p0[k]),
        .read_data        (table_rdata_p1[k]),
        .read_parity_error(table_perr_p1[k]),
        .write_valid      (table_write[k]),
        .write_bank       (write_bank),
        .write_row        (table_write_row[k]),
        .write_data       (table_write_data[k]),
        .inject_arm       (table_inject_arm[k]),
        .inject_bit       (ras_tage_inject.bit_index),
        .inject_done      (table_inject_done[k])
    );
  end

  // p1 select
  lth_tage_select u_select (
      .read_p1         (read_p1_q),
      .index_p1        (row_p1_q),
      .tag_p1          (tag_p1_q),
      .row_p1          (table_rdata_p1),
      .row_perr_p1     (table_perr_p1),
      .bim_p1          (bim_rdata_p1),
      .bim_perr_p1     (bim_perr_p1),
      .taken_p1        (taken_p1),
      .meta_p1         (meta_p1),
      .err_valid_p1    (err_valid_p1),
      .err_component_p1(err_component_p1)
  );

  // Error location
  always_comb begin
    err_p1.array = ARRAY_TAGE;
    err_p1.corrected = 1'b1;
    err_p1.location = '0;
    err_p1.location[15:13] = err_component_p1;
    if (err_component_p1 == '0) begin
      err_p1.location[11:0] = {bim_row_p1_q, bank_p1_q};
    end else begin
      for (int unsigned k = 0; k < TAGE_TABLES; k++) begin
        if (err_component_p1 == TAGE_TABLE_W'(k + 1)) begin
          err_p1.location[TAGE_ROW_W:0] = {row_p1_q[k], bank_p1_q};
        end
      end
    end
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
      resp_p2_q.taken <= taken_p1;
      resp_p2_q.meta  <= TAGE_META_W'(meta_p1);
    end
    if (err_valid_p1) begin
      err_p2_q <= err_p1;
    end
  end

  assign tage_pred_resp_valid_p2 = valid_p2_q;
  assign tage_pred_resp_p2 = resp_p2_q;
  assign tage_ras_err_valid = err_valid_p2_q;
  assign tage_ras_err = err_p2_q;

endmodule

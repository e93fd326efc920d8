// FTQ error reports and error injection
//
// The FTQ's reads find parity errors at several places in one cycle. We keep
// a logged flag per entry so each entry reports once between its allocation
// and its reuse, pick one report a cycle by a fixed order and register it for
// the register bank. Injection takes one flip per rising edge of the bank's
// arm and aims it at the next address word or checkpoint and metadata word.
module lth_ftq_errors
  import lth_pkg::*;
  import lth_ftq_pkg::*;
#(
    parameter int unsigned DEPTH = FTQ_DEPTH,
    parameter int unsigned ADDR_WORD_W = FTQ_ADDR_WORD_W,
    parameter int unsigned FINAL_WORD_W = FTQ_FINAL_WORD_W,
    parameter int unsigned PORTS = RENAME_WIDTH,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned INJECT_W = $bits(lth_inject_t) - $bits(lth_array_e) - 1
) (
    input logic clk,
    input logic rst_n,

    // Allocation clears the entry's logged flag
    input logic alloc,
    input logic [IDX_W-1:0] alloc_idx,
    input logic final_write,

    // Detections, highest priority first
    input logic update_error_valid,
    input logic [IDX_W-1:0] update_error_idx,
    input lth_ftq_group_e update_error_group,
    input logic restore_error_valid,
    input logic [IDX_W-1:0] restore_error_idx,
    input logic fetch_error_valid,
    input logic [IDX_W-1:0] fetch_error_idx,
    input lth_ftq_group_e fetch_error_group,
    input logic [PORTS-1:0] queue_error_valid,
    input logic [IDX_W-1:0] queue_error_idx[PORTS],
    input lth_ftq_group_e queue_error_group[PORTS],

    // Injection
    input lth_inject_t ras_ftq_inject,
    input logic store_inject_done,
    output logic inject_addr_arm,
    output logic inject_final_arm,
    output logic [INJECT_W-1:0] inject_word_bit,

    // Register bank
    output logic ftq_ras_err_valid,
    output lth_err_report_t ftq_ras_err,
    output logic ftq_ras_inject_done
);

  logic [DEPTH-1:0] logged_q;
  logic report;
  logic [IDX_W-1:0] report_idx;
  lth_ftq_group_e report_group;
  logic err_valid_q;
  logic [IDX_W-1:0] err_idx_q;
  lth_ftq_group_e err_group_q;

  logic inject_request;
  logic inject_seen_q;
  logic inject_pending_q;
  logic [INJECT_W-1:0] inject_bit_q;
  logic inject_live;
  logic addr_target;
  logic final_target;
  logic inject_done;
  logic inject_done_q;

  // Report selection
  always_comb begin
    report = 1'b0;
    report_idx = '0;
    report_group = FTQ_GROUP_START;
    for (int k = PORTS - 1; k >= 0; k--) begin
      if (queue_error_valid[k] && !logged_q[queue_error_idx[k]]) begin
        report = 1'b1;
        report_idx = queue_error_idx[k];
        report_group = queue_error_group[k];
      end
    end
    if (fetch_error_valid && !logged_q[fetch_error_idx]) begin
      report = 1'b1;
      report_idx = fetch_error_idx;
      report_group = fetch_error_group;
    end
    if (restore_error_valid && !logged_q[restore_error_idx]) begin
      report = 1'b1;
      report_idx = restore_error_idx;
      report_group = FTQ_GROUP_CKPT;
    end
    if (update_error_valid && !logged_q[update_error_idx]) begin
      report = 1'b1;
      report_idx = update_error_idx;
      report_group = update_error_group;
    end
  end

  // Allocation wins over a report of the entry it reuses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logged_q <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (alloc && (alloc_idx == IDX_W'(e))) begin
          logged_q[e] <= 1'b0;
        end else if (report && (report_idx == IDX_W'(e))) begin
          logged_q[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= report;
    end
  end

  always_ff @(posedge clk) begin
    if (report) begin
      err_idx_q   <= report_idx;
      err_group_q <= report_group;
    end
  end

  assign ftq_ras_err_valid = err_valid_q;
  assign ftq_ras_err.array = ARRAY_FTQ;
  assign ftq_ras_err.location = ERR_LOCATION_W'({err_group_q, 3'b000, err_idx_q});
  assign ftq_ras_err.corrected = 1'b1;

  // One flip per rising edge of the request. A bit past both words flips
  // nothing and completes with the next write of either.
  assign inject_request = ras_ftq_inject.arm && (ras_ftq_inject.array == ARRAY_FTQ);
  assign inject_live = inject_pending_q && inject_request;
  assign addr_target = 32'(inject_bit_q) < ADDR_WORD_W;
  assign final_target = !addr_target && (32'(inject_bit_q) < ADDR_WORD_W + FINAL_WORD_W);

  assign inject_addr_arm = inject_live && addr_target;
  assign inject_final_arm = inject_live && final_target;
  assign inject_word_bit = addr_target ? inject_bit_q : inject_bit_q - INJECT_W'(ADDR_WORD_W);

  assign inject_done = (inject_addr_arm && alloc) || store_inject_done ||
      (inject_live && !addr_target && !final_target && (alloc || final_write));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_seen_q <= 1'b0;
      inject_pending_q <= 1'b0;
      inject_done_q <= 1'b0;
    end else begin
      inject_seen_q <= inject_request;
      inject_done_q <= inject_done;
      if (inject_request && !inject_seen_q) begin
        inject_pending_q <= 1'b1;
      end else if (inject_done || !inject_request) begin
        inject_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inject_request && !inject_seen_q) begin
      inject_bit_q <= ras_ftq_inject.bit_index;
    end
  end

  assign ftq_ras_inject_done = inject_done_q;

endmodule

// Joins the micro-op cache's corrections, refetches and block facts with
// those of the fetch path, for recovery control and the FTQ
//
// Corrections and restarts of the two paths squash each other's younger
// blocks, so in a cycle with both only the older one is passed on. Block
// facts have one FTQ port: the fetch path's go first and the micro-op
// cache's wait in a small queue, from which a squash removes its blocks.
module lth_uop_cache_join
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic recovery_join_squash_valid,
    // A delivery-only squash drops facts like any other
    /* verilator lint_off UNUSEDSIGNAL */
    input lth_squash_t recovery_join_squash,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fetch-side corrections
    input  logic           predecode_join_fix_valid,
    input  lth_fetch_fix_t predecode_join_fix,
    input  logic           uc_join_fix_valid,
    input  lth_fetch_fix_t uc_join_fix,
    input  logic           uc_join_fix_yield,
    output logic           join_recovery_fix_valid,
    output lth_fetch_fix_t join_recovery_fix,
    output logic           join_recovery_fix_yield,

    // Delivery restarts
    input  logic           uq_join_restart_valid,
    input  lth_fetch_pos_t uq_join_restart_pos,
    input  logic           uc_join_refetch_valid,
    input  lth_fetch_pos_t uc_join_refetch_pos,
    output logic           join_recovery_restart_valid,
    output lth_fetch_pos_t join_recovery_restart_pos,

    // Block facts
    input  logic            predecode_join_info_valid,
    input  lth_block_info_t predecode_join_info,
    input  logic            uc_join_info_valid,
    input  lth_block_info_t uc_join_info,
    output logic            join_ftq_info_valid,
    output lth_block_info_t join_ftq_info
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned IDX_W = $clog2(DEPTH);

  logic uc_fix_first;
  logic uc_refetch_first;

  lth_block_info_t held_q[DEPTH];
  logic [DEPTH-1:0] held_valid_q;
  logic [DEPTH-1:0] held_keep;
  logic [DEPTH-1:0] held_valid_d;
  lth_block_info_t held_d[DEPTH];
  logic uc_info_live;

  // Older correction wins
  assign uc_fix_first = uc_join_fix_valid && (!predecode_join_fix_valid || ftq_younger(
      predecode_join_fix.ptr, uc_join_fix.ptr
  ));
  assign join_recovery_fix_valid = predecode_join_fix_valid || uc_join_fix_valid;
  assign join_recovery_fix = uc_fix_first ? uc_join_fix : predecode_join_fix;
  assign join_recovery_fix_yield = uc_fix_first && uc_join_fix_yield;

  // Older restart wins
  assign uc_refetch_first = uc_join_refetch_valid && (!uq_join_restart_valid || pos_squashed(
      uq_join_restart_pos, uc_join_refetch_pos
  ));
  assign join_recovery_restart_valid = uq_join_restart_valid || uc_join_refetch_valid;
  assign join_recovery_restart_pos = uc_refetch_first ? uc_join_refetch_pos : uq_join_restart_pos;

  // Facts: queued ones that a squash covers are dropped
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      held_keep[i] = held_valid_q[i] &&
          !(recovery_join_squash_valid &&
            pos_squashed('{ptr: held_q[i].ptr, offset: '0}, recovery_join_squash.pos));
    end
  end

  assign uc_info_live = uc_join_info_valid && !(recovery_join_squash_valid && pos_squashed(
      '{ptr: uc_join_info.ptr, offset: '0}, recovery_join_squash.pos
  ));

  always_comb begin
    join_ftq_info_valid = 1'b1;
    join_ftq_info = predecode_join_info;
    if (!predecode_join_info_valid) begin
      if (held_valid_q[0]) begin
        join_ftq_info = held_q[0];
      end else if (uc_join_info_valid) begin
        join_ftq_info = uc_join_info;
      end else begin
        join_ftq_info_valid = 1'b0;
      end
    end
  end

  // Compact the survivors, then append; the oldest is lost when it is full
  always_comb begin
    logic [IDX_W:0] count;
    logic shift;
    count = '0;
    shift = !predecode_join_info_valid && held_valid_q[0];
    held_valid_d = '0;
    for (int i = 0; i < DEPTH; i++) begin
      held_d[i] = held_q[i];
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (held_keep[i] && !(shift && (i == 0))) begin
        held_d[count[IDX_W-1:0]] = held_q[i];
        held_valid_d[count[IDX_W-1:0]] = 1'b1;
        count = count + 1'b1;
      end
    end
    if (uc_info_live && (predecode_join_info_valid || held_valid_q[0])) begin
      if (count == (IDX_W + 1)'(DEPTH)) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          held_d[i] = held_d[i+1];
        end
        held_d[DEPTH-1] = uc_join_info;
      end else begin
        held_d[count[IDX_W-1:0]] = uc_join_info;
        held_valid_d[count[IDX_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      held_valid_q <= held_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      held_q[i] <= held_d[i];
    end
  end

endmodule

// Holds micro-op cache blocks behind an entry that the micro-op cache sent
// back through the decode path, and a corrected block for two cycles
//
// A refetch restarts its entry with a delivery-only squash, which the
// queue's order check counts as ending the entry, so a younger hit could be
// written first. Younger blocks wait here until the decoder has written the
// refetched entry's last micro-op or a micro-op of a younger entry, or until
// a squash ends the entry for good.
module lth_uop_cache_order
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic recovery_order_squash_valid,
    input lth_squash_t recovery_order_squash,

    input logic uc_order_refetch_valid,
    input lth_ftq_ptr_t uc_order_refetch_ptr,
    input logic [DECODE_WIDTH-1:0] decode_order_written_d1,
    input lth_ftq_ptr_t [DECODE_WIDTH-1:0] decode_order_ptr_d1,
    input logic [DECODE_WIDTH-1:0] decode_order_end_d1,

    input  logic                        uc_order_fix_valid,
    input  logic         [UC_WIDTH-1:0] uc_order_valid_u2,
    input  logic                        uc_order_written_u2,
    input  lth_ftq_ptr_t                uc_order_ptr_u2,
    output logic         [UC_WIDTH-1:0] order_uq_valid_u2,
    input  lth_ftq_ptr_t                decode_order_ptr0_d1,
    output logic                        order_decode_hold_d1
);

  logic hold_q;
  logic [1:0] fix_wait_q;
  lth_ftq_ptr_t hold_ptr_q;
  logic release_hold;
  logic refetch_live;
  logic behind;

  always_comb begin
    release_hold = recovery_order_squash_valid &&
        (ftq_younger(hold_ptr_q, recovery_order_squash.pos.ptr) ||
         ((recovery_order_squash.pos.ptr == hold_ptr_q) && !recovery_order_squash.delivery_only));
    // The refetched entry may come back through the micro-op cache after all
    if (uc_order_written_u2 && !ftq_younger(hold_ptr_q, uc_order_ptr_u2)) begin
      release_hold = 1'b1;
    end
    for (int k = 0; k < DECODE_WIDTH; k++) begin
      if (decode_order_written_d1[k] && (ftq_younger(
              decode_order_ptr_d1[k], hold_ptr_q
          ) || ((decode_order_ptr_d1[k] == hold_ptr_q) && decode_order_end_d1[k]))) begin
        release_hold = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (refetch_live) begin
      hold_q <= 1'b1;
    end else if (release_hold) begin
      hold_q <= 1'b0;
    end
  end

  // Recovery drops a refetch that this cycle's squash already covers
  assign refetch_live = uc_order_refetch_valid && !(recovery_order_squash_valid && pos_squashed(
      '{ptr: uc_order_refetch_ptr, offset: '0}, recovery_order_squash.pos
  ));

  always_ff @(posedge clk) begin
    if (uc_order_refetch_valid) begin
      hold_ptr_q <= uc_order_refetch_ptr;
    end
  end

  assign behind = hold_q && ftq_younger(uc_order_ptr_u2, hold_ptr_q);
  // A block that the micro-op cache corrected is offered two cycles late,
  // once recovery has squashed and cut its entry and the FTQ holds whichever
  // prediction won that cycle, because the queue forms the block's PCs from
  // the FTQ as it writes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_wait_q <= '0;
    end else begin
      fix_wait_q <= {fix_wait_q[0], uc_order_fix_valid};
    end
  end

  assign order_uq_valid_u2 = (behind || (fix_wait_q != '0)) ? '0 : uc_order_valid_u2;

  // While a block is held, a younger decoded block must not pass it
  assign order_decode_hold_d1 = uc_order_valid_u2[0] && (behind || (fix_wait_q != '0)) &&
      ftq_younger(
      decode_order_ptr0_d1, uc_order_ptr_u2
  );

endmodule

// Records which blocks the micro-op cache wrote into the queue, for the
// redirect latency measurement
module lth_tb_uc_probe
  import lth_pkg::*;
  import lth_tb_pkg::*;
(
    input logic clk,
    input logic [UC_WIDTH-1:0] uc_uq_valid_u2,
    input lth_uq_entry_t [UC_WIDTH-1:0] uc_uq_entry_u2,
    input logic uq_uc_ready_u2,
    input logic recovery_all_squash_valid,
    input lth_squash_t recovery_all_squash
);

  initial begin
    for (int i = 0; i < FTQ_DEPTH; i++) uc_block_written_cycle[i] = 0;
  end

  always @(posedge clk) begin
    if (uq_uc_ready_u2 && uc_uq_valid_u2[0] && !(recovery_all_squash_valid && pos_squashed(
            uc_uq_entry_u2[0].pos, recovery_all_squash.pos
        ))) begin
      uc_block_written_cycle[uc_uq_entry_u2[0].pos.ptr.idx] = tb_cycle;
    end
  end

endmodule

bind lth_uop_cache lth_tb_uc_probe u_tb_uc_probe (
    .clk                      (clk),
    .uc_uq_valid_u2           (uc_uq_valid_u2),
    .uc_uq_entry_u2           (uc_uq_entry_u2),
    .uq_uc_ready_u2           (uq_uc_ready_u2),
    .recovery_all_squash_valid(recovery_uc_squash_valid),
    .recovery_all_squash      (recovery_uc_squash)
);

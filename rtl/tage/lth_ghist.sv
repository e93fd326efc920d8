// Speculative global history with its folded index and tag copies
//
// The direction bits sit in a circular buffer behind a pointer, and each
// tagged table keeps two folds that are updated bit by bit as blocks push
// their outcome at p2. A repair reloads the pointer and folds from a
// checkpoint (or clears everything) and then pushes the cut block's bits,
// which is exact while the buffer still holds the checkpoint's older bits.
// A lookup in the cycle of a repair already indexes with the repaired state,
// which the register only holds a cycle later.
module lth_ghist
  import lth_pkg::*;
  import lth_tage_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic push_valid,
    input lth_hist_push_t push,
    input logic repair_valid,
    input lth_ghist_repair_t repair,

    output lth_ghist_state_t state,
    output lth_ghist_state_t lookup
);

  logic [GHIST_LEN-1:0] buffer_q;
  lth_ghist_state_t state_q;

  logic change;
  logic clear;
  lth_ghist_state_t base;
  lth_hist_push_t bits;
  logic [1:0] bit_valid;
  logic [GHIST_LEN-1:0] buffer_next;
  lth_ghist_state_t state_next;

  // Starting point and bits of this cycle
  assign change = push_valid || repair_valid;
  assign clear = repair_valid && repair.clear;
  assign bits = repair_valid ? repair.push : push;
  assign bit_valid = {bits.count == 2'd2, bits.count != 2'd0};

  always_comb begin
    base = state_q;
    if (repair_valid) begin
      base = repair.state;
    end
    if (clear) begin
      base = '0;
    end
  end

  // Buffer write
  always_comb begin
    buffer_next = clear ? '0 : buffer_q;
    for (int unsigned i = 0; i < 2; i++) begin
      if (bit_valid[i]) begin
        buffer_next[base.ptr+GHIST_PTR_W'(i)] = bits.taken[i];
      end
    end
  end

  // Folds, one push step per bit
  for (genvar k = 0; k < TAGE_TABLES; k++) begin : g_fold
    localparam int unsigned LENGTH = TAGE_HIST_LEN[k];
    localparam int unsigned IDX_OUT = LENGTH % TAGE_FOLD_IDX_W;
    localparam int unsigned TAG_OUT = LENGTH % TAGE_FOLD_TAG_W;

    logic [1:0] leaving;
    logic [TAGE_FOLD_IDX_W-1:0] idx_step;
    logic [TAGE_FOLD_TAG_W-1:0] tag_step;

    // Bit that drops out of the window with each push, read before the push
    for (genvar i = 0; i < 2; i++) begin : g_leaving
      logic [GHIST_PTR_W-1:0] position;
      assign position   = base.ptr - GHIST_PTR_W'(LENGTH) + GHIST_PTR_W'(i);
      assign leaving[i] = !clear && buffer_q[position];
    end

    always_comb begin
      idx_step = base.fold_idx[k];
      tag_step = base.fold_tag[k];
      for (int unsigned i = 0; i < 2; i++) begin
        if (bit_valid[i]) begin
          idx_step = {idx_step[TAGE_FOLD_IDX_W-2:0], idx_step[TAGE_FOLD_IDX_W-1]};
          idx_step[0] = idx_step[0] ^ bits.taken[i];
          idx_step[IDX_OUT] = idx_step[IDX_OUT] ^ leaving[i];
          tag_step = {tag_step[TAGE_FOLD_TAG_W-2:0], tag_step[TAGE_FOLD_TAG_W-1]};
          tag_step[0] = tag_step[0] ^ bits.taken[i];
          tag_step[TAG_OUT] = tag_step[TAG_OUT] ^ leaving[i];
        end
      end
    end

    assign state_next.fold_idx[k] = idx_step;
    assign state_next.fold_tag[k] = tag_step;
  end

  assign state_next.ptr = base.ptr + GHIST_PTR_W'(bits.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= '0;
      state_q  <= '0;
    end else if (change) begin
      buffer_q <= buffer_next;
      state_q  <= state_next;
    end
  end

  assign state  = state_q;

  // The restart lookup after a redirect runs in the cycle its checkpoint
  // arrives, so the repair is passed straight through to the p0 hashes
  assign lookup = repair_valid ? state_next : state_q;

endmodule

// BTB own writes: promotions and invalidations started by lookups
//
// One own write is held at a time and written in one or two beats, each in a
// cycle in which no lookup reads its bank and no update is written. Beat 1
// moves the promoted block into level 1 and clears its level-2 slot (or puts
// the victim there), beat 2 puts a victim that belongs to the other level-2
// row of the set into that row.
module lth_btb_own_write
  import lth_pkg::*;
  import lth_btb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input lth_btb_own_t own_in,
    input logic read_busy,
    input logic read_bank,
    input logic update_write,
    output logic pending,
    output logic beat_write,
    output logic last_beat,
    output logic bank,
    output logic [BTB_L1_ROW_W-1:0] row1,
    output logic [BTB_L1_WAYS-1:0] l1_we,
    output lth_btb_word_t [BTB_L1_WAYS-1:0] l1_wdata,
    output logic [BTB_L2_WAYS-1:0] l2_we,
    output logic [BTB_L2_ROW_W-1:0] l2_row,
    output lth_btb_word_t [BTB_L2_WAYS-1:0] l2_wdata
);

  logic pending_q;
  logic second_q;
  lth_btb_own_t own_q;

  assign pending = pending_q;
  assign bank = own_q.bank;
  assign row1 = own_q.row1;

  // Beat slot
  assign beat_write = pending_q && !(read_busy && (read_bank == own_q.bank)) && !update_write;
  assign last_beat = beat_write && (second_q || !own_q.victim_away);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      second_q  <= 1'b0;
    end else begin
      if (start) begin
        pending_q <= 1'b1;
        second_q  <= 1'b0;
      end else if (last_beat) begin
        pending_q <= 1'b0;
        second_q  <= 1'b0;
      end else if (beat_write) begin
        second_q <= 1'b1;
      end
    end
  end

  // Payload needs no reset, it is only read while pending
  always_ff @(posedge clk) begin
    if (start) begin
      own_q <= own_in;
    end
  end

  // Level 1 writes, beat 1 only
  always_comb begin
    for (int w = 0; w < BTB_L1_WAYS; w++) begin
      l1_we[w] = beat_write && !second_q && own_q.l1_mask[w];
      l1_wdata[w] = (own_q.l1_fill && (own_q.l1_way == BTB_L1_WAY_W'(w))) ? own_q.block_word : '0;
    end
  end

  // Level 2 writes
  always_comb begin
    l2_row = second_q ? own_q.victim_row2 : own_q.row2;
    for (int w = 0; w < BTB_L2_WAYS; w++) begin
      if (second_q) begin
        l2_we[w] = beat_write && (own_q.l2_way == BTB_L2_WAY_W'(w));
        l2_wdata[w] = own_q.victim_word;
      end else begin
        l2_we[w] = beat_write && own_q.l2_mask[w];
        l2_wdata[w] = (own_q.victim_here && (own_q.l2_way == BTB_L2_WAY_W'(w))) ?
            own_q.victim_word : '0;
      end
    end
  end

endmodule

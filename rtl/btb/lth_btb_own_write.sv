// BTB own writes: promotions and invalidations started by lookups
//
// One own write is held at a time, and each of its RAM accesses goes in a
// cycle in which no lookup reads its bank and no update is written. The first
// beat moves the promoted block into level 1 and clears its level-2 slot, or
// puts the victim there when the victim belongs to that row. A victim from the
// other level-2 row of the set is placed by reading that row first and
// writing the victim into its first free way.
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
    input lth_btb_word_t [BTB_L2_WAYS-1:0] l2_rdata,
    input logic [BTB_L2_WAYS-1:0] l2_parity_error,
    output logic pending,
    output logic beat_write,
    output logic last_beat,
    output logic bank,
    output logic [BTB_L1_ROW_W-1:0] row1,
    output logic [BTB_L1_WAYS-1:0] l1_we,
    output lth_btb_word_t [BTB_L1_WAYS-1:0] l1_wdata,
    output logic l2_read,
    output logic [BTB_L2_WAYS-1:0] l2_we,
    output logic [BTB_L2_ROW_W-1:0] l2_row,
    output lth_btb_word_t [BTB_L2_WAYS-1:0] l2_wdata
);

  typedef enum logic [2:0] {
    OWN_IDLE,
    OWN_FIRST,
    OWN_READ,
    OWN_PICK,
    OWN_PLACE
  } own_state_e;

  own_state_e state_q;
  own_state_e state_next;
  lth_btb_own_t own_q;
  logic [BTB_L2_WAY_W-1:0] place_way_q;
  logic [BTB_L2_WAY_W-1:0] free_way;
  logic slot_free;
  logic access;

  assign pending = (state_q != OWN_IDLE);
  assign bank = own_q.bank;
  assign row1 = own_q.row1;

  // RAM slot
  assign slot_free = !(read_busy && (read_bank == own_q.bank)) && !update_write;
  assign access = slot_free && ((state_q == OWN_FIRST) || (state_q == OWN_READ) ||
                                (state_q == OWN_PLACE));
  assign beat_write = access && (state_q != OWN_READ);
  assign l2_read = access && (state_q == OWN_READ);
  assign last_beat = beat_write && ((state_q == OWN_PLACE) || !own_q.victim_away);

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      OWN_FIRST: begin
        if (access) begin
          state_next = own_q.victim_away ? OWN_READ : OWN_IDLE;
        end
      end
      OWN_READ: begin
        if (access) begin
          state_next = OWN_PICK;
        end
      end
      OWN_PICK: state_next = OWN_PLACE;
      OWN_PLACE: begin
        if (access) begin
          state_next = OWN_IDLE;
        end
      end
      default:  state_next = OWN_IDLE;
    endcase
    if (start) begin
      state_next = OWN_FIRST;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OWN_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Payload needs no reset, it is only read while pending
  always_ff @(posedge clk) begin
    if (start) begin
      own_q <= own_in;
    end
  end

  // Victim's way in its own row: first free, else the promoted block's way
  always_comb begin
    free_way = own_q.l2_way;
    for (int w = BTB_L2_WAYS - 1; w >= 0; w--) begin
      if (!l2_rdata[w].valid || l2_parity_error[w]) begin
        free_way = BTB_L2_WAY_W'(w);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == OWN_PICK) begin
      place_way_q <= free_way;
    end
  end

  // Level 1 writes, first beat only
  always_comb begin
    for (int w = 0; w < BTB_L1_WAYS; w++) begin
      l1_we[w] = beat_write && (state_q == OWN_FIRST) && own_q.l1_mask[w];
      l1_wdata[w] = (own_q.l1_fill && (own_q.l1_way == BTB_L1_WAY_W'(w))) ? own_q.block_word : '0;
    end
  end

  // Level 2 writes and the victim row read
  always_comb begin
    l2_row = (state_q == OWN_FIRST) ? own_q.row2 : own_q.victim_row2;
    for (int w = 0; w < BTB_L2_WAYS; w++) begin
      if (state_q == OWN_PLACE) begin
        l2_we[w] = beat_write && (place_way_q == BTB_L2_WAY_W'(w));
        l2_wdata[w] = own_q.victim_word;
      end else begin
        l2_we[w] = beat_write && own_q.l2_mask[w];
        l2_wdata[w] = (own_q.victim_here && (own_q.l2_way == BTB_L2_WAY_W'(w))) ?
            own_q.victim_word : '0;
      end
    end
  end

endmodule

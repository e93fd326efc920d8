// Reference pointers of the FTQ, kept from the transfers at its ports
module lth_ftq_ref
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH = FTQ_DEPTH,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic commit,
    input logic cut_valid,
    input lth_fetch_pos_t cut_pos,
    input logic cut_pred_valid,
    input logic [BLOCK_OFFSET_W-1:0] cut_pred_end,
    input logic rewind_valid,
    input lth_fetch_pos_t rewind_pos,
    input logic alloc,
    input logic fetch_fire,
    input logic update_valid,

    output logic [IDX_W:0] head,
    output logic [IDX_W:0] head_before,
    output logic [IDX_W:0] tail,
    output logic [IDX_W:0] update_ptr,
    output logic [IDX_W:0] frontier_ptr,
    output logic [BLOCK_OFFSET_W-1:0] frontier_offset,
    output logic cut_held,
    output logic cut_extend,
    output logic [IDX_W:0] cut_ptr,
    output logic [IDX_W:0] rewind_ptr,
    output logic [IDX_W:0] tail_after_cut,
    output logic [IDX_W:0] fetch_ptr,
    output logic [BLOCK_OFFSET_W-1:0] fetch_offset
);

  typedef logic [IDX_W:0] ptr_t;

  ptr_t head_q;
  ptr_t head_before_q;
  ptr_t tail_q;
  ptr_t update_q;
  ptr_t frontier_ptr_q;
  logic [BLOCK_OFFSET_W-1:0] frontier_offset_q;

  ptr_t cut_age;
  ptr_t frontier_age;
  ptr_t rewind_age;
  ptr_t tail_age;
  ptr_t tail_after_cut_age;
  logic frontier_past_cut;
  logic frontier_at_or_past_cut;

  assign head = head_q;
  assign head_before = head_before_q;
  assign tail = tail_q;
  assign update_ptr = update_q;
  assign frontier_ptr = frontier_ptr_q;
  assign frontier_offset = frontier_offset_q;

  assign cut_ptr = {cut_pos.ptr.wrap, cut_pos.ptr.idx[IDX_W-1:0]};
  assign rewind_ptr = {rewind_pos.ptr.wrap, rewind_pos.ptr.idx[IDX_W-1:0]};

  // Ages from the head of the cycle before. A cut may still name the entry
  // committed then, because recovery registers the redirect that came with
  // that commit.
  assign cut_age = cut_ptr - head_before_q;
  assign frontier_age = frontier_ptr_q - head_before_q;
  assign rewind_age = rewind_ptr - head_before_q;
  assign tail_age = tail_q - head_before_q;
  assign tail_after_cut_age = tail_after_cut - head_before_q;

  // A cut keeps the bytes below its offset
  assign cut_held = cut_valid && (cut_age < tail_age);
  assign cut_extend = cut_pred_valid && (cut_pred_end > cut_pos.offset);

  always_comb begin
    tail_after_cut = tail_q;
    if (cut_held) begin
      tail_after_cut = (cut_pos.offset == '0) ? cut_ptr : cut_ptr + 1'b1;
    end
  end

  // Where the next block handed to fetch must start. Below the frontier
  // every held byte has been handed over. A cut that extends its entry sends
  // it back to the cut offset, any other cut leaves nothing to fetch at or
  // after the cut, and a rewind restarts from the micro-op it names.
  assign frontier_past_cut = (frontier_age > cut_age) ||
      ((frontier_age == cut_age) && (frontier_offset_q > cut_pos.offset));
  assign frontier_at_or_past_cut = frontier_past_cut ||
      ((frontier_age == cut_age) && (frontier_offset_q == cut_pos.offset));

  always_comb begin
    fetch_ptr = frontier_ptr_q;
    fetch_offset = frontier_offset_q;
    if (cut_held) begin
      if (cut_extend) begin
        if (frontier_past_cut) begin
          fetch_ptr = cut_ptr;
          fetch_offset = cut_pos.offset;
        end
      end else if (frontier_at_or_past_cut) begin
        fetch_ptr = tail_after_cut;
        fetch_offset = '0;
      end
    end
    if (rewind_valid) begin
      if (rewind_age >= tail_after_cut_age) begin
        fetch_ptr = tail_after_cut;
        fetch_offset = '0;
      end else begin
        fetch_ptr = rewind_ptr;
        fetch_offset = rewind_pos.offset;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      head_before_q <= '0;
      tail_q <= '0;
      update_q <= '0;
      frontier_ptr_q <= '0;
      frontier_offset_q <= '0;
    end else begin
      head_before_q <= head_q;
      if (commit) begin
        head_q <= head_q + 1'b1;
      end
      tail_q <= alloc ? tail_after_cut + 1'b1 : tail_after_cut;
      if (update_valid) begin
        update_q <= update_q + 1'b1;
      end
      if (fetch_fire) begin
        frontier_ptr_q <= fetch_ptr + 1'b1;
        frontier_offset_q <= '0;
      end else begin
        frontier_ptr_q <= fetch_ptr;
        frontier_offset_q <= fetch_offset;
      end
    end
  end

endmodule

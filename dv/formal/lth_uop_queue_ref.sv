// Write side of the micro-op queue as its contract sees it
module lth_uop_queue_ref
  import lth_pkg::*;
#(
    localparam int unsigned LANES = UQ_WRITE_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic squash_valid,
    input lth_fetch_pos_t squash_pos,
    input logic [DECODE_WIDTH-1:0] decode_valid,
    input lth_uq_entry_t [DECODE_WIDTH-1:0] decode_entry,
    input logic decode_ready,
    input logic [UC_WIDTH-1:0] uc_valid,
    input lth_uq_entry_t [UC_WIDTH-1:0] uc_entry,
    input logic uc_ready,

    output logic decode_write,
    output logic uc_write,
    output logic [LANES-1:0] write_valid,
    output logic [LANES-1:0] write_kept,
    output lth_uq_entry_t [LANES-1:0] write_entry,
    output logic group_in_order,
    output logic bound_valid,
    output logic bound_inclusive,
    output lth_fetch_pos_t bound_pos,
    output logic first_after_bound
);

  logic bound_valid_q;
  logic bound_inclusive_q;
  lth_fetch_pos_t bound_pos_q;
  lth_fetch_pos_t squashed_pos;
  logic squashed_inclusive;
  lth_fetch_pos_t write_last;
  logic after_bound;
  logic before_bound;

  function automatic logic pos_after(lth_fetch_pos_t a, lth_fetch_pos_t b);
    return ftq_younger(a.ptr, b.ptr) || ((a.ptr == b.ptr) && (a.offset > b.offset));
  endfunction

  // Accepted group
  assign decode_write = decode_ready && decode_valid[0];
  assign uc_write = uc_ready && uc_valid[0];

  always_comb begin
    write_valid = '0;
    write_entry = '0;
    if (uc_write) begin
      write_valid = uc_valid;
      write_entry = uc_entry;
    end else if (decode_write) begin
      write_valid[DECODE_WIDTH-1:0] = decode_valid;
      write_entry[DECODE_WIDTH-1:0] = decode_entry;
    end
  end

  // A lane at or after the squash point is dropped in the squash cycle
  always_comb begin
    write_last = write_entry[0].pos;
    group_in_order = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      lth_fetch_pos_t previous;
      previous = write_entry[(lane+LANES-1)%LANES].pos;
      write_kept[lane] = write_valid[lane] &&
          !(squash_valid && pos_squashed(write_entry[lane].pos, squash_pos));
      if (write_kept[lane]) begin
        write_last = write_entry[lane].pos;
      end
      if ((lane > 0) && write_valid[lane] && !pos_after(write_entry[lane].pos, previous)) begin
        group_in_order = 1'b0;
      end
    end
  end

  // Write bound: the newest micro-op written, or the squash point once a
  // squash has removed it. Every micro-op in flight behind a squashed one is
  // dropped with it, so the next one written is at or after the squash point.
  assign bound_valid = bound_valid_q;
  assign bound_inclusive = bound_inclusive_q;
  assign bound_pos = bound_pos_q;
  assign after_bound = pos_after(write_entry[0].pos, bound_pos_q);
  assign before_bound = pos_after(bound_pos_q, write_entry[0].pos);
  assign first_after_bound = !bound_valid_q || (bound_inclusive_q ? !before_bound : after_bound);

  always_comb begin
    squashed_pos = bound_pos_q;
    squashed_inclusive = bound_inclusive_q;
    if (squash_valid && bound_valid_q && pos_squashed(bound_pos_q, squash_pos)) begin
      squashed_pos = squash_pos;
      squashed_inclusive = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q <= 1'b0;
      bound_inclusive_q <= 1'b0;
      bound_pos_q <= '0;
    end else if (write_kept != '0) begin
      bound_valid_q <= 1'b1;
      bound_inclusive_q <= 1'b0;
      bound_pos_q <= write_last;
    end else begin
      bound_inclusive_q <= squashed_inclusive;
      bound_pos_q <= squashed_pos;
    end
  end

endmodule

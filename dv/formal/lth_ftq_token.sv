// Life of one watched FTQ entry: allocated, committed, read out for its update
module lth_ftq_token
  import lth_pkg::*;
#(
    parameter  int unsigned DEPTH  = FTQ_DEPTH,
    parameter  int unsigned WAIT_W = 4,
    localparam int unsigned IDX_W  = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    input logic [IDX_W:0] head,
    input logic alloc_hit,
    input logic [IDX_W:0] alloc_ptr,
    input logic cut_held,
    input logic [IDX_W:0] tail_after_cut,
    input logic commit,
    input logic squash_cycle,
    input logic fetch_step,
    input logic update_hit,
    input logic update_stall,

    output logic idle,
    output logic held,
    output logic committed,
    output logic removed,
    output logic [IDX_W:0] ptr,
    output logic [WAIT_W-1:0] fetch_wait,
    output logic [WAIT_W-1:0] update_wait
);

  typedef enum logic [1:0] {
    TOKEN_IDLE,
    TOKEN_HELD,
    TOKEN_COMMITTED,
    TOKEN_GONE
  } token_state_e;

  token_state_e state_q;
  logic [IDX_W:0] ptr_q;
  logic [WAIT_W-1:0] fetch_wait_q;
  logic [WAIT_W-1:0] update_wait_q;

  assign idle = (state_q == TOKEN_IDLE);
  assign held = (state_q == TOKEN_HELD);
  assign committed = (state_q == TOKEN_COMMITTED);
  assign ptr = ptr_q;
  assign fetch_wait = fetch_wait_q;
  assign update_wait = update_wait_q;

  // A cut at or before the entry removes it. Ages are taken from the head.
  assign removed = held && cut_held && ((ptr_q - head) >= (tail_after_cut - head));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TOKEN_IDLE;
      ptr_q <= '0;
      fetch_wait_q <= '0;
      update_wait_q <= '0;
    end else if (restart) begin
      state_q <= TOKEN_IDLE;
      fetch_wait_q <= '0;
      update_wait_q <= '0;
    end else begin
      case (state_q)
        TOKEN_IDLE: begin
          if (alloc_hit) begin
            state_q <= TOKEN_HELD;
            ptr_q <= alloc_ptr;
            fetch_wait_q <= '0;
            update_wait_q <= '0;
          end
        end
        TOKEN_HELD: begin
          if (removed) begin
            state_q <= TOKEN_GONE;
          end else if (commit && (ptr_q == head)) begin
            state_q <= TOKEN_COMMITTED;
          end
          if (squash_cycle) begin
            fetch_wait_q <= '0;
          end else if (fetch_step && (fetch_wait_q != '1)) begin
            fetch_wait_q <= fetch_wait_q + 1'b1;
          end
        end
        TOKEN_COMMITTED: begin
          if (update_hit) begin
            state_q <= TOKEN_GONE;
          end else if (!update_stall && (update_wait_q != '1)) begin
            update_wait_q <= update_wait_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule

// Life of one watched micro-op in the micro-op queue
module lth_uop_queue_token
  import lth_pkg::*;
#(
    parameter  int unsigned DRAIN_W = 4,
    localparam int unsigned LANES   = UQ_WRITE_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    input logic [LANES-1:0] write_hit,
    input lth_fetch_pos_t [LANES-1:0] write_pos,
    input logic squash_valid,
    input lth_fetch_pos_t squash_pos,
    input logic [RENAME_WIDTH-1:0] out_hit,
    input logic rename_ready,

    output logic idle,
    output logic live,
    output lth_fetch_pos_t pos,
    output logic [RENAME_WIDTH-1:0] take,
    output logic [DRAIN_W-1:0] drain
);

  typedef enum logic [1:0] {
    TOKEN_IDLE,
    TOKEN_LIVE,
    TOKEN_GONE
  } token_state_e;

  token_state_e state_q;
  lth_fetch_pos_t pos_q;
  logic [DRAIN_W-1:0] drain_q;
  logic squashed;
  lth_fetch_pos_t hit_pos;

  assign idle = (state_q == TOKEN_IDLE);
  assign live = (state_q == TOKEN_LIVE);
  assign pos = pos_q;
  assign drain = drain_q;

  // A take on a squashed position in the squash cycle does not count
  assign squashed = live && squash_valid && pos_squashed(pos_q, squash_pos);
  assign take = (rename_ready && !squashed) ? out_hit : '0;

  always_comb begin
    hit_pos = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_hit[lane]) begin
        hit_pos = write_pos[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= TOKEN_IDLE;
      pos_q     <= '0;
      drain_q   <= '0;
    end else if (restart) begin
      state_q   <= TOKEN_IDLE;
      drain_q   <= '0;
    end else begin
      case (state_q)
        TOKEN_IDLE: begin
          if (write_hit != '0) begin
            state_q <= TOKEN_LIVE;
            pos_q   <= hit_pos;
            drain_q <= '0;
          end
        end
        TOKEN_LIVE: begin
          if ((take != '0) || squashed) begin
            state_q <= TOKEN_GONE;
          end else if (rename_ready && (drain_q != '1)) begin
            drain_q <= drain_q + 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule

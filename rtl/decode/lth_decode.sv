// Decoder: four instructions a cycle from predecode to the micro-op queue
//
// Each lane decodes one instruction in d1, and the four micro-ops are written
// into one output register that the queue takes as a group. The register can
// load whenever it is empty or being taken, so a full-rate stream passes with
// one cycle of latency. A squash drops every held or incoming lane at or after
// the squash point, and because lanes are in program order the survivors stay
// packed from lane 0.
module lth_decode
  import lth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Squash point
    input logic recovery_decode_squash_valid,
    // A delivery-only squash is handled like any other here
    // verilator lint_off UNUSEDSIGNAL
    input lth_squash_t recovery_decode_squash,
    // verilator lint_on UNUSEDSIGNAL

    // Instructions from predecode
    input logic [DECODE_WIDTH-1:0] predecode_decode_valid_f4,
    input lth_fetch_inst_t [DECODE_WIDTH-1:0] predecode_decode_inst_f4,
    output logic decode_predecode_ready_f4,

    // Micro-ops to the queue
    output logic [DECODE_WIDTH-1:0] decode_uq_valid_d1,
    output lth_uq_entry_t [DECODE_WIDTH-1:0] decode_uq_entry_d1,
    input logic uq_decode_ready_d1
);

  logic accept_enable_q;
  lth_uq_entry_t [DECODE_WIDTH-1:0] lane_entry_d1;
  logic [DECODE_WIDTH-1:0] incoming_squashed_d1;
  logic [DECODE_WIDTH-1:0] held_squashed_d1;
  logic [DECODE_WIDTH-1:0] incoming_keep_d1;
  logic [DECODE_WIDTH-1:0] held_keep_d1;
  logic output_load_d1;
  logic output_valid_enable_d1;
  logic [DECODE_WIDTH-1:0] output_valid_next_d1;
  logic [DECODE_WIDTH-1:0] output_entry_enable_d1;

  // Lane decoders
  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane
    lth_decode_lane u_lane (
        .lane_inst_d1 (predecode_decode_inst_f4[lane]),
        .lane_entry_d1(lane_entry_d1[lane])
    );
  end

  // Squash hits per lane
  always_comb begin
    for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
      incoming_squashed_d1[lane] = recovery_decode_squash_valid &&
          pos_squashed(predecode_decode_inst_f4[lane].pos, recovery_decode_squash.pos);
      held_squashed_d1[lane] = recovery_decode_squash_valid &&
          pos_squashed(decode_uq_entry_d1[lane].pos, recovery_decode_squash.pos);
    end
  end

  // Survivors: a lane stays only when every older lane stays
  assign incoming_keep_d1[0] = predecode_decode_valid_f4[0] && !incoming_squashed_d1[0];
  assign held_keep_d1[0] = decode_uq_valid_d1[0] && !held_squashed_d1[0];

  for (genvar lane = 1; lane < DECODE_WIDTH; lane++) begin : g_keep
    assign incoming_keep_d1[lane] = incoming_keep_d1[lane-1] && predecode_decode_valid_f4[lane] &&
        !incoming_squashed_d1[lane];
    assign held_keep_d1[lane] = held_keep_d1[lane-1] && decode_uq_valid_d1[lane] &&
        !held_squashed_d1[lane];
  end

  // Ready is held low through reset and for one cycle after it, so the
  // asynchronous reset never reaches the handshake combinationally.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable_q <= 1'b0;
    end else begin
      accept_enable_q <= 1'b1;
    end
  end

  // Output register handshake
  assign decode_predecode_ready_f4 = accept_enable_q &&
      (!decode_uq_valid_d1[0] || uq_decode_ready_d1);
  assign output_load_d1 = decode_predecode_ready_f4;
  assign output_valid_enable_d1 = output_load_d1 || recovery_decode_squash_valid;
  assign output_valid_next_d1 = output_load_d1 ? incoming_keep_d1 : held_keep_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_uq_valid_d1 <= '0;
    end else if (output_valid_enable_d1) begin
      decode_uq_valid_d1 <= output_valid_next_d1;
    end
  end

  // Micro-op data, loaded only where a lane arrives
  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_entry
    assign output_entry_enable_d1[lane] = output_load_d1 && predecode_decode_valid_f4[lane];

    always_ff @(posedge clk) begin
      if (output_entry_enable_d1[lane]) begin
        decode_uq_entry_d1[lane] <= lane_entry_d1[lane];
      end
    end
  end

endmodule

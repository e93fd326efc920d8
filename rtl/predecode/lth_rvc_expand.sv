// RV64C expander: one compressed halfword to its 32-bit instruction. Each
// quadrant and funct3 builds the base encoding field by field. Reserved
// encodings raise illegal and leave the word don't-care; HINTs expand like
// the instruction they alias. A halfword with bits 1:0 = 11 is not compressed
// and is reported illegal.
module lth_rvc_expand
  import lth_pkg::*;
(
    input  logic [HALF_W-1:0] rvc_expand_half,
    output logic [INST_W-1:0] rvc_expand_inst,
    output logic              rvc_expand_illegal
);

  localparam logic [6:0] OPCODE_LOAD = 7'b0000011;
  localparam logic [6:0] OPCODE_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPCODE_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPCODE_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPCODE_STORE = 7'b0100011;
  localparam logic [6:0] OPCODE_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPCODE_OP = 7'b0110011;
  localparam logic [6:0] OPCODE_LUI = 7'b0110111;
  localparam logic [6:0] OPCODE_OP_32 = 7'b0111011;
  localparam logic [6:0] OPCODE_BRANCH = 7'b1100011;
  localparam logic [6:0] OPCODE_JALR = 7'b1100111;
  localparam logic [6:0] OPCODE_JAL = 7'b1101111;
  localparam logic [INST_W-1:0] INST_EBREAK = 32'h0010_0073;

  localparam logic [REG_ADDR_W-1:0] REG_ZERO = 5'd0;
  localparam logic [REG_ADDR_W-1:0] REG_RA = 5'd1;
  localparam logic [REG_ADDR_W-1:0] REG_SP = 5'd2;

  logic [15:0] c;
  logic [REG_ADDR_W-1:0] rd_full;
  logic [REG_ADDR_W-1:0] rs2_full;
  logic [REG_ADDR_W-1:0] rd_short;
  logic [REG_ADDR_W-1:0] rs1_short;

  // Immediates, already scaled
  logic [11:0] imm_six;
  logic [9:0] imm_addi4spn;
  logic [9:0] imm_addi16sp;
  logic [7:0] imm_word;
  logic [7:0] imm_double;
  logic [7:0] imm_lwsp;
  logic [8:0] imm_ldsp;
  logic [7:0] imm_swsp;
  logic [8:0] imm_sdsp;
  logic [20:1] imm_jump;
  logic [12:1] imm_branch;

  assign c = rvc_expand_half;
  assign rd_full = c[11:7];
  assign rs2_full = c[6:2];
  assign rd_short = {2'b01, c[4:2]};
  assign rs1_short = {2'b01, c[9:7]};

  assign imm_six = {{6{c[12]}}, c[12], c[6:2]};
  assign imm_addi4spn = {c[10:7], c[12:11], c[5], c[6], 2'b00};
  assign imm_addi16sp = {c[12], c[4:3], c[5], c[2], c[6], 4'b0000};
  assign imm_word = {1'b0, c[5], c[12:10], c[6], 2'b00};
  assign imm_double = {c[6:5], c[12:10], 3'b000};
  assign imm_lwsp = {c[3:2], c[12], c[6:4], 2'b00};
  assign imm_ldsp = {c[4:2], c[12], c[6:5], 3'b000};
  assign imm_swsp = {c[8:7], c[12:9], 2'b00};
  assign imm_sdsp = {c[9:7], c[12:10], 3'b000};
  assign imm_jump = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3]};
  assign imm_branch = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3]};

  always_comb begin
    rvc_expand_inst = '0;
    rvc_expand_illegal = 1'b0;

    unique case ({
      c[15:13], c[1:0]
    })
      // Quadrant 0
      5'b000_00: begin
        rvc_expand_inst = {2'b00, imm_addi4spn, REG_SP, 3'b000, rd_short, OPCODE_OP_IMM};
        rvc_expand_illegal = (imm_addi4spn == '0);
      end
      5'b001_00: begin
        rvc_expand_inst = {4'b0000, imm_double, rs1_short, 3'b011, rd_short, OPCODE_LOAD_FP};
      end
      5'b010_00: begin
        rvc_expand_inst = {4'b0000, imm_word, rs1_short, 3'b010, rd_short, OPCODE_LOAD};
      end
      5'b011_00: begin
        rvc_expand_inst = {4'b0000, imm_double, rs1_short, 3'b011, rd_short, OPCODE_LOAD};
      end
      5'b100_00: begin
        rvc_expand_illegal = 1'b1;
      end
      5'b101_00: begin
        rvc_expand_inst = {
          4'b0000, imm_double[7:5], rd_short, rs1_short, 3'b011, imm_double[4:0], OPCODE_STORE_FP
        };
      end
      5'b110_00: begin
        rvc_expand_inst = {
          4'b0000, imm_word[7:5], rd_short, rs1_short, 3'b010, imm_word[4:0], OPCODE_STORE
        };
      end
      5'b111_00: begin
        rvc_expand_inst = {
          4'b0000, imm_double[7:5], rd_short, rs1_short, 3'b011, imm_double[4:0], OPCODE_STORE
        };
      end

      // Quadrant 1
      5'b000_01: begin
        rvc_expand_inst = {imm_six, rd_full, 3'b000, rd_full, OPCODE_OP_IMM};
      end
      5'b001_01: begin
        rvc_expand_inst = {imm_six, rd_full, 3'b000, rd_full, OPCODE_OP_IMM_32};
        rvc_expand_illegal = (rd_full == REG_ZERO);
      end
      5'b010_01: begin
        rvc_expand_inst = {imm_six, REG_ZERO, 3'b000, rd_full, OPCODE_OP_IMM};
      end
      5'b011_01: begin
        if (rd_full == REG_SP) begin
          rvc_expand_inst = {
            {2{imm_addi16sp[9]}}, imm_addi16sp, REG_SP, 3'b000, REG_SP, OPCODE_OP_IMM
          };
        end else begin
          rvc_expand_inst = {{14{c[12]}}, c[12], c[6:2], rd_full, OPCODE_LUI};
        end
        rvc_expand_illegal = ({c[12], c[6:2]} == '0);
      end
      5'b100_01: begin
        unique case (c[11:10])
          2'b00: begin
            rvc_expand_inst = {
              6'b000000, c[12], c[6:2], rs1_short, 3'b101, rs1_short, OPCODE_OP_IMM
            };
          end
          2'b01: begin
            rvc_expand_inst = {
              6'b010000, c[12], c[6:2], rs1_short, 3'b101, rs1_short, OPCODE_OP_IMM
            };
          end
          2'b10: begin
            rvc_expand_inst = {imm_six, rs1_short, 3'b111, rs1_short, OPCODE_OP_IMM};
          end
          default: begin
            unique case ({
              c[12], c[6:5]
            })
              3'b000: begin
                rvc_expand_inst = {7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPCODE_OP};
              end
              3'b001: begin
                rvc_expand_inst = {7'b0000000, rd_short, rs1_short, 3'b100, rs1_short, OPCODE_OP};
              end
              3'b010: begin
                rvc_expand_inst = {7'b0000000, rd_short, rs1_short, 3'b110, rs1_short, OPCODE_OP};
              end
              3'b011: begin
                rvc_expand_inst = {7'b0000000, rd_short, rs1_short, 3'b111, rs1_short, OPCODE_OP};
              end
              3'b100: begin
                rvc_expand_inst = {
                  7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPCODE_OP_32
                };
              end
              3'b101: begin
                rvc_expand_inst = {
                  7'b0000000, rd_short, rs1_short, 3'b000, rs1_short, OPCODE_OP_32
                };
              end
              default: begin
                rvc_expand_illegal = 1'b1;
              end
            endcase
          end
        endcase
      end
      5'b101_01: begin
        rvc_expand_inst = {
          imm_jump[20], imm_jump[10:1], imm_jump[11], imm_jump[19:12], REG_ZERO, OPCODE_JAL
        };
      end
      5'b110_01, 5'b111_01: begin
        rvc_expand_inst = {
          imm_branch[12],
          imm_branch[10:5],
          REG_ZERO,
          rs1_short,
          2'b00,
          c[13],
          imm_branch[4:1],
          imm_branch[11],
          OPCODE_BRANCH
        };
      end

      // Quadrant 2
      5'b000_10: begin
        rvc_expand_inst = {6'b000000, c[12], c[6:2], rd_full, 3'b001, rd_full, OPCODE_OP_IMM};
      end
      5'b001_10: begin
        rvc_expand_inst = {3'b000, imm_ldsp, REG_SP, 3'b011, rd_full, OPCODE_LOAD_FP};
      end
      5'b010_10: begin
        rvc_expand_inst = {4'b0000, imm_lwsp, REG_SP, 3'b010, rd_full, OPCODE_LOAD};
        rvc_expand_illegal = (rd_full == REG_ZERO);
      end
      5'b011_10: begin
        rvc_expand_inst = {3'b000, imm_ldsp, REG_SP, 3'b011, rd_full, OPCODE_LOAD};
        rvc_expand_illegal = (rd_full == REG_ZERO);
      end
      5'b100_10: begin
        if (!c[12]) begin
          if (rs2_full == REG_ZERO) begin
            rvc_expand_inst = {12'h000, rd_full, 3'b000, REG_ZERO, OPCODE_JALR};
            rvc_expand_illegal = (rd_full == REG_ZERO);
          end else begin
            rvc_expand_inst = {7'b0000000, rs2_full, REG_ZERO, 3'b000, rd_full, OPCODE_OP};
          end
        end else begin
          if ((rs2_full == REG_ZERO) && (rd_full == REG_ZERO)) begin
            rvc_expand_inst = INST_EBREAK;
          end else if (rs2_full == REG_ZERO) begin
            rvc_expand_inst = {12'h000, rd_full, 3'b000, REG_RA, OPCODE_JALR};
          end else begin
            rvc_expand_inst = {7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OPCODE_OP};
          end
        end
      end
      5'b101_10: begin
        rvc_expand_inst = {
          3'b000, imm_sdsp[8:5], rs2_full, REG_SP, 3'b011, imm_sdsp[4:0], OPCODE_STORE_FP
        };
      end
      5'b110_10: begin
        rvc_expand_inst = {
          4'b0000, imm_swsp[7:5], rs2_full, REG_SP, 3'b010, imm_swsp[4:0], OPCODE_STORE
        };
      end
      5'b111_10: begin
        rvc_expand_inst = {
          3'b000, imm_sdsp[8:5], rs2_full, REG_SP, 3'b011, imm_sdsp[4:0], OPCODE_STORE
        };
      end

      // Quadrant 3 holds 32-bit instructions
      default: begin
        rvc_expand_illegal = 1'b1;
      end
    endcase
  end

endmodule

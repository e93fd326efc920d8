// Integer, system and atomic opcodes of one decode lane
module lth_decode_int
  import lth_pkg::*;
  import lth_decode_pkg::*;
(
    input  logic              [INST_W-1:0] int_inst_d1,
    output lth_decode_class_t              int_class_d1
);

  // Function-7 groups
  localparam logic [6:0] F7_BASE = 7'b0000000;
  localparam logic [6:0] F7_ALT = 7'b0100000;
  localparam logic [6:0] F7_MULDIV = 7'b0000001;
  localparam logic [6:0] F7_SFENCE_VMA = 7'b0001001;

  // Whole SYSTEM words with no operands
  localparam logic [INST_W-1:0] INST_ECALL = 32'h0000_0073;
  localparam logic [INST_W-1:0] INST_EBREAK = 32'h0010_0073;
  localparam logic [INST_W-1:0] INST_SRET = 32'h1020_0073;
  localparam logic [INST_W-1:0] INST_MRET = 32'h3020_0073;
  localparam logic [INST_W-1:0] INST_WFI = 32'h1050_0073;

  // AMO function-5 codes
  localparam logic [4:0] AMO_ADD = 5'b00000;
  localparam logic [4:0] AMO_SWAP = 5'b00001;
  localparam logic [4:0] AMO_LR = 5'b00010;
  localparam logic [4:0] AMO_SC = 5'b00011;
  localparam logic [4:0] AMO_XOR = 5'b00100;
  localparam logic [4:0] AMO_OR = 5'b01000;
  localparam logic [4:0] AMO_AND = 5'b01100;
  localparam logic [4:0] AMO_MIN = 5'b10000;
  localparam logic [4:0] AMO_MAX = 5'b10100;
  localparam logic [4:0] AMO_MINU = 5'b11000;
  localparam logic [4:0] AMO_MAXU = 5'b11100;

  logic [INST_W-1:0] inst;
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [REG_ADDR_W-1:0] rd_field;
  logic [REG_ADDR_W-1:0] rs2_field;
  logic amo_width_ok;
  logic amo_double;
  lth_op_e op;
  lth_decode_form_e form;

  assign inst = int_inst_d1;
  assign opcode = inst[6:0];
  assign funct3 = inst[14:12];
  assign funct7 = inst[31:25];
  assign funct5 = inst[31:27];
  assign rd_field = inst[11:7];
  assign rs2_field = inst[24:20];
  assign amo_width_ok = (funct3 == 3'b010) || (funct3 == 3'b011);
  assign amo_double = funct3[0];

  always_comb begin
    op   = OP_NONE;
    form = FORM_NONE;

    unique case (opcode)
      OPC_LUI: begin
        op   = OP_LUI;
        form = FORM_U;
      end

      OPC_AUIPC: begin
        op   = OP_AUIPC;
        form = FORM_U;
      end

      OPC_JAL: begin
        op   = OP_JAL;
        form = FORM_J;
      end

      OPC_JALR: begin
        if (funct3 == 3'b000) begin
          op   = OP_JALR;
          form = FORM_I;
        end
      end

      OPC_BRANCH: begin
        form = FORM_B;
        unique case (funct3)
          3'b000:  op = OP_BEQ;
          3'b001:  op = OP_BNE;
          3'b100:  op = OP_BLT;
          3'b101:  op = OP_BGE;
          3'b110:  op = OP_BLTU;
          3'b111:  op = OP_BGEU;
          default: op = OP_NONE;
        endcase
      end

      OPC_LOAD: begin
        form = FORM_I;
        unique case (funct3)
          3'b000:  op = OP_LB;
          3'b001:  op = OP_LH;
          3'b010:  op = OP_LW;
          3'b011:  op = OP_LD;
          3'b100:  op = OP_LBU;
          3'b101:  op = OP_LHU;
          3'b110:  op = OP_LWU;
          default: op = OP_NONE;
        endcase
      end

      OPC_STORE: begin
        form = FORM_S;
        unique case (funct3)
          3'b000:  op = OP_SB;
          3'b001:  op = OP_SH;
          3'b010:  op = OP_SW;
          3'b011:  op = OP_SD;
          default: op = OP_NONE;
        endcase
      end

      OPC_OP_IMM: begin
        form = FORM_I;
        unique case (funct3)
          3'b000:  op = OP_ADDI;
          3'b010:  op = OP_SLTI;
          3'b011:  op = OP_SLTIU;
          3'b100:  op = OP_XORI;
          3'b110:  op = OP_ORI;
          3'b111:  op = OP_ANDI;
          3'b001: begin
            form = FORM_SHIFT64;
            op   = (funct7[6:1] == F7_BASE[6:1]) ? OP_SLLI : OP_NONE;
          end
          3'b101: begin
            form = FORM_SHIFT64;
            if (funct7[6:1] == F7_BASE[6:1]) begin
              op = OP_SRLI;
            end else if (funct7[6:1] == F7_ALT[6:1]) begin
              op = OP_SRAI;
            end
          end
          default: op = OP_NONE;
        endcase
      end

      OPC_OP_IMM_32: begin
        form = FORM_SHIFT32;
        unique case (funct3)
          3'b000: begin
            form = FORM_I;
            op   = OP_ADDIW;
          end
          3'b001:  op = (funct7 == F7_BASE) ? OP_SLLIW : OP_NONE;
          3'b101: begin
            if (funct7 == F7_BASE) begin
              op = OP_SRLIW;
            end else if (funct7 == F7_ALT) begin
              op = OP_SRAIW;
            end
          end
          default: op = OP_NONE;
        endcase
      end

      OPC_OP: begin
        form = FORM_R;
        unique case (funct7)
          F7_BASE: begin
            unique case (funct3)
              3'b000: op = OP_ADD;
              3'b001: op = OP_SLL;
              3'b010: op = OP_SLT;
              3'b011: op = OP_SLTU;
              3'b100: op = OP_XOR;
              3'b101: op = OP_SRL;
              3'b110: op = OP_OR;
              3'b111: op = OP_AND;
            endcase
          end
          F7_ALT: begin
            unique case (funct3)
              3'b000:  op = OP_SUB;
              3'b101:  op = OP_SRA;
              default: op = OP_NONE;
            endcase
          end
          F7_MULDIV: begin
            unique case (funct3)
              3'b000: op = OP_MUL;
              3'b001: op = OP_MULH;
              3'b010: op = OP_MULHSU;
              3'b011: op = OP_MULHU;
              3'b100: op = OP_DIV;
              3'b101: op = OP_DIVU;
              3'b110: op = OP_REM;
              3'b111: op = OP_REMU;
            endcase
          end
          default: op = OP_NONE;
        endcase
      end

      OPC_OP_32: begin
        form = FORM_R;
        unique case (funct7)
          F7_BASE: begin
            unique case (funct3)
              3'b000:  op = OP_ADDW;
              3'b001:  op = OP_SLLW;
              3'b101:  op = OP_SRLW;
              default: op = OP_NONE;
            endcase
          end
          F7_ALT: begin
            unique case (funct3)
              3'b000:  op = OP_SUBW;
              3'b101:  op = OP_SRAW;
              default: op = OP_NONE;
            endcase
          end
          F7_MULDIV: begin
            unique case (funct3)
              3'b000:  op = OP_MULW;
              3'b100:  op = OP_DIVW;
              3'b101:  op = OP_DIVUW;
              3'b110:  op = OP_REMW;
              3'b111:  op = OP_REMUW;
              default: op = OP_NONE;
            endcase
          end
          default: op = OP_NONE;
        endcase
      end

      OPC_MISC_MEM: begin
        form = FORM_FENCE;
        unique case (funct3)
          3'b000:  op = OP_FENCE;
          3'b001:  op = OP_FENCE_I;
          default: op = OP_NONE;
        endcase
      end

      OPC_SYSTEM: begin
        unique case (funct3)
          3'b000: begin
            form = FORM_NONE;
            unique case (inst)
              INST_ECALL: op = OP_ECALL;
              INST_EBREAK: op = OP_EBREAK;
              INST_SRET: op = OP_SRET;
              INST_MRET: op = OP_MRET;
              INST_WFI: op = OP_WFI;
              default: begin
                if ((funct7 == F7_SFENCE_VMA) && (rd_field == '0)) begin
                  op   = OP_SFENCE_VMA;
                  form = FORM_SFENCE;
                end
              end
            endcase
          end
          3'b001: begin
            op   = OP_CSRRW;
            form = FORM_CSR;
          end
          3'b010: begin
            op   = OP_CSRRS;
            form = FORM_CSR;
          end
          3'b011: begin
            op   = OP_CSRRC;
            form = FORM_CSR;
          end
          3'b101: begin
            op   = OP_CSRRWI;
            form = FORM_CSR_IMM;
          end
          3'b110: begin
            op   = OP_CSRRSI;
            form = FORM_CSR_IMM;
          end
          3'b111: begin
            op   = OP_CSRRCI;
            form = FORM_CSR_IMM;
          end
          default: op = OP_NONE;
        endcase
      end

      OPC_AMO: begin
        form = FORM_AMO;
        if (amo_width_ok) begin
          unique case (funct5)
            AMO_LR: begin
              form = FORM_LR;
              if (rs2_field == '0) begin
                op = amo_double ? OP_LR_D : OP_LR_W;
              end
            end
            AMO_SC:   op = amo_double ? OP_SC_D : OP_SC_W;
            AMO_SWAP: op = amo_double ? OP_AMOSWAP_D : OP_AMOSWAP_W;
            AMO_ADD:  op = amo_double ? OP_AMOADD_D : OP_AMOADD_W;
            AMO_XOR:  op = amo_double ? OP_AMOXOR_D : OP_AMOXOR_W;
            AMO_AND:  op = amo_double ? OP_AMOAND_D : OP_AMOAND_W;
            AMO_OR:   op = amo_double ? OP_AMOOR_D : OP_AMOOR_W;
            AMO_MIN:  op = amo_double ? OP_AMOMIN_D : OP_AMOMIN_W;
            AMO_MAX:  op = amo_double ? OP_AMOMAX_D : OP_AMOMAX_W;
            AMO_MINU: op = amo_double ? OP_AMOMINU_D : OP_AMOMINU_W;
            AMO_MAXU: op = amo_double ? OP_AMOMAXU_D : OP_AMOMAXU_W;
            default:  op = OP_NONE;
          endcase
        end
      end

      default: op = OP_NONE;
    endcase
  end

  // No integer instruction has a rounding mode
  always_comb begin
    int_class_d1.op = op;
    int_class_d1.form = (op == OP_NONE) ? FORM_NONE : form;
    int_class_d1.rm_used = 1'b0;
  end

endmodule

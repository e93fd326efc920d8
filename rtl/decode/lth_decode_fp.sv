// Floating-point opcodes (F and D) of one decode lane
module lth_decode_fp
  import lth_pkg::*;
  import lth_decode_pkg::*;
(
    input  logic              [INST_W-1:0] fp_inst_d1,
    output lth_decode_class_t              fp_class_d1
);

  // FP format field
  localparam logic [1:0] FMT_S = 2'b00;
  localparam logic [1:0] FMT_D = 2'b01;

  // OP-FP function-5 codes, inst[31:27]
  localparam logic [4:0] FP5_ADD = 5'b00000;
  localparam logic [4:0] FP5_SUB = 5'b00001;
  localparam logic [4:0] FP5_MUL = 5'b00010;
  localparam logic [4:0] FP5_DIV = 5'b00011;
  localparam logic [4:0] FP5_SIGN = 5'b00100;
  localparam logic [4:0] FP5_MIN_MAX = 5'b00101;
  localparam logic [4:0] FP5_CVT_FP = 5'b01000;
  localparam logic [4:0] FP5_SQRT = 5'b01011;
  localparam logic [4:0] FP5_COMPARE = 5'b10100;
  localparam logic [4:0] FP5_CVT_TO_INT = 5'b11000;
  localparam logic [4:0] FP5_CVT_FROM_INT = 5'b11010;
  localparam logic [4:0] FP5_MOVE_TO_INT = 5'b11100;
  localparam logic [4:0] FP5_MOVE_FROM_INT = 5'b11110;

  // rd and rs1 take no part in naming an FP mnemonic.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INST_W-1:0] inst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [1:0] fp_fmt;
  logic [REG_ADDR_W-1:0] rs2_field;
  lth_op_e op;
  lth_decode_form_e form;
  logic rm_used;

  assign inst = fp_inst_d1;
  assign opcode = inst[6:0];
  assign funct3 = inst[14:12];
  assign funct7 = inst[31:25];
  assign fp_fmt = inst[26:25];
  assign rs2_field = inst[24:20];

  always_comb begin
    op = OP_NONE;
    form = FORM_NONE;
    rm_used = 1'b0;

    unique case (opcode)
      OPC_LOAD_FP: begin
        form = FORM_FP_LOAD;
        unique case (funct3)
          3'b010:  op = OP_FLW;
          3'b011:  op = OP_FLD;
          default: op = OP_NONE;
        endcase
      end

      OPC_STORE_FP: begin
        form = FORM_FP_STORE;
        unique case (funct3)
          3'b010:  op = OP_FSW;
          3'b011:  op = OP_FSD;
          default: op = OP_NONE;
        endcase
      end

      OPC_MADD: begin
        form = FORM_FP_R4;
        rm_used = 1'b1;
        unique case (fp_fmt)
          FMT_S:   op = OP_FMADD_S;
          FMT_D:   op = OP_FMADD_D;
          default: op = OP_NONE;
        endcase
      end

      OPC_MSUB: begin
        form = FORM_FP_R4;
        rm_used = 1'b1;
        unique case (fp_fmt)
          FMT_S:   op = OP_FMSUB_S;
          FMT_D:   op = OP_FMSUB_D;
          default: op = OP_NONE;
        endcase
      end

      OPC_NMSUB: begin
        form = FORM_FP_R4;
        rm_used = 1'b1;
        unique case (fp_fmt)
          FMT_S:   op = OP_FNMSUB_S;
          FMT_D:   op = OP_FNMSUB_D;
          default: op = OP_NONE;
        endcase
      end

      OPC_NMADD: begin
        form = FORM_FP_R4;
        rm_used = 1'b1;
        unique case (fp_fmt)
          FMT_S:   op = OP_FNMADD_S;
          FMT_D:   op = OP_FNMADD_D;
          default: op = OP_NONE;
        endcase
      end

      OPC_OP_FP: begin
        unique case (funct7)
          // Arithmetic with a rounding mode
          {
            FP5_ADD, FMT_S
          } : begin
            op = OP_FADD_S;
            form = FORM_FP_R;
            rm_used = 1'b1;
          end
          {
            FP5_ADD, FMT_D
          } : begin
            op = OP_FADD_D;
            form = FORM_FP_R;
            rm_used = 1'b1;
          end
          {
            FP5_SUB, FMT_S
          } : begin
            op = OP_FSUB_S;
            form = FORM_FP_R;
            rm_used = 1'b1;
          end
          {
            FP5_SUB, FMT_D
          } : begin
            op = OP_FSUB_D;
            form = FORM_FP_R;
            rm_used = 1'b1;
          end
          {
            FP5_MUL, FMT_S
          } : begin
            op = OP_FMUL_S;
            form = FORM_FP_R;
            rm_used = 1'b1;
          end
          {
            FP5_MUL, FMT_D
          } : begin
            op = OP_FMUL_D;
            form = FORM_FP_R;
            rm_used = 1'b1;
          end
          {
            FP5_DIV, FMT_S
          } : begin
            op = OP_FDIV_S;
            form = FORM_FP_R;
            rm_used = 1'b1;
          end
          {
            FP5_DIV, FMT_D
          } : begin
            op = OP_FDIV_D;
            form = FORM_FP_R;
            rm_used = 1'b1;
          end

          {
            FP5_SQRT, FMT_S
          } : begin
            if (rs2_field == 5'd0) begin
              op = OP_FSQRT_S;
              form = FORM_FP_UNARY;
              rm_used = 1'b1;
            end
          end
          {
            FP5_SQRT, FMT_D
          } : begin
            if (rs2_field == 5'd0) begin
              op = OP_FSQRT_D;
              form = FORM_FP_UNARY;
              rm_used = 1'b1;
            end
          end

          // Sign injection and min/max
          {
            FP5_SIGN, FMT_S
          } : begin
            form = FORM_FP_R;
            unique case (funct3)
              3'b000:  op = OP_FSGNJ_S;
              3'b001:  op = OP_FSGNJN_S;
              3'b010:  op = OP_FSGNJX_S;
              default: op = OP_NONE;
            endcase
          end
          {
            FP5_SIGN, FMT_D
          } : begin
            form = FORM_FP_R;
            unique case (funct3)
              3'b000:  op = OP_FSGNJ_D;
              3'b001:  op = OP_FSGNJN_D;
              3'b010:  op = OP_FSGNJX_D;
              default: op = OP_NONE;
            endcase
          end
          {
            FP5_MIN_MAX, FMT_S
          } : begin
            form = FORM_FP_R;
            unique case (funct3)
              3'b000:  op = OP_FMIN_S;
              3'b001:  op = OP_FMAX_S;
              default: op = OP_NONE;
            endcase
          end
          {
            FP5_MIN_MAX, FMT_D
          } : begin
            form = FORM_FP_R;
            unique case (funct3)
              3'b000:  op = OP_FMIN_D;
              3'b001:  op = OP_FMAX_D;
              default: op = OP_NONE;
            endcase
          end

          // Conversions between the FP formats
          {
            FP5_CVT_FP, FMT_S
          } : begin
            if (rs2_field == 5'd1) begin
              op = OP_FCVT_S_D;
              form = FORM_FP_UNARY;
              rm_used = 1'b1;
            end
          end
          {
            FP5_CVT_FP, FMT_D
          } : begin
            if (rs2_field == 5'd0) begin
              op = OP_FCVT_D_S;
              form = FORM_FP_UNARY;
              rm_used = 1'b1;
            end
          end

          // Compares
          {
            FP5_COMPARE, FMT_S
          } : begin
            form = FORM_FP_CMP;
            unique case (funct3)
              3'b000:  op = OP_FLE_S;
              3'b001:  op = OP_FLT_S;
              3'b010:  op = OP_FEQ_S;
              default: op = OP_NONE;
            endcase
          end
          {
            FP5_COMPARE, FMT_D
          } : begin
            form = FORM_FP_CMP;
            unique case (funct3)
              3'b000:  op = OP_FLE_D;
              3'b001:  op = OP_FLT_D;
              3'b010:  op = OP_FEQ_D;
              default: op = OP_NONE;
            endcase
          end

          // FP to integer
          {
            FP5_CVT_TO_INT, FMT_S
          } : begin
            form = FORM_FP_TO_INT;
            rm_used = 1'b1;
            unique case (rs2_field)
              5'd0:    op = OP_FCVT_W_S;
              5'd1:    op = OP_FCVT_WU_S;
              5'd2:    op = OP_FCVT_L_S;
              5'd3:    op = OP_FCVT_LU_S;
              default: op = OP_NONE;
            endcase
          end
          {
            FP5_CVT_TO_INT, FMT_D
          } : begin
            form = FORM_FP_TO_INT;
            rm_used = 1'b1;
            unique case (rs2_field)
              5'd0:    op = OP_FCVT_W_D;
              5'd1:    op = OP_FCVT_WU_D;
              5'd2:    op = OP_FCVT_L_D;
              5'd3:    op = OP_FCVT_LU_D;
              default: op = OP_NONE;
            endcase
          end

          // Integer to FP
          {
            FP5_CVT_FROM_INT, FMT_S
          } : begin
            form = FORM_INT_TO_FP;
            rm_used = 1'b1;
            unique case (rs2_field)
              5'd0:    op = OP_FCVT_S_W;
              5'd1:    op = OP_FCVT_S_WU;
              5'd2:    op = OP_FCVT_S_L;
              5'd3:    op = OP_FCVT_S_LU;
              default: op = OP_NONE;
            endcase
          end
          {
            FP5_CVT_FROM_INT, FMT_D
          } : begin
            form = FORM_INT_TO_FP;
            rm_used = 1'b1;
            unique case (rs2_field)
              5'd0:    op = OP_FCVT_D_W;
              5'd1:    op = OP_FCVT_D_WU;
              5'd2:    op = OP_FCVT_D_L;
              5'd3:    op = OP_FCVT_D_LU;
              default: op = OP_NONE;
            endcase
          end

          // Moves and classify
          {
            FP5_MOVE_TO_INT, FMT_S
          } : begin
            form = FORM_FP_TO_INT;
            if (rs2_field == 5'd0) begin
              unique case (funct3)
                3'b000:  op = OP_FMV_X_W;
                3'b001:  op = OP_FCLASS_S;
                default: op = OP_NONE;
              endcase
            end
          end
          {
            FP5_MOVE_TO_INT, FMT_D
          } : begin
            form = FORM_FP_TO_INT;
            if (rs2_field == 5'd0) begin
              unique case (funct3)
                3'b000:  op = OP_FMV_X_D;
                3'b001:  op = OP_FCLASS_D;
                default: op = OP_NONE;
              endcase
            end
          end
          {
            FP5_MOVE_FROM_INT, FMT_S
          } : begin
            form = FORM_INT_TO_FP;
            op   = ((rs2_field == 5'd0) && (funct3 == 3'b000)) ? OP_FMV_W_X : OP_NONE;
          end
          {
            FP5_MOVE_FROM_INT, FMT_D
          } : begin
            form = FORM_INT_TO_FP;
            op   = ((rs2_field == 5'd0) && (funct3 == 3'b000)) ? OP_FMV_D_X : OP_NONE;
          end

          default: op = OP_NONE;
        endcase
      end

      default: op = OP_NONE;
    endcase
  end

  // All zero outside the FP opcodes, so the lane can merge both halves
  always_comb begin
    fp_class_d1.op = op;
    fp_class_d1.form = (op == OP_NONE) ? FORM_NONE : form;
    fp_class_d1.rm_used = (op != OP_NONE) && rm_used;
  end

endmodule

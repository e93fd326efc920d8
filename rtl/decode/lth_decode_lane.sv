// One decode lane: the 32-bit form of an instruction to a micro-op
//
// Two opcode decoders, one for the integer side and one for F and D, name the
// mnemonic and an operand format. The format alone then sets the register roles
// and the immediate. A fault that came with the instruction wins over
// everything, and an encoding that matches no covered instruction becomes an
// illegal-instruction exception. Either way the decoded body is all zero.
module lth_decode_lane
  import lth_pkg::*;
  import lth_decode_pkg::*;
(
    input  lth_fetch_inst_t lane_inst_d1,
    output lth_uq_entry_t   lane_entry_d1
);

  // Rounding modes 5 and 6 are reserved
  localparam logic [2:0] RM_RESERVED_5 = 3'b101;
  localparam logic [2:0] RM_RESERVED_6 = 3'b110;

  logic [INST_W-1:0] inst;
  logic [2:0] funct3;
  logic [REG_ADDR_W-1:0] rd_field;
  logic [REG_ADDR_W-1:0] rs1_field;
  logic [REG_ADDR_W-1:0] rs2_field;
  logic [REG_ADDR_W-1:0] rs3_field;

  lth_decode_class_t int_class;
  lth_decode_class_t fp_class;
  lth_decode_class_t inst_class;
  lth_op_e op;
  lth_decode_form_e form;
  logic rm_used;
  logic rm_legal;
  logic legal;
  logic rd_written;
  logic rd_is_fp;
  logic rs1_read;
  logic rs1_is_fp;
  logic rs2_read;
  logic rs2_is_fp;
  logic rs3_read;
  logic [IMM_W-1:0] imm;
  lth_decoded_t dec;

  // The installed flag matters to the micro-op cache fill, not to the micro-op.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_installed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fields
  assign inst = lane_inst_d1.expanded;
  assign funct3 = inst[14:12];
  assign rd_field = inst[11:7];
  assign rs1_field = inst[19:15];
  assign rs2_field = inst[24:20];
  assign rs3_field = inst[31:27];

  assign unused_installed = lane_inst_d1.installed;

  // Opcode decoders
  lth_decode_int u_int (
      .int_inst_d1 (inst),
      .int_class_d1(int_class)
  );

  lth_decode_fp u_fp (
      .fp_inst_d1 (inst),
      .fp_class_d1(fp_class)
  );

  // Each decoder answers all zero outside its own opcodes
  assign inst_class = int_class | fp_class;
  assign op = inst_class.op;
  assign form = inst_class.form;
  assign rm_used = inst_class.rm_used;

  // Legality
  assign rm_legal = (funct3 != RM_RESERVED_5) && (funct3 != RM_RESERVED_6);
  assign legal = (op != OP_NONE) && (!rm_used || rm_legal);

  // Register roles of the format
  always_comb begin
    rd_written = 1'b0;
    rd_is_fp   = 1'b0;
    rs1_read   = 1'b0;
    rs1_is_fp  = 1'b0;
    rs2_read   = 1'b0;
    rs2_is_fp  = 1'b0;
    rs3_read   = 1'b0;

    unique case (form)
      FORM_R, FORM_AMO: begin
        rd_written = 1'b1;
        rs1_read   = 1'b1;
        rs2_read   = 1'b1;
      end
      FORM_I, FORM_SHIFT64, FORM_SHIFT32, FORM_CSR, FORM_LR: begin
        rd_written = 1'b1;
        rs1_read   = 1'b1;
      end
      FORM_U, FORM_J, FORM_CSR_IMM: begin
        rd_written = 1'b1;
      end
      FORM_S, FORM_B, FORM_SFENCE: begin
        rs1_read = 1'b1;
        rs2_read = 1'b1;
      end
      FORM_FP_LOAD: begin
        rd_written = 1'b1;
        rd_is_fp   = 1'b1;
        rs1_read   = 1'b1;
      end
      FORM_FP_STORE: begin
        rs1_read  = 1'b1;
        rs2_read  = 1'b1;
        rs2_is_fp = 1'b1;
      end
      FORM_FP_R, FORM_FP_R4: begin
        rd_written = 1'b1;
        rd_is_fp   = 1'b1;
        rs1_read   = 1'b1;
        rs1_is_fp  = 1'b1;
        rs2_read   = 1'b1;
        rs2_is_fp  = 1'b1;
        rs3_read   = (form == FORM_FP_R4);
      end
      FORM_FP_UNARY: begin
        rd_written = 1'b1;
        rd_is_fp   = 1'b1;
        rs1_read   = 1'b1;
        rs1_is_fp  = 1'b1;
      end
      FORM_FP_TO_INT: begin
        rd_written = 1'b1;
        rs1_read   = 1'b1;
        rs1_is_fp  = 1'b1;
      end
      FORM_FP_CMP: begin
        rd_written = 1'b1;
        rs1_read   = 1'b1;
        rs1_is_fp  = 1'b1;
        rs2_read   = 1'b1;
        rs2_is_fp  = 1'b1;
      end
      FORM_INT_TO_FP: begin
        rd_written = 1'b1;
        rd_is_fp   = 1'b1;
        rs1_read   = 1'b1;
      end
      default: begin
        rd_written = 1'b0;
      end
    endcase
  end

  // Immediate of the format
  always_comb begin
    unique case (form)
      FORM_I, FORM_FP_LOAD: imm = {{20{inst[31]}}, inst[31:20]};
      FORM_S, FORM_FP_STORE: imm = {{20{inst[31]}}, inst[31:25], inst[11:7]};
      FORM_B: imm = {{20{inst[31]}}, inst[7], inst[30:25], inst[11:8], 1'b0};
      FORM_U: imm = {inst[31:12], 12'b0};
      FORM_J: imm = {{12{inst[31]}}, inst[19:12], inst[20], inst[30:21], 1'b0};
      FORM_SHIFT64: imm = {26'b0, inst[25:20]};
      FORM_SHIFT32: imm = {27'b0, inst[24:20]};
      FORM_CSR, FORM_CSR_IMM, FORM_FENCE: imm = {20'b0, inst[31:20]};
      FORM_LR, FORM_AMO: imm = {30'b0, inst[26:25]};
      default: imm = '0;
    endcase
  end

  // Micro-op body
  always_comb begin
    dec = '0;
    dec.op = op;
    dec.rd_valid = rd_written && (rd_is_fp || (rd_field != '0));
    dec.rd_fp = rd_is_fp;
    dec.rd = dec.rd_valid ? rd_field : '0;
    dec.rs1_valid = rs1_read;
    dec.rs1_fp = rs1_is_fp;
    dec.rs1 = (rs1_read || (form == FORM_CSR_IMM)) ? rs1_field : '0;
    dec.rs2_valid = rs2_read;
    dec.rs2_fp = rs2_is_fp;
    dec.rs2 = rs2_read ? rs2_field : '0;
    dec.rs3_valid = rs3_read;
    dec.rs3 = rs3_read ? rs3_field : '0;
    dec.imm = imm;
    dec.rm = rm_used ? funct3 : '0;
  end

  // Entry, with a fault that came along taking priority over illegal
  always_comb begin
    lane_entry_d1.pos = lane_inst_d1.pos;
    lane_entry_d1.rvc = lane_inst_d1.rvc;
    lane_entry_d1.raw = lane_inst_d1.raw;
    lane_entry_d1.end_of_block = lane_inst_d1.end_of_block;
    lane_entry_d1.exc_second_half = lane_inst_d1.exc_second_half;

    if (lane_inst_d1.exc != EXC_NONE) begin
      lane_entry_d1.exc = lane_inst_d1.exc;
      lane_entry_d1.dec = '0;
    end else if (!legal) begin
      lane_entry_d1.exc = EXC_ILLEGAL;
      lane_entry_d1.dec = '0;
    end else begin
      lane_entry_d1.exc = EXC_NONE;
      lane_entry_d1.dec = dec;
    end
  end

endmodule

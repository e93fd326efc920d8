// Encoding constants and operand formats shared by the decode lanes
package lth_decode_pkg;

  // Major opcodes, inst[6:0]
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  // Operand format: register roles and immediate shape
  typedef enum logic [4:0] {
    FORM_NONE,
    FORM_R,
    FORM_I,
    FORM_S,
    FORM_B,
    FORM_U,
    FORM_J,
    FORM_SHIFT64,
    FORM_SHIFT32,
    FORM_CSR,
    FORM_CSR_IMM,
    FORM_FENCE,
    FORM_SFENCE,
    FORM_LR,
    FORM_AMO,
    FORM_FP_LOAD,
    FORM_FP_STORE,
    FORM_FP_R,
    FORM_FP_R4,
    FORM_FP_UNARY,
    FORM_FP_TO_INT,
    FORM_FP_CMP,
    FORM_INT_TO_FP
  } lth_decode_form_e;

  // What one opcode group makes of an instruction
  typedef struct packed {
    lth_pkg::lth_op_e op;
    lth_decode_form_e form;
    logic rm_used;
  } lth_decode_class_t;

endpackage

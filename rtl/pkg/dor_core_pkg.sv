// Core-internal operation codes shared by the pipeline and its functional units
package dor_core_pkg;

  // Every ALU code has even parity, so a single bit upset or stuck line on the way to the ALU
  // gives an odd code, which the ALU flags
  typedef enum logic [3:0] {
    ALU_ADD = 4'b0000,
    ALU_SUB = 4'b0011,
    ALU_XOR = 4'b0101,
    ALU_OR = 4'b0110,
    ALU_AND = 4'b1001,
    ALU_SLT = 4'b1010,
    ALU_SLTU = 4'b1100,
    ALU_PASS_B = 4'b1111  // lui, csr write data
  } alu_op_e;

  // Shift codes carry the same even-parity bit above the two bits that pick the shift
  typedef enum logic [2:0] {
    SHIFT_SLL = 3'b000,
    SHIFT_SRL = 3'b101,
    SHIFT_SRA = 3'b110
  } shift_op_e;

  // Multiply and divide codes hold funct3[1:0] under an even-parity bit, so a single upset or
  // stuck line on the way to the unit gives an odd code, which the unit flags
  typedef enum logic [2:0] {
    MUL_MUL    = 3'b000,
    MUL_MULH   = 3'b101,
    MUL_MULHSU = 3'b110,
    MUL_MULHU  = 3'b011
  } mul_op_e;

  typedef enum logic [2:0] {
    DIV_DIV  = 3'b000,
    DIV_DIVU = 3'b101,
    DIV_REM  = 3'b110,
    DIV_REMU = 3'b011
  } div_op_e;

  // Width of the funct3 field under the parity bit
  localparam int unsigned MulDivFormW = 2;

  typedef enum logic [2:0] {
    BR_EQ  = 3'd0,
    BR_NE  = 3'd1,
    BR_LT  = 3'd4,
    BR_GE  = 3'd5,
    BR_LTU = 3'd6,
    BR_GEU = 3'd7
  } branch_op_e;

  // Branch compare outcomes from the subtractor
  typedef struct packed {
    logic eq;
    logic lt;
    logic ltu;
  } cmp_t;

endpackage

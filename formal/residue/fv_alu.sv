// ALU residue properties: no false flag, and every single-bit flip flagged
`include "fv_prop.svh"

module fv_alu #(
  parameter int unsigned W = 8
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input dor_core_pkg::alu_op_e         op_i,
  input logic                  [W-1:0] a_value_i,
  input logic                  [W-1:0] b_value_i,
  input logic                  [W+1:0] a_flip_i,
  input logic                  [W+1:0] b_flip_i,
  input logic                  [W+1:0] result_flip_i,
  input logic                  [W-1:0] form_flip_i,
  input logic                  [  1:0] form_sel_i,
  input logic                  [  3:0] op_flip_i
);

  import dor_core_pkg::*;

  logic op_legal;
  logic [W+1:0] a_word;
  logic [W+1:0] b_word;
  logic [W+1:0] result;
  cmp_t cmp;
  logic err;
  logic [W-1:0] expected;
  cmp_t expected_cmp;

  logic [W+1:0] a_flipped_result;
  logic [W+1:0] b_flipped_result;
  cmp_t unused_cmp_a;
  cmp_t unused_cmp_b;
  logic a_flip_err;
  logic b_flip_err;
  logic result_flip_err;
  logic form_flip_err;
  logic [W+1:0] unused_op_result;
  cmp_t unused_cmp_op;
  logic op_flip_err;
  logic [1:0] unused_res_x;
  logic [1:0] unused_res_n;
  logic [1:0] unused_res_o;

  // Fault-free operands with reference residues
  assign a_word = {a_value_i, 2'(a_value_i % 3)};
  assign b_word = {b_value_i, 2'(b_value_i % 3)};

  assign op_legal = op_i inside {ALU_ADD, ALU_SUB, ALU_XOR, ALU_OR, ALU_AND, ALU_SLT, ALU_SLTU,
                                 ALU_PASS_B};

  `FV_ASSUME(OpLegal, op_legal)
  `FV_ASSUME(AFlipOneHot, `FV_ONEHOT(a_flip_i))
  `FV_ASSUME(BFlipOneHot, `FV_ONEHOT(b_flip_i))
  `FV_ASSUME(ResultFlipOneHot, `FV_ONEHOT(result_flip_i))
  `FV_ASSUME(FormFlipOneHot, `FV_ONEHOT(form_flip_i))
  `FV_ASSUME(OpFlipOneHot, `FV_ONEHOT(op_flip_i))

  dor_alu #(
    .W(W)
  ) u_clean (
    .op_i    (op_i),
    .a_i     (a_word),
    .b_i     (b_word),
    .result_o(result),
    .cmp_o   (cmp),
    .err_o   (err)
  );

  // Reference from the RISC-V definitions
  always_comb begin
    unique case (op_i)
      ALU_ADD:  expected = a_value_i + b_value_i;
      ALU_SUB:  expected = a_value_i - b_value_i;
      ALU_XOR:  expected = a_value_i ^ b_value_i;
      ALU_OR:   expected = a_value_i | b_value_i;
      ALU_AND:  expected = a_value_i & b_value_i;
      ALU_SLT:  expected = W'($signed(a_value_i) < $signed(b_value_i));
      ALU_SLTU: expected = W'(a_value_i < b_value_i);
      default:  expected = b_value_i;
    endcase
    expected_cmp.eq  = (a_value_i == b_value_i);
    expected_cmp.lt  = ($signed(a_value_i) < $signed(b_value_i));
    expected_cmp.ltu = (a_value_i < b_value_i);
  end

  `FV_ASSERT(NoFalseFlag, !err)
  `FV_ASSERT(ResultValue, result[W+1:2] == expected)
  `FV_ASSERT(ResultResidue, result[1:0] == 2'(expected % 3))
  `FV_ASSERT(CompareValue, cmp == expected_cmp)

  // Operand flips
  dor_alu #(
    .W(W)
  ) u_a_flip (
    .op_i    (op_i),
    .a_i     (a_word ^ a_flip_i),
    .b_i     (b_word),
    .result_o(a_flipped_result),
    .cmp_o   (unused_cmp_a),
    .err_o   (a_flip_err)
  );

  dor_alu #(
    .W(W)
  ) u_b_flip (
    .op_i    (op_i),
    .a_i     (a_word),
    .b_i     (b_word ^ b_flip_i),
    .result_o(b_flipped_result),
    .cmp_o   (unused_cmp_b),
    .err_o   (b_flip_err)
  );

  `FV_ASSERT(AFlipFlagged, a_flip_err || (op_i == ALU_PASS_B))
  `FV_ASSERT(BFlipFlagged, b_flip_err)

  // Result flips, caught by the check of the stored word
  dor_res_check #(
    .W(W)
  ) u_result_check (
    .word_i(result ^ result_flip_i),
    .err_o (result_flip_err)
  );

  `FV_ASSERT(ResultFlipFlagged, result_flip_err)

  // A flip in one logic form before the result select
  dor_res_logic_chk #(
    .W(W)
  ) u_logic_chk (
    .a_res_i  (a_word[1:0]),
    .b_res_i  (b_word[1:0]),
    .xor_i    ((a_value_i ^ b_value_i) ^ ((form_sel_i == 2'd0) ? form_flip_i : '0)),
    .and_i    ((a_value_i & b_value_i) ^ ((form_sel_i == 2'd1) ? form_flip_i : '0)),
    .or_i     ((a_value_i | b_value_i) ^ ((form_sel_i >= 2'd2) ? form_flip_i : '0)),
    .xor_res_o(unused_res_x),
    .and_res_o(unused_res_n),
    .or_res_o (unused_res_o),
    .err_o    (form_flip_err)
  );

  `FV_ASSERT(FormFlipFlagged, form_flip_err)

  // A flip on the operation code
  dor_alu #(
    .W(W)
  ) u_op_flip (
    .op_i    (alu_op_e'(op_i ^ op_flip_i)),
    .a_i     (a_word),
    .b_i     (b_word),
    .result_o(unused_op_result),
    .cmp_o   (unused_cmp_op),
    .err_o   (op_flip_err)
  );

  `FV_ASSERT(OpFlipFlagged, op_flip_err)

endmodule

// Address adder residue properties: no false flag, and every single-bit flip flagged
`include "fv_prop.svh"

module fv_add #(
  parameter int unsigned W = 8
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic         sub_i,
  input logic [W-1:0] a_value_i,
  input logic [W-1:0] b_value_i,
  input logic [W+1:0] a_flip_i,
  input logic [W+1:0] b_flip_i,
  input logic [W+1:0] result_flip_i
);

  logic [W+1:0] a_word;
  logic [W+1:0] b_word;
  logic [W+1:0] sum;
  logic err;
  logic [W-1:0] expected;
  logic [W+1:0] unused_sum_a;
  logic [W+1:0] unused_sum_b;
  logic a_flip_err;
  logic b_flip_err;
  logic result_flip_err;

  assign a_word   = {a_value_i, 2'(a_value_i % 3)};
  assign b_word   = {b_value_i, 2'(b_value_i % 3)};
  assign expected = sub_i ? (a_value_i - b_value_i) : (a_value_i + b_value_i);

  `FV_ASSUME(AFlipOneHot, `FV_ONEHOT(a_flip_i))
  `FV_ASSUME(BFlipOneHot, `FV_ONEHOT(b_flip_i))
  `FV_ASSUME(ResultFlipOneHot, `FV_ONEHOT(result_flip_i))

  dor_res_add #(
    .W(W)
  ) u_clean (
    .a_i  (a_word),
    .b_i  (b_word),
    .sub_i(sub_i),
    .sum_o(sum),
    .err_o(err)
  );

  `FV_ASSERT(NoFalseFlag, !err)
  `FV_ASSERT(ResultValue, sum[W+1:2] == expected)
  `FV_ASSERT(ResultResidue, sum[1:0] == 2'(expected % 3))

  dor_res_add #(
    .W(W)
  ) u_a_flip (
    .a_i  (a_word ^ a_flip_i),
    .b_i  (b_word),
    .sub_i(sub_i),
    .sum_o(unused_sum_a),
    .err_o(a_flip_err)
  );

  dor_res_add #(
    .W(W)
  ) u_b_flip (
    .a_i  (a_word),
    .b_i  (b_word ^ b_flip_i),
    .sub_i(sub_i),
    .sum_o(unused_sum_b),
    .err_o(b_flip_err)
  );

  `FV_ASSERT(AFlipFlagged, a_flip_err)
  `FV_ASSERT(BFlipFlagged, b_flip_err)

  dor_res_check #(
    .W(W)
  ) u_result_check (
    .word_i(sum ^ result_flip_i),
    .err_o (result_flip_err)
  );

  `FV_ASSERT(ResultFlipFlagged, result_flip_err)

endmodule

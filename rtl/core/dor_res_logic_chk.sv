// Residue prediction and check of the three logic forms
`include "dor_assert.svh"

module dor_res_logic_chk #(
  parameter int unsigned W = 32
) (
  input  dor_pkg::res_t         a_res_i,
  input  dor_pkg::res_t         b_res_i,
  input  logic          [W-1:0] xor_i,
  input  logic          [W-1:0] and_i,
  input  logic          [W-1:0] or_i,
  output dor_pkg::res_t         xor_res_o,
  output dor_pkg::res_t         and_res_o,
  output dor_pkg::res_t         or_res_o,
  output logic                  err_o
);

  import dor_res_pkg::*;

  dor_pkg::res_t xor_res;
  dor_pkg::res_t and_res;
  dor_pkg::res_t or_res;
  dor_pkg::res_t operand_sum;
  logic sum_err;
  logic or_err;

  dor_res_gen #(
    .W(W)
  ) u_xor_res (
    .value_i  (xor_i),
    .residue_o(xor_res)
  );

  dor_res_gen #(
    .W(W)
  ) u_and_res (
    .value_i  (and_i),
    .residue_o(and_res)
  );

  dor_res_gen #(
    .W(W)
  ) u_or_res (
    .value_i  (or_i),
    .residue_o(or_res)
  );

  assign operand_sum = res_add(a_res_i, b_res_i);

  // a + b = (a ^ b) + 2 (a & b) and a | b = (a ^ b) + (a & b), with 2x = -x mod 3
  assign sum_err = (operand_sum != res_sub(xor_res, and_res));
  assign or_err = (or_res != res_add(xor_res, and_res));
  assign err_o = sum_err | or_err;

  // Predictions
  assign xor_res_o = res_add(operand_sum, and_res);
  assign and_res_o = res_sub(xor_res, operand_sum);
  assign or_res_o = res_sub(operand_sum, and_res);

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)

endmodule

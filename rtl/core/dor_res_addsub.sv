// Adder or subtractor with its residue prediction and relation check
`include "dor_assert.svh"

module dor_res_addsub #(
  parameter int unsigned W = 32
) (
  input  logic          [W-1:0] a_value_i,
  input  dor_pkg::res_t         a_res_i,
  input  logic          [W-1:0] b_value_i,
  input  dor_pkg::res_t         b_res_i,
  input  logic                  sub_i,
  output logic          [W-1:0] sum_o,
  output logic                  carry_o,
  output dor_pkg::res_t         sum_res_o,
  output logic                  err_o
);

  import dor_res_pkg::*;

  logic [W-1:0] b_operand;
  dor_pkg::res_t b_res_operand;
  dor_pkg::res_t operand_res;
  dor_pkg::res_t sum_res_actual;

  // Datapath
  assign b_operand = sub_i ? ~b_value_i : b_value_i;
  assign {carry_o, sum_o} = {1'b0, a_value_i} + {1'b0, b_operand} + {{W{1'b0}}, sub_i};

  // a + ~b + 1 = a - b + 2^W, and both 2^W and 2^W - 1 fold to 1 and 0
  assign b_res_operand = sub_i ? res_neg(b_res_i) : b_res_i;
  assign operand_res = res_add(res_add(a_res_i, b_res_operand), res_of_bit(sub_i));
  assign sum_res_o = res_sub(operand_res, res_of_bit(carry_o));

  dor_res_gen #(
    .W(W)
  ) u_sum_res (
    .value_i  (sum_o),
    .residue_o(sum_res_actual)
  );

  assign err_o = (sum_res_actual != sum_res_o);

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)

endmodule

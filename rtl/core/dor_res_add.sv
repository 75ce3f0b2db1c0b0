// Residue-checked adder for addresses and next-PC
`include "dor_assert.svh"

module dor_res_add #(
  parameter int unsigned W = 32
) (
  input  logic [W+1:0] a_i,
  input  logic [W+1:0] b_i,
  input  logic         sub_i,
  output logic [W+1:0] sum_o,
  output logic         err_o
);

  localparam int unsigned ResW = dor_pkg::ResW;

  logic a_err;
  logic b_err;
  logic relation_err;
  logic unused_carry;
  logic [W-1:0] sum_value;
  dor_pkg::res_t sum_res;

  // Operand checks
  dor_res_check #(
    .W(W)
  ) u_a_check (
    .word_i(a_i),
    .err_o (a_err)
  );

  dor_res_check #(
    .W(W)
  ) u_b_check (
    .word_i(b_i),
    .err_o (b_err)
  );

  dor_res_addsub #(
    .W(W)
  ) u_addsub (
    .a_value_i(a_i[W+1:ResW]),
    .a_res_i  (a_i[ResW-1:0]),
    .b_value_i(b_i[W+1:ResW]),
    .b_res_i  (b_i[ResW-1:0]),
    .sub_i    (sub_i),
    .sum_o    (sum_value),
    .carry_o  (unused_carry),
    .sum_res_o(sum_res),
    .err_o    (relation_err)
  );

  assign sum_o = {sum_value, sum_res};
  assign err_o = a_err | b_err | relation_err;

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)

endmodule

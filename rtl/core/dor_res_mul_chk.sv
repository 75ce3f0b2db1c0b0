// Residue prediction and check of a full 2W-bit product
`include "dor_assert.svh"

module dor_res_mul_chk #(
  parameter int unsigned W = 32
) (
  input  dor_pkg::res_t         a_res_i,
  input  dor_pkg::res_t         b_res_i,
  input  logic                  a_neg_i,
  input  logic                  b_neg_i,
  input  logic                  product_neg_i,
  input  logic          [W-1:0] hi_i,
  input  logic          [W-1:0] lo_i,
  output dor_pkg::res_t         hi_res_o,
  output dor_pkg::res_t         lo_res_o,
  output logic                  err_o
);

  import dor_res_pkg::*;

  dor_pkg::res_t hi_res;
  dor_pkg::res_t lo_res;
  dor_pkg::res_t a_signed_res;
  dor_pkg::res_t b_signed_res;
  dor_pkg::res_t product_res;

  dor_res_gen #(
    .W(W)
  ) u_hi_res (
    .value_i  (hi_i),
    .residue_o(hi_res)
  );

  dor_res_gen #(
    .W(W)
  ) u_lo_res (
    .value_i  (lo_i),
    .residue_o(lo_res)
  );

  // A negative operand is its unsigned pattern minus 2^W and a negative product wraps by
  // 2^2W, and both powers fold to 1
  assign a_signed_res = res_sub(a_res_i, res_of_bit(a_neg_i));
  assign b_signed_res = res_sub(b_res_i, res_of_bit(b_neg_i));
  assign product_res = res_add(res_mul(a_signed_res, b_signed_res), res_of_bit(product_neg_i));

  assign hi_res_o = res_sub(product_res, lo_res);
  assign lo_res_o = res_sub(product_res, hi_res);
  assign err_o = (res_add(hi_res, lo_res) != product_res);

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)

endmodule

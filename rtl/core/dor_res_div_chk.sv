// Residue check of a division on magnitudes, with the quotient's digit sum
`include "dor_assert.svh"

module dor_res_div_chk #(
  parameter int unsigned W = 32
) (
  input  dor_pkg::res_t         dividend_res_i,
  input  dor_pkg::res_t         divisor_res_i,
  input  logic          [W-1:0] quotient_i,
  input  logic          [W-1:0] remainder_i,
  input  dor_pkg::res_t         digit_sum_i,
  output dor_pkg::res_t         quotient_res_o,
  output dor_pkg::res_t         remainder_res_o,
  output logic                  err_o
);

  import dor_res_pkg::*;

  dor_pkg::res_t product_sum;

  dor_res_gen #(
    .W(W)
  ) u_quotient_res (
    .value_i  (quotient_i),
    .residue_o(quotient_res_o)
  );

  dor_res_gen #(
    .W(W)
  ) u_remainder_res (
    .value_i  (remainder_i),
    .residue_o(remainder_res_o)
  );

  // A quotient flip hides from q d + r = n when d is a multiple of 3, so the radix-4 digits,
  // each of weight 1 mod 3, are summed on the side and compared as well
  assign product_sum = res_add(res_mul(quotient_res_o, divisor_res_i), remainder_res_o);
  assign err_o = (product_sum != dividend_res_i) || (digit_sum_i != quotient_res_o);

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)

endmodule

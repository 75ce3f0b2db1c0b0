// Residue prediction and check of a shift with its shifted-out bits
`include "dor_assert.svh"

module dor_res_shift_chk #(
  parameter int unsigned W = 32
) (
  input  dor_pkg::res_t         a_res_i,
  input  logic                  shamt_odd_i,
  input  logic                  sign_fill_i,
  input  logic          [W-1:0] result_i,
  input  logic          [W-1:0] out_i,
  output dor_pkg::res_t         result_res_o,
  output logic                  err_o
);

  import dor_res_pkg::*;

  dor_pkg::res_t scale;
  dor_pkg::res_t out_res;
  dor_pkg::res_t fill_res;
  dor_pkg::res_t result_res;

  dor_res_gen #(
    .W(W)
  ) u_out_res (
    .value_i  (out_i),
    .residue_o(out_res)
  );

  dor_res_gen #(
    .W(W)
  ) u_result_res (
    .value_i  (result_i),
    .residue_o(result_res)
  );

  // 2^s and 2^(W-s) fold to the same residue because W is even
  assign scale = res_pow2(shamt_odd_i);

  // Sign fill of an arithmetic shift is 2^W - 2^(W-s)
  assign fill_res = sign_fill_i ? res_sub(ResOne, scale) : ResZero;

  assign result_res_o = res_add(res_sub(res_mul(a_res_i, scale), out_res), fill_res);
  assign err_o = (result_res != result_res_o);

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)

endmodule

// Two-stage multiplier with mod-3 residue checking. In EX we form two signed partial
// products, a times the low and the high half of b, and register them with the operand
// residues and signs. In MEM we add them into the full 2W-bit product and check
// res(hi) + res(lo) against res(a) res(b), corrected for signs, whichever half is returned.
// The form and the signs also travel as a second copy of the operation, which MEM decodes
// again to check the flags and to pick the returned residue, and whose parity it checks.
`include "dor_assert.svh"

module dor_mul #(
  parameter int unsigned W = 32
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          valid_i,
  input  dor_core_pkg::mul_op_e         op_i,
  input  logic                  [W+1:0] a_i,
  input  logic                  [W+1:0] b_i,
  input  logic                          flush_i,
  input  logic                          hold_i,
  output logic                          valid_o,
  output logic                  [W+1:0] result_o,
  output logic                          err_o
);

  import dor_core_pkg::*;

  localparam int unsigned ResW = dor_pkg::ResW;
  localparam int unsigned HalfW = W / 2;
  localparam int unsigned ProductW = 2 * W;
  localparam int unsigned PartialW = W + HalfW + 2;
  localparam int unsigned UpperKeepW = ProductW - HalfW;

  // Stage one
  logic [W-1:0] a_value;
  logic [W-1:0] b_value;
  logic a_err;
  logic b_err;
  logic a_signed;
  logic b_signed;
  logic a_neg;
  logic b_neg;
  logic product_neg;
  logic signed [W:0] a_ext;
  logic signed [HalfW:0] b_low_ext;
  logic signed [HalfW:0] b_high_ext;
  logic signed [PartialW-1:0] partial_low;
  logic signed [UpperKeepW-1:0] partial_high;
  logic low_nonzero;
  logic load;

  // Stage registers
  logic valid_q;
  logic [PartialW-1:0] partial_low_q;
  logic [UpperKeepW-1:0] partial_high_q;
  dor_pkg::res_t a_res_q;
  dor_pkg::res_t b_res_q;
  logic a_neg_q;
  logic b_neg_q;
  logic product_neg_q;
  logic high_half_q;
  logic operand_err_q;
  mul_op_e op_q;
  logic a_top_q;
  logic b_top_q;
  logic low_nonzero_q;

  // Stage two
  logic [ProductW-1:0] product;
  logic [W-1:0] hi;
  logic [W-1:0] lo;
  dor_pkg::res_t hi_res;
  dor_pkg::res_t lo_res;
  logic relation_err;

  // Form and sign checks
  logic high_half_check;
  logic a_signed_check;
  logic a_neg_check;
  logic b_neg_check;
  logic op_err;
  logic form_err;
  logic low_sign_err;
  logic product_sign_err;

  assign a_value = a_i[W+1:ResW];
  assign b_value = b_i[W+1:ResW];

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

  // MUL takes both operands unsigned because only its low half is returned
  assign a_signed     = (op_i == MUL_MULH) || (op_i == MUL_MULHSU);
  assign b_signed     = (op_i == MUL_MULH);
  assign a_neg        = a_signed & a_value[W-1];
  assign b_neg        = b_signed & b_value[W-1];
  assign product_neg  = (a_neg ^ b_neg) & (a_value != '0) & (b_value != '0);

  // Partial products
  assign a_ext        = {a_neg, a_value};
  assign b_low_ext    = {1'b0, b_value[HalfW-1:0]};
  assign b_high_ext   = {b_neg, b_value[W-1:HalfW]};
  assign partial_low  = a_ext * b_low_ext;
  assign partial_high = a_ext * b_high_ext;
  assign low_nonzero  = (b_value[HalfW-1:0] != '0);

  assign load         = valid_i & ~hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (flush_i) begin
      valid_q <= 1'b0;
    end else if (!hold_i) begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      partial_low_q  <= partial_low;
      partial_high_q <= partial_high;
      a_res_q        <= a_i[ResW-1:0];
      b_res_q        <= b_i[ResW-1:0];
      a_neg_q        <= a_neg;
      b_neg_q        <= b_neg;
      product_neg_q  <= product_neg;
      high_half_q    <= (op_i != MUL_MUL);
      operand_err_q  <= a_err | b_err;
      op_q           <= op_i;
      a_top_q        <= a_value[W-1];
      b_top_q        <= b_value[W-1];
      low_nonzero_q  <= low_nonzero;
    end
  end

  // Final add
  assign product = {{(ProductW - PartialW) {partial_low_q[PartialW-1]}}, partial_low_q} +
                   {partial_high_q, {HalfW{1'b0}}};
  assign hi = product[ProductW-1:W];
  assign lo = product[W-1:0];

  dor_res_mul_chk #(
    .W(W)
  ) u_chk (
    .a_res_i      (a_res_q),
    .b_res_i      (b_res_q),
    .a_neg_i      (a_neg_q),
    .b_neg_i      (b_neg_q),
    .product_neg_i(product_neg_q),
    .hi_i         (hi),
    .lo_i         (lo),
    .hi_res_o     (hi_res),
    .lo_res_o     (lo_res),
    .err_o        (relation_err)
  );

  // Form and sign checks
  assign op_err = ^op_q;
  assign high_half_check = (op_q != MUL_MUL);
  assign a_signed_check = (op_q == MUL_MULH) || (op_q == MUL_MULHSU);
  assign a_neg_check = a_signed_check & a_top_q;
  assign b_neg_check = (op_q == MUL_MULH) & b_top_q;
  assign form_err        = (high_half_q != high_half_check) | (a_neg_q != a_neg_check) |
                           (b_neg_q != b_neg_check);

  // A fault that moves a partial product or the product across zero changes the 2^2W wrap,
  // which is 1 modulo 3 and cancels an error of -2^k for even k. The signs are therefore
  // checked against the operands. An unsigned product may fill all 2W bits, so its top bit
  // is not a sign.
  assign low_sign_err = partial_low_q[PartialW-1] != (a_neg_q & low_nonzero_q);
  assign product_sign_err = a_signed_check & (hi[W-1] != product_neg_q);

  // The value and its residue take their half from different copies of the form, so a wrong
  // select leaves a residue that does not match
  assign valid_o = valid_q;
  assign result_o = {high_half_q ? hi : lo, high_half_check ? hi_res : lo_res};
  assign err_o    = valid_q & (operand_err_q | relation_err | op_err | form_err | low_sign_err |
                               product_sign_err);

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)
  `DOR_ASSERT_KNOWN(ValidKnown, valid_o)
  `DOR_ASSERT(ResultKnown, valid_o |-> !$isunknown({result_o, err_o}))
  `DOR_ASSERT(HoldKeepsResult, valid_o && hold_i && !flush_i |=> valid_o && $stable(result_o))
  `DOR_ASSERT(FlushClears, flush_i |=> !valid_o)

endmodule

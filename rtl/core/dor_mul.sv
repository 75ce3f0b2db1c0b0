// Two-stage multiplier with mod-3 residue checking. In EX we form two signed partial
// products, a times the low and the high half of b, and register them with the operand
// residues and signs. In MEM we add them into the full 2W-bit product and check
// res(hi) + res(lo) against res(a) res(b), corrected for signs, whichever half is returned.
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

  // Stage two
  logic [ProductW-1:0] product;
  logic [W-1:0] hi;
  logic [W-1:0] lo;
  dor_pkg::res_t hi_res;
  dor_pkg::res_t lo_res;
  logic relation_err;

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

  assign valid_o  = valid_q;
  assign result_o = high_half_q ? {hi, hi_res} : {lo, lo_res};
  assign err_o    = valid_q & (operand_err_q | relation_err);

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)
  `DOR_ASSERT_KNOWN(ValidKnown, valid_o)
  `DOR_ASSERT(ResultKnown, valid_o |-> !$isunknown({result_o, err_o}))
  `DOR_ASSERT(HoldKeepsResult, valid_o && hold_i && !flush_i |=> valid_o && $stable(result_o))
  `DOR_ASSERT(FlushClears, flush_i |=> !valid_o)

endmodule

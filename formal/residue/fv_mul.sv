// Multiplier residue properties: no false flag, and every single-bit flip flagged
`include "fv_prop.svh"

module fv_mul #(
  parameter int unsigned W = 8
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            valid_i,
  input dor_core_pkg::mul_op_e           op_i,
  input logic                  [  W-1:0] a_value_i,
  input logic                  [  W-1:0] b_value_i,
  input logic                            flush_i,
  input logic                            hold_i,
  input logic                  [2*W+3:0] operand_flip_i,
  input logic                  [    2:0] op_flip_i,
  input logic                  [  W+1:0] result_flip_i,
  input logic                  [  W-1:0] half_flip_i,
  input logic                            half_sel_i
);

  import dor_core_pkg::*;

  localparam int unsigned HalfW = W / 2;

  logic [W+1:0] a_word;
  logic [W+1:0] b_word;
  logic valid;
  logic [W+1:0] result;
  logic err;
  logic flip_valid;
  logic [W+1:0] unused_flip_result;
  logic flip_err;
  logic result_flip_err;

  mul_op_e op_q;
  logic [W-1:0] a_q;
  logic [W-1:0] b_q;
  logic signed [2*W-1:0] a_ext;
  logic signed [2*W-1:0] b_ext;
  logic [2*W-1:0] product;
  logic [W-1:0] expected;

  logic ref_a_neg;
  logic ref_b_neg;
  logic signed [W:0] ref_a_signed;
  logic signed [HalfW:0] ref_b_low;
  logic signed [HalfW:0] ref_b_high;
  logic signed [W+HalfW+1:0] ref_partial_low;
  logic signed [2*W-HalfW-1:0] ref_partial_high;
  logic ref_product_neg;

  logic now_a_signed;
  logic signed [2*W-1:0] now_a_ext;
  logic signed [2*W-1:0] now_b_ext;
  logic [2*W-1:0] now_product;
  logic half_flip_err;
  logic [1:0] unused_hi_res;
  logic [1:0] unused_lo_res;

  assign a_word = {a_value_i, 2'(a_value_i % 3)};
  assign b_word = {b_value_i, 2'(b_value_i % 3)};

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
`endif

  // Legal codes only. The flipped copy takes one flip of an operand or of the code.
  `FV_ASSUME(OpLegal, !(^op_i))
  `FV_ASSUME(OperandFlipOneHot, `FV_ONEHOT({operand_flip_i, op_flip_i}))
  `FV_ASSUME(ResultFlipOneHot, `FV_ONEHOT(result_flip_i))
  `FV_ASSUME(HalfFlipOneHot, `FV_ONEHOT(half_flip_i))

  dor_mul #(
    .W(W)
  ) u_clean (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .op_i    (op_i),
    .a_i     (a_word),
    .b_i     (b_word),
    .flush_i (flush_i),
    .hold_i  (hold_i),
    .valid_o (valid),
    .result_o(result),
    .err_o   (err)
  );

  // Reference on the operands of the instruction in the second stage
  always_ff @(posedge clk_i) begin
    if (valid_i && !hold_i) begin
      op_q <= op_i;
      a_q  <= a_value_i;
      b_q  <= b_value_i;
    end
  end

  assign a_ext = (op_q == MUL_MULH || op_q == MUL_MULHSU) ? (2 * W)'($signed(a_q)) : (2 * W)'(a_q);
  assign b_ext = (op_q == MUL_MULH) ? (2 * W)'($signed(b_q)) : (2 * W)'(b_q);
  assign product = a_ext * b_ext;
  assign expected = (op_q == MUL_MUL) ? product[W-1:0] : product[2*W-1:W];

  // Stage lemmas: the second stage holds what EX formed from the reference operands. The
  // proof tasks of the results assume them, so each result is checked once from any state
  // with these contents rather than through every hold of the stage.
  assign ref_a_neg = ((op_q == MUL_MULH) || (op_q == MUL_MULHSU)) && a_q[W-1];
  assign ref_b_neg = (op_q == MUL_MULH) && b_q[W-1];
  assign ref_a_signed = {ref_a_neg, a_q};
  assign ref_b_low = {1'b0, b_q[HalfW-1:0]};
  assign ref_b_high = {ref_b_neg, b_q[W-1:HalfW]};
  assign ref_partial_low = ref_a_signed * ref_b_low;
  assign ref_partial_high = ref_a_signed * ref_b_high;
  assign ref_product_neg = (ref_a_neg ^ ref_b_neg) && (a_q != '0) && (b_q != '0);

  `FV_LEMMA(StageForm,
            !valid || (!(^op_q) && (u_clean.op_q == op_q) && (u_clean.high_half_q == (op_q != MUL_MUL)) &&
                       (u_clean.a_neg_q == ref_a_neg) && (u_clean.b_neg_q == ref_b_neg) &&
                       (u_clean.product_neg_q == ref_product_neg) &&
                       (u_clean.a_top_q == a_q[W-1]) && (u_clean.b_top_q == b_q[W-1]) &&
                       (u_clean.low_nonzero_q == (b_q[HalfW-1:0] != '0))))
  `FV_LEMMA(StageResidues,
            !valid || ((u_clean.a_res_q == 2'(a_q % 3)) && (u_clean.b_res_q == 2'(b_q % 3)) &&
                       !u_clean.operand_err_q))
  `FV_LEMMA(StagePartials,
            !valid || ((u_clean.partial_low_q == ref_partial_low) &&
                       (u_clean.partial_high_q == ref_partial_high)))

  `FV_ASSERT(NoFalseFlag, !valid || !err)
  `FV_ASSERT(ResultValue, !valid || (result[W+1:2] == expected))
  `FV_ASSERT(ResultResidue, !valid || (result[1:0] == 2'(expected % 3)))

  // Operand flips
  dor_mul #(
    .W(W)
  ) u_flip (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .op_i    (mul_op_e'(op_i ^ op_flip_i)),
    .a_i     (a_word ^ operand_flip_i[2*W+3:W+2]),
    .b_i     (b_word ^ operand_flip_i[W+1:0]),
    .flush_i (flush_i),
    .hold_i  (hold_i),
    .valid_o (flip_valid),
    .result_o(unused_flip_result),
    .err_o   (flip_err)
  );

  `FV_ASSERT(OperandFlipFlagged, !flip_valid || flip_err)

  dor_res_check #(
    .W(W)
  ) u_result_check (
    .word_i(result ^ result_flip_i),
    .err_o (result_flip_err)
  );

  `FV_ASSERT(ResultFlipFlagged, !valid || result_flip_err)

  // A flip in either product half before the result select
  assign now_a_signed = (op_i == MUL_MULH) || (op_i == MUL_MULHSU);
  assign now_a_ext = now_a_signed ? (2 * W)'($signed(a_value_i)) : (2 * W)'(a_value_i);
  assign now_b_ext = (op_i == MUL_MULH) ? (2 * W)'($signed(b_value_i)) : (2 * W)'(b_value_i);
  assign now_product = now_a_ext * now_b_ext;

  dor_res_mul_chk #(
    .W(W)
  ) u_half_chk (
    .a_res_i      (a_word[1:0]),
    .b_res_i      (b_word[1:0]),
    .a_neg_i      (now_a_ext[2*W-1]),
    .b_neg_i      (now_b_ext[2*W-1]),
    .product_neg_i((op_i != MUL_MUL && op_i != MUL_MULHU) && now_product[2*W-1]),
    .hi_i         (now_product[2*W-1:W] ^ (half_sel_i ? half_flip_i : '0)),
    .lo_i         (now_product[W-1:0] ^ (half_sel_i ? '0 : half_flip_i)),
    .hi_res_o     (unused_hi_res),
    .lo_res_o     (unused_lo_res),
    .err_o        (half_flip_err)
  );

  `FV_ASSERT(HalfFlipFlagged, half_flip_err)

endmodule

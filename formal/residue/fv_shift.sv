// Shifter residue properties: no false flag, and every single-bit flip flagged
`include "fv_prop.svh"

module fv_shift #(
  parameter int unsigned W = 8
) (
  input logic                                    clk_i,
  input logic                                    rst_ni,
  input dor_core_pkg::shift_op_e                 op_i,
  input logic                    [        W-1:0] a_value_i,
  input logic                    [$clog2(W)-1:0] shamt_i,
  input logic                    [        W+1:0] a_flip_i,
  input logic                    [        W+1:0] result_flip_i,
  input logic                    [        W-1:0] part_flip_i,
  input logic                                    part_sel_i,
  input logic                    [          2:0] op_flip_i
);

  import dor_core_pkg::*;

  logic [W+1:0] a_word;
  logic [W+1:0] result;
  logic err;
  logic [W-1:0] expected;
  logic [W-1:0] expected_out;
  logic [W+1:0] unused_flipped_result;
  logic a_flip_err;
  logic result_flip_err;
  logic part_flip_err;
  logic [1:0] unused_res;
  logic [W+1:0] unused_op_result;
  logic op_flip_err;

  assign a_word = {a_value_i, 2'(a_value_i % 3)};

  `FV_ASSUME(OpLegal, op_i inside {SHIFT_SLL, SHIFT_SRL, SHIFT_SRA})
  `FV_ASSUME(AFlipOneHot, `FV_ONEHOT(a_flip_i))
  `FV_ASSUME(ResultFlipOneHot, `FV_ONEHOT(result_flip_i))
  `FV_ASSUME(PartFlipOneHot, `FV_ONEHOT(part_flip_i))
  `FV_ASSUME(OpFlipOneHot, `FV_ONEHOT(op_flip_i))

  dor_shifter #(
    .W(W)
  ) u_clean (
    .op_i    (op_i),
    .a_i     (a_word),
    .shamt_i (shamt_i),
    .result_o(result),
    .err_o   (err)
  );

  // Reference result and the bits that leave the word
  always_comb begin
    unique case (op_i)
      SHIFT_SLL: begin
        expected     = a_value_i << shamt_i;
        expected_out = W'({{W{1'b0}}, a_value_i} >> (W - 32'(shamt_i)));
      end
      SHIFT_SRL: begin
        expected     = a_value_i >> shamt_i;
        expected_out = W'({a_value_i, {W{1'b0}}} >> shamt_i);
      end
      default: begin
        expected     = W'($signed(a_value_i) >>> shamt_i);
        expected_out = W'({a_value_i, {W{1'b0}}} >> shamt_i);
      end
    endcase
  end

  `FV_ASSERT(NoFalseFlag, !err)
  `FV_ASSERT(ResultValue, result[W+1:2] == expected)
  `FV_ASSERT(ResultResidue, result[1:0] == 2'(expected % 3))

  dor_shifter #(
    .W(W)
  ) u_a_flip (
    .op_i    (op_i),
    .a_i     (a_word ^ a_flip_i),
    .shamt_i (shamt_i),
    .result_o(unused_flipped_result),
    .err_o   (a_flip_err)
  );

  `FV_ASSERT(AFlipFlagged, a_flip_err)

  dor_res_check #(
    .W(W)
  ) u_result_check (
    .word_i(result ^ result_flip_i),
    .err_o (result_flip_err)
  );

  `FV_ASSERT(ResultFlipFlagged, result_flip_err)

  // A flip in the shifted result or in the shifted-out bits inside the unit
  dor_res_shift_chk #(
    .W(W)
  ) u_shift_chk (
    .a_res_i     (a_word[1:0]),
    .shamt_odd_i (shamt_i[0]),
    .sign_fill_i ((op_i == SHIFT_SRA) && a_value_i[W-1]),
    .result_i    (expected ^ (part_sel_i ? '0 : part_flip_i)),
    .out_i       (expected_out ^ (part_sel_i ? part_flip_i : '0)),
    .result_res_o(unused_res),
    .err_o       (part_flip_err)
  );

  `FV_ASSERT(PartFlipFlagged, part_flip_err)

  // A flip on the operation code
  dor_shifter #(
    .W(W)
  ) u_op_flip (
    .op_i    (shift_op_e'(op_i ^ op_flip_i)),
    .a_i     (a_word),
    .shamt_i (shamt_i),
    .result_o(unused_op_result),
    .err_o   (op_flip_err)
  );

  `FV_ASSERT(OpFlipFlagged, op_flip_err)

endmodule

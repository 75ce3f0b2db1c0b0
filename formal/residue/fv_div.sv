// Divider residue properties: no false flag, and every single-bit flip flagged
`include "fv_prop.svh"

module fv_div #(
  parameter int unsigned W = 8
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            start_i,
  input dor_core_pkg::div_op_e           op_i,
  input logic                  [  W-1:0] a_value_i,
  input logic                  [  W-1:0] b_value_i,
  input logic                            flush_i,
  input logic                  [2*W+3:0] operand_flip_i,
  input logic                  [    2:0] op_flip_i,
  input logic                  [  W+1:0] result_flip_i,
  input logic                  [  W-1:0] part_flip_i,
  input logic                            part_sel_i
);

  import dor_core_pkg::*;

  localparam logic [W-1:0] MinInt = {1'b1, {(W - 1) {1'b0}}};

  logic [W+1:0] a_word;
  logic [W+1:0] b_word;
  logic busy;
  logic done;
  logic [W+1:0] result;
  logic err;
  logic flip_busy;
  logic flip_done;
  logic [W+1:0] unused_flip_result;
  logic flip_err;
  logic result_flip_err;

  div_op_e op_q;
  logic [W-1:0] a_q;
  logic [W-1:0] b_q;
  logic [W-1:0] expected;

  logic now_signed;
  logic [W-1:0] a_magnitude;
  logic [W-1:0] b_magnitude;
  logic [W-1:0] quotient_magnitude;
  logic [W-1:0] remainder_magnitude;
  logic part_flip_err;
  logic [1:0] unused_q_res;
  logic [1:0] unused_r_res;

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

  `FV_ASSUME(StartWhenIdle, !start_i || (!busy && !done))
  // Legal codes only. The flipped copy takes one flip of an operand or of the code.
  `FV_ASSUME(OpLegal, !(^op_i))
  `FV_ASSUME(OperandFlipOneHot, `FV_ONEHOT({operand_flip_i, op_flip_i}))
  `FV_ASSUME(ResultFlipOneHot, `FV_ONEHOT(result_flip_i))
  `FV_ASSUME(PartFlipOneHot, `FV_ONEHOT(part_flip_i))

  dor_div #(
    .W(W)
  ) u_clean (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (start_i),
    .op_i    (op_i),
    .a_i     (a_word),
    .b_i     (b_word),
    .flush_i (flush_i),
    .busy_o  (busy),
    .done_o  (done),
    .result_o(result),
    .err_o   (err)
  );

  // Reference on the operands of the running division
  always_ff @(posedge clk_i) begin
    if (start_i && !busy && !done && !flush_i) begin
      op_q <= op_i;
      a_q  <= a_value_i;
      b_q  <= b_value_i;
    end
  end

  always_comb begin
    unique case (op_q)
      DIV_DIVU: expected = (b_q == '0) ? '1 : (a_q / b_q);
      DIV_REMU: expected = (b_q == '0) ? a_q : (a_q % b_q);
      DIV_DIV: begin
        if (b_q == '0) begin
          expected = '1;
        end else if ((a_q == MinInt) && (b_q == '1)) begin
          expected = MinInt;
        end else begin
          expected = W'($signed(a_q) / $signed(b_q));
        end
      end
      default: begin
        if (b_q == '0) begin
          expected = a_q;
        end else if ((a_q == MinInt) && (b_q == '1)) begin
          expected = '0;
        end else begin
          expected = W'($signed(a_q) % $signed(b_q));
        end
      end
    endcase
  end

  `FV_ASSERT(NoFalseFlag, !done || !err)
  `FV_ASSERT(ResultValue, !done || (result[W+1:2] == expected))
  `FV_ASSERT(ResultResidue, !done || (result[1:0] == 2'(expected % 3)))

  // Operand flips
  dor_div #(
    .W(W)
  ) u_flip (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (start_i),
    .op_i    (div_op_e'(op_i ^ op_flip_i)),
    .a_i     (a_word ^ operand_flip_i[2*W+3:W+2]),
    .b_i     (b_word ^ operand_flip_i[W+1:0]),
    .flush_i (flush_i),
    .busy_o  (flip_busy),
    .done_o  (flip_done),
    .result_o(unused_flip_result),
    .err_o   (flip_err)
  );

  `FV_ASSERT(OperandFlipFlagged, !flip_done || flip_err)
  `FV_ASSERT(LockstepControl, (flip_busy == busy) && (flip_done == done))

  dor_res_check #(
    .W(W)
  ) u_result_check (
    .word_i(result ^ result_flip_i),
    .err_o (result_flip_err)
  );

  `FV_ASSERT(ResultFlipFlagged, !done || result_flip_err)

  // A flip in the quotient or remainder magnitude before the sign fix-up
  assign now_signed = (op_i == DIV_DIV) || (op_i == DIV_REM);
  assign a_magnitude = (now_signed && a_value_i[W-1]) ? -a_value_i : a_value_i;
  assign b_magnitude = (now_signed && b_value_i[W-1]) ? -b_value_i : b_value_i;
  assign quotient_magnitude = (b_magnitude == '0) ? '1 : (a_magnitude / b_magnitude);
  assign remainder_magnitude = (b_magnitude == '0) ? a_magnitude : (a_magnitude % b_magnitude);

  dor_res_div_chk #(
    .W(W)
  ) u_part_chk (
    .dividend_res_i (2'(a_magnitude % 3)),
    .divisor_res_i  (2'(b_magnitude % 3)),
    .quotient_i     (quotient_magnitude ^ (part_sel_i ? '0 : part_flip_i)),
    .remainder_i    (remainder_magnitude ^ (part_sel_i ? part_flip_i : '0)),
    .digit_sum_i    (2'(quotient_magnitude % 3)),
    .quotient_res_o (unused_q_res),
    .remainder_res_o(unused_r_res),
    .err_o          (part_flip_err)
  );

  `FV_ASSERT(PartFlipFlagged, part_flip_err)

endmodule

// Integer ALU with mod-3 residue checking. We run the adder, the subtractor and all three
// logic forms on every operation and check each of them, so a fault anywhere in the unit is
// flagged whatever the opcode. Compares and SLT/SLTU come from the checked subtractor, and
// the result leaves with its predicted residue. The operation codes have even parity, so a
// fault on the operation input that would pick another checked result is flagged as well.
`include "dor_assert.svh"

module dor_alu #(
  parameter int unsigned W = 32
) (
  input  dor_core_pkg::alu_op_e         op_i,
  input  logic                  [W+1:0] a_i,
  input  logic                  [W+1:0] b_i,
  output logic                  [W+1:0] result_o,
  output dor_core_pkg::cmp_t            cmp_o,
  output logic                          err_o
);

  import dor_core_pkg::*;
  import dor_res_pkg::*;

  localparam int unsigned ResW = dor_pkg::ResW;

  logic [W-1:0] a_value;
  logic [W-1:0] b_value;
  dor_pkg::res_t a_res;
  dor_pkg::res_t b_res;

  logic a_err;
  logic b_err;
  logic op_err;

  logic [W-1:0] sum;
  logic unused_sum_carry;
  dor_pkg::res_t sum_res;
  logic add_err;

  logic [W-1:0] diff;
  logic diff_carry;
  dor_pkg::res_t diff_res;
  logic sub_err;

  logic [W-1:0] xor_value;
  logic [W-1:0] and_value;
  logic [W-1:0] or_value;
  dor_pkg::res_t xor_res;
  dor_pkg::res_t and_res;
  dor_pkg::res_t or_res;
  logic logic_err;

  assign a_value = a_i[W+1:ResW];
  assign a_res   = a_i[ResW-1:0];
  assign b_value = b_i[W+1:ResW];
  assign b_res   = b_i[ResW-1:0];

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

  // Operation code check
  assign op_err = ^op_i;

  // Adder and subtractor
  dor_res_addsub #(
    .W(W)
  ) u_adder (
    .a_value_i(a_value),
    .a_res_i  (a_res),
    .b_value_i(b_value),
    .b_res_i  (b_res),
    .sub_i    (1'b0),
    .sum_o    (sum),
    .carry_o  (unused_sum_carry),
    .sum_res_o(sum_res),
    .err_o    (add_err)
  );

  dor_res_addsub #(
    .W(W)
  ) u_subtractor (
    .a_value_i(a_value),
    .a_res_i  (a_res),
    .b_value_i(b_value),
    .b_res_i  (b_res),
    .sub_i    (1'b1),
    .sum_o    (diff),
    .carry_o  (diff_carry),
    .sum_res_o(diff_res),
    .err_o    (sub_err)
  );

  // Logic forms
  assign xor_value = a_value ^ b_value;
  assign and_value = a_value & b_value;
  assign or_value  = a_value | b_value;

  dor_res_logic_chk #(
    .W(W)
  ) u_logic_chk (
    .a_res_i  (a_res),
    .b_res_i  (b_res),
    .xor_i    (xor_value),
    .and_i    (and_value),
    .or_i     (or_value),
    .xor_res_o(xor_res),
    .and_res_o(and_res),
    .or_res_o (or_res),
    .err_o    (logic_err)
  );

  // Compares from the subtractor
  assign cmp_o.eq  = (diff == '0);
  assign cmp_o.ltu = ~diff_carry;
  assign cmp_o.lt  = (a_value[W-1] != b_value[W-1]) ? a_value[W-1] : diff[W-1];

  // Result select
  always_comb begin
    unique case (op_i)
      ALU_ADD:    result_o = {sum, sum_res};
      ALU_SUB:    result_o = {diff, diff_res};
      ALU_XOR:    result_o = {xor_value, xor_res};
      ALU_OR:     result_o = {or_value, or_res};
      ALU_AND:    result_o = {and_value, and_res};
      ALU_SLT:    result_o = {{(W - 1) {1'b0}}, cmp_o.lt, res_of_bit(cmp_o.lt)};
      ALU_SLTU:   result_o = {{(W - 1) {1'b0}}, cmp_o.ltu, res_of_bit(cmp_o.ltu)};
      ALU_PASS_B: result_o = b_i;
      default:    result_o = '0;
    endcase
  end

  // Operand a is not used by PASS_B, so its residue is not checked there
  always_comb begin
    if (op_i == ALU_PASS_B) begin
      err_o = b_err;
    end else begin
      err_o = a_err | b_err | add_err | sub_err | logic_err | op_err;
    end
  end

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)

`ifndef SYNTHESIS
  always_comb begin
    assert (err_o || (result_o[ResW-1:0] != ResIllegal) || $isunknown({a_i, b_i, op_i}))
    else $error("%m: illegal result residue without a flag");
  end
`endif

endmodule

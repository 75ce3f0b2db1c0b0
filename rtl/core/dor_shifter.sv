// Barrel shifter with mod-3 residue checking. One right shifter over three words serves all
// three shifts, and a left shift runs on the bit-reversed operand. The bits that fall off the
// end are kept, so the unit can check that a times 2^s equals the result plus the
// shifted-out bits, modulo 3. The operation code has even parity, and an odd code is flagged.
`include "dor_assert.svh"

module dor_shifter #(
  parameter int unsigned W = 32
) (
  input  dor_core_pkg::shift_op_e                 op_i,
  input  logic                    [        W+1:0] a_i,
  input  logic                    [$clog2(W)-1:0] shamt_i,
  output logic                    [        W+1:0] result_o,
  output logic                                    err_o
);

  import dor_core_pkg::*;

  localparam int unsigned ResW = dor_pkg::ResW;

  logic [W-1:0] a_value;
  dor_pkg::res_t a_res;
  logic a_err;
  logic op_err;

  logic left;
  logic sign_fill;
  logic [W-1:0] a_reversed;
  logic [3*W-1:0] wide;
  logic [3*W-1:0] shifted;
  logic [W-1:0] upper;
  logic [W-1:0] lower;
  logic [W-1:0] upper_reversed;
  logic [W-1:0] lower_reversed;
  logic unused_spill;

  logic [W-1:0] result_value;
  logic [W-1:0] out_value;
  dor_pkg::res_t result_res;
  logic relation_err;

  assign a_value = a_i[W+1:ResW];
  assign a_res   = a_i[ResW-1:0];

  dor_res_check #(
    .W(W)
  ) u_a_check (
    .word_i(a_i),
    .err_o (a_err)
  );

  assign op_err    = ^op_i;
  assign left      = (op_i == SHIFT_SLL);
  assign sign_fill = (op_i == SHIFT_SRA) & a_value[W-1];

  // Shared right shifter
  always_comb begin
    for (int i = 0; i < W; i++) begin
      a_reversed[i] = a_value[W-1-i];
    end
  end

  assign wide = left ? {{W{1'b0}}, a_reversed, {W{1'b0}}} : {{W{sign_fill}}, a_value, {W{1'b0}}};
  assign shifted = wide >> shamt_i;
  assign upper = shifted[2*W-1:W];
  assign lower = shifted[W-1:0];
  assign unused_spill = ^shifted[3*W-1:2*W];

  always_comb begin
    for (int i = 0; i < W; i++) begin
      upper_reversed[i] = upper[W-1-i];
      lower_reversed[i] = lower[W-1-i];
    end
  end

  // Left: {out, result} = a << s. Right: {result, out} = {a, 0} >> s.
  assign result_value = left ? upper_reversed : upper;
  assign out_value    = left ? lower_reversed : lower;

  dor_res_shift_chk #(
    .W(W)
  ) u_chk (
    .a_res_i     (a_res),
    .shamt_odd_i (shamt_i[0]),
    .sign_fill_i (sign_fill),
    .result_i    (result_value),
    .out_i       (out_value),
    .result_res_o(result_res),
    .err_o       (relation_err)
  );

  assign result_o = {result_value, result_res};
  assign err_o    = a_err | relation_err | op_err;

  `DOR_ASSERT_INIT(WidthPow2, (W % 2 == 0) && ((1 << $clog2(W)) == W))

endmodule

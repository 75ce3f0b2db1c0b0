// Mod-3 residue of a W-bit value
`include "dor_assert.svh"

module dor_res_gen #(
  parameter int unsigned W = 32
) (
  input  logic [W-1:0] value_i,
  output logic [  1:0] residue_o
);

  import dor_res_pkg::*;

  localparam int unsigned Digits = W / 2;
  localparam int unsigned Levels = $clog2(Digits);
  localparam int unsigned Leaves = 1 << Levels;

  // Adder tree over the base-4 digits, since 4 is 1 mod 3
  dor_pkg::res_t node[2*Leaves];

  always_comb begin
    node[0] = ResZero;
    for (int i = 0; i < Leaves; i++) begin
      node[Leaves+i] = (i < Digits) ? res_of_digit(value_i[2*i+:2]) : ResZero;
    end
    for (int i = Leaves - 1; i >= 1; i--) begin
      node[i] = res_add(node[2*i], node[2*i+1]);
    end
  end

  assign residue_o = node[1];

  `DOR_ASSERT_INIT(WidthEven, (W % 2 == 0) && (W >= 4))

`ifndef SYNTHESIS
  always_comb begin
    assert (residue_o != ResIllegal || $isunknown(value_i))
    else $error("%m: generated residue is illegal");
  end
`endif

endmodule

// Stored-residue check of a register operand
`include "dor_assert.svh"

module dor_res_check #(
  parameter int unsigned W = 32
) (
  input  logic [W+1:0] word_i,
  output logic         err_o
);

  import dor_res_pkg::*;

  localparam int unsigned ResW = dor_pkg::ResW;

  logic [W-1:0] value;
  dor_pkg::res_t stored;
  dor_pkg::res_t computed;

  assign value  = word_i[W+1:ResW];
  assign stored = word_i[ResW-1:0];

  dor_res_gen #(
    .W(W)
  ) u_gen (
    .value_i  (value),
    .residue_o(computed)
  );

  // The generator never yields 2'b11, so the compare also flags the illegal code
  assign err_o = (stored != computed);

  `DOR_ASSERT_INIT(WidthEven, W % 2 == 0)

`ifndef SYNTHESIS
  always_comb begin
    assert (!(stored == ResIllegal && !err_o) || $isunknown(word_i))
    else $error("%m: illegal residue passed the check");
  end
`endif

endmodule

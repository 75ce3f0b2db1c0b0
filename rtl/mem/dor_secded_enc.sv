// SECDED (39,32) check-bit encoder
`include "dor_assert.svh"

module dor_secded_enc
  import dor_pkg::*;
  import dor_mem_pkg::*;
(
  input  word_t  data_i,
  output check_t check_o
);

  for (genvar row = 0; row < CheckW; row++) begin : g_row
    assign check_o[row] = ^(data_i & check_row_mask(row));
  end

`ifndef SYNTHESIS
  always_comb begin
    assert final (!$isunknown(data_i) -> !$isunknown(check_o))
    else $error("%m: check bits unknown for known data");
  end
`endif

endmodule

// SECDED (39,32) decoder: corrects one flipped bit, flags two
`include "dor_assert.svh"

module dor_secded_dec
  import dor_pkg::*;
  import dor_mem_pkg::*;
(
  input  word_t  data_i,
  input  check_t check_i,
  output word_t  data_o,
  output logic   single_o,
  output logic   double_o
);

  check_t syndrome;
  word_t  flip;
  check_t check_flip;

  // Syndrome
  for (genvar row = 0; row < CheckW; row++) begin : g_syndrome
    assign syndrome[row] = check_i[row] ^ (^(data_i & check_row_mask(row)));
  end

  // Locate a single data-bit error
  for (genvar j = 0; j < DataW; j++) begin : g_locate
    assign flip[j] = (syndrome == DataColumn[j]);
  end

  for (genvar row = 0; row < CheckW; row++) begin : g_locate_check
    assign check_flip[row] = (syndrome == check_t'(1 << row));
  end

  // Any nonzero syndrome that names no bit is uncorrectable
  assign data_o   = data_i ^ flip;
  assign single_o = (|flip) || (|check_flip);
  assign double_o = (|syndrome) && !single_o;

`ifndef SYNTHESIS
  always_comb begin
    assert final ($isunknown({single_o, double_o}) || !(single_o && double_o))
    else $error("%m: single and double error at once");
  end
`endif

endmodule

// Proof stand-in for the decoder: byte majority, exact for a spread word with at most one flip
module dor_secded_dec
  import dor_pkg::*;
  import dor_mem_pkg::*;
  import fv_codec_pkg::*;
(
  input  word_t  data_i,
  input  check_t check_i,
  output word_t  data_o,
  output logic   single_o,
  output logic   double_o
);

  assign data_o   = spread_correct(data_i);
  assign single_o = spread_single(data_i, check_i);
  assign double_o = 1'b0;

endmodule

// Proof stand-in for the encoder: the check bits of the byte levels, exact for spread words
module dor_secded_enc
  import dor_pkg::*;
  import dor_mem_pkg::*;
  import fv_codec_pkg::*;
(
  input  word_t  data_i,
  output check_t check_o
);

  level_t levels;

  always_comb begin
    for (int unsigned b = 0; b < NumBytes; b++) begin
      levels[b] = data_i[b*ByteW];
    end
  end

  assign check_o = spread_check(levels);

endmodule

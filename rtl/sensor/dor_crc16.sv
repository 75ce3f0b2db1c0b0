// CRC-16/CCITT update by one byte, MSB first, no reflection
`include "dor_assert.svh"

module dor_crc16
  import dor_periph_pkg::*;
(
  input  crc16_t crc_i,
  input  byte_t  data_i,
  output crc16_t crc_o
);

  always_comb begin
    crc_o = crc_i;
    for (int i = ByteW - 1; i >= 0; i--) begin
      if (crc_o[Crc16W-1] ^ data_i[i]) begin
        crc_o = (crc_o << 1) ^ Crc16Poly;
      end else begin
        crc_o = crc_o << 1;
      end
    end
  end

`ifndef SYNTHESIS
  // A zero byte into a zero remainder stays zero
  always_comb begin
    if (crc_i == '0 && data_i == '0) begin
      assert (crc_o == '0)
      else $error("%m: CRC of zero is not zero");
    end
  end
`endif

endmodule

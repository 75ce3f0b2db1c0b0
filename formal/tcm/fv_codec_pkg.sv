// Spread-byte form of the SECDED code that the TCM proof uses in place of the full codec
package fv_codec_pkg;

  import dor_pkg::*;
  import dor_mem_pkg::*;

  localparam int unsigned NumBytes = XLEN / 8;
  localparam int unsigned ByteW = 8;

  typedef logic [NumBytes-1:0] level_t;

  // Every byte all zeros or all ones
  function automatic word_t spread_bytes(level_t levels);
    word_t data;
    for (int unsigned b = 0; b < NumBytes; b++) begin
      data[b*ByteW+:ByteW] = {ByteW{levels[b]}};
    end
    return data;
  endfunction

  // Majority of each byte, exact when at most one bit of the word is flipped
  function automatic level_t byte_levels(word_t data);
    level_t levels;
    for (int unsigned b = 0; b < NumBytes; b++) begin
      levels[b] = ($countones(data[b*ByteW+:ByteW]) > (ByteW / 2));
    end
    return levels;
  endfunction

  // Check bits of a spread word: a byte of ones adds the parity of its mask bits
  function automatic check_t spread_check(level_t levels);
    check_t check;
    for (int unsigned row = 0; row < CheckW; row++) begin
      word_t mask;
      mask = check_row_mask(row);
      check[row] = 1'b0;
      for (int unsigned b = 0; b < NumBytes; b++) begin
        check[row] ^= levels[b] && (^mask[b*ByteW+:ByteW]);
      end
    end
    return check;
  endfunction

  // Decoder of the stand-in: corrected word and whether a bit was flipped
  function automatic word_t spread_correct(word_t data);
    return spread_bytes(byte_levels(data));
  endfunction

  function automatic logic spread_single(word_t data, check_t check);
    return (spread_correct(data) != data) || (check != spread_check(byte_levels(data)));
  endfunction

endpackage

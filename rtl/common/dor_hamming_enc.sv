// Extended Hamming SECDED check bits for a data word of any width
`include "dor_assert.svh"

module dor_hamming_enc #(
  parameter int unsigned DataW  = 33,
  parameter int unsigned CheckW = 7
) (
  input  logic [ DataW-1:0] data_i,
  output logic [CheckW-1:0] check_o
);

  localparam int unsigned HammingW = CheckW - 1;

  // Codeword position of a data bit: every position from 3 up that is not a power of two
  function automatic int unsigned position(int unsigned index);
    int unsigned found;
    int unsigned seen;
    found = 0;
    seen  = 0;
    for (int unsigned candidate = 3; candidate < 2 * DataW + 8; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        if (seen == index) begin
          found = candidate;
        end
        seen++;
      end
    end
    return found;
  endfunction

  // Data bits of each check bit. The last check bit is the parity of the whole codeword, which
  // comes to the data bits whose position has an even number of ones.
  function automatic logic [DataW-1:0] row_mask(int unsigned row);
    logic [DataW-1:0] mask;
    for (int unsigned j = 0; j < DataW; j++) begin
      if (row < HammingW) begin
        mask[j] = ((position(j) >> row) & 1) != 0;
      end else begin
        mask[j] = ($countones(position(j)) % 2) == 0;
      end
    end
    return mask;
  endfunction

  function automatic int unsigned hamming_width(int unsigned data_w);
    int unsigned width;
    width = 0;
    for (int unsigned bits = 31; bits > 0; bits--) begin
      if ((1 << bits) >= data_w + bits + 1) begin
        width = bits;
      end
    end
    return width;
  endfunction

  // Masks fixed at elaboration, so no simulator evaluates the search above at run time
  typedef logic [CheckW-1:0][DataW-1:0] mask_table_t;

  function automatic mask_table_t mask_table();
    mask_table_t table_value;
    for (int unsigned row = 0; row < CheckW; row++) begin
      table_value[row] = row_mask(row);
    end
    return table_value;
  endfunction

  localparam mask_table_t RowMask = mask_table();

  for (genvar row = 0; row < CheckW; row++) begin : g_row
    assign check_o[row] = ^(data_i & RowMask[row]);
  end

  `DOR_ASSERT_INIT(CheckWidthFits, CheckW == hamming_width(DataW) + 1)

`ifndef SYNTHESIS
  always_comb begin
    assert final (!$isunknown(data_i) -> !$isunknown(check_o))
    else $error("%m: check bits unknown for known data");
  end
`endif

endmodule

// Extended Hamming SECDED decoder for a data word of any width: corrects one flipped bit and
// flags two. We recompute the check bits of the data as read, and their difference from the
// stored ones (the syndrome) names the position of a single flip. An even number of flips leaves
// the overall parity intact with a nonzero syndrome, which is the double error.
`include "dor_assert.svh"

module dor_hamming_dec #(
  parameter int unsigned DataW  = 33,
  parameter int unsigned CheckW = 7
) (
  input  logic [ DataW-1:0] data_i,
  input  logic [CheckW-1:0] check_i,
  output logic [ DataW-1:0] data_o,
  output logic              single_o,
  output logic              double_o
);

  localparam int unsigned HammingW = CheckW - 1;

  // Codeword position of a data bit, as in the encoder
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

  // Syndrome
  logic [  CheckW-1:0] expected;
  logic [  CheckW-1:0] syndrome;
  logic [HammingW-1:0] locate;
  logic                odd_flips;

  dor_hamming_enc #(
    .DataW (DataW),
    .CheckW(CheckW)
  ) u_enc (
    .data_i (data_i),
    .check_o(expected)
  );

  assign syndrome  = check_i ^ expected;
  assign locate    = syndrome[HammingW-1:0];
  assign odd_flips = ^{data_i, check_i};

  // A single flip names a data bit, a check bit (a power of two) or the overall parity bit (zero).
  // A position beyond the shortened codeword can only come from three or more flips.
  logic [DataW-1:0] flip;
  logic             check_named;

  // Positions fixed at elaboration, like the encoder's masks
  typedef logic [DataW-1:0][HammingW-1:0] position_table_t;

  function automatic position_table_t position_table();
    position_table_t table_value;
    for (int unsigned j = 0; j < DataW; j++) begin
      table_value[j] = HammingW'(position(j));
    end
    return table_value;
  endfunction

  localparam position_table_t Position = position_table();

  for (genvar j = 0; j < DataW; j++) begin : g_locate
    assign flip[j] = odd_flips && (locate == Position[j]);
  end

  assign check_named = (locate & (locate - 1'b1)) == '0;

  assign data_o = data_i ^ flip;
  assign single_o = odd_flips && ((|flip) || check_named);
  assign double_o = (|syndrome) && !single_o;

  `DOR_ASSERT_INIT(CheckWidthAtLeastThree, CheckW >= 3)

`ifndef SYNTHESIS
  always_comb begin
    assert final ($isunknown({single_o, double_o}) || !(single_o && double_o))
    else $error("%m: single and double error at once");
  end
`endif

endmodule

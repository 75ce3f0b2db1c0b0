// The shipped encoder and decoder agree with the proof stand-ins on every spread word with at
// most one flipped bit
module fv_codec
  import dor_pkg::*;
  import dor_mem_pkg::*;
  import fv_codec_pkg::*;
(
  input level_t       levels_i,
  input logic   [5:0] flip_i
);

  word_t        data;
  check_t       check;
  stored_word_t stored;
  logic         flipped;
  word_t        decoded;
  logic         single;
  logic         double;

  assign data = spread_bytes(levels_i);

  dor_secded_enc u_enc (
    .data_i (data),
    .check_o(check)
  );

  assign flipped = (flip_i < 6'(StoredW));
  assign stored  = {check, data} ^ (flipped ? (StoredW'(1) << flip_i) : '0);

  dor_secded_dec u_dec (
    .data_i  (stored.data),
    .check_i (stored.check),
    .data_o  (decoded),
    .single_o(single),
    .double_o(double)
  );

  always_comb begin
    a_encoder : assert (check == spread_check(levels_i));
    a_decoder : assert ((decoded == data) && (decoded == spread_correct(stored.data)));
    a_single : assert ((single == flipped) && (single == spread_single(stored.data, stored.check)));
    a_no_double : assert (!double);
  end

endmodule

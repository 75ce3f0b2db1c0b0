// Background scrub address generator: one read request every period cycles
`include "dor_assert.svh"

module dor_scrubber #(
  parameter int unsigned Words = 16384,
  parameter int unsigned PeriodW = 16,
  localparam int unsigned WordAddrW = $clog2(Words)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [  PeriodW-1:0] period_i,
  input  logic                 grant_i,
  output logic                 req_o,
  output logic [WordAddrW-1:0] word_o,
  output logic                 tmr_mismatch_o
);

  localparam logic [WordAddrW-1:0] LastWord = WordAddrW'(Words - 1);

  logic [PeriodW-1:0] count_d;
  logic [PeriodW-1:0] count_q;
  logic [WordAddrW-1:0] word_d;
  logic [WordAddrW-1:0] word_q;
  logic enabled;

  assign enabled = (period_i != '0);
  assign req_o   = enabled && (count_q >= period_i);
  assign word_o  = word_q;

  // Interval counter
  always_comb begin
    count_d = count_q;
    word_d  = word_q;
    if (grant_i) begin
      count_d = PeriodW'(1);
      word_d  = (word_q == LastWord) ? '0 : word_q + 1'b1;
    end else if (enabled && (count_q < period_i)) begin
      count_d = count_q + 1'b1;
    end
  end

  // A flipped position would skip part of the array for a whole pass, so it is triplicated. A
  // flipped interval count only moves the next read by at most one period.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  dor_tmr_reg #(
    .Width     (WordAddrW),
    .ResetValue('0)
  ) u_word (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (word_d),
    .q_o       (word_q),
    .mismatch_o(tmr_mismatch_o)
  );

  `DOR_ASSERT(a_grant_only_on_request, grant_i |-> req_o)
  // A new period can take back a waiting request in the cycle it arrives
  `DOR_ASSERT(a_request_held, req_o && !grant_i ##1 $stable(period_i) |-> req_o)
  `DOR_ASSERT_KNOWN(a_request_known, req_o)

endmodule

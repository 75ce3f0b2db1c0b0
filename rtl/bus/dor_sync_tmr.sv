// Three two-flop synchronizers of one input and their majority
module dor_sync_tmr #(
  parameter int unsigned             Width      = 1,
  parameter logic        [Width-1:0] ResetValue = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [Width-1:0] d_i,
  output logic [Width-1:0] q_o
);

  localparam int unsigned Copies = 3;

  logic [Copies-1:0][Width-1:0] chain;

  for (genvar c = 0; c < Copies; c++) begin : g_chain
    dor_sync #(
      .Width     (Width),
      .ResetValue(ResetValue)
    ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (chain[c])
    );
  end

  // A change of the input that the chains catch one edge apart still gives one change here,
  // because each chain moves once and the vote follows the second. For the same reason the
  // chains report no mismatch, unlike dor_tmr_reg: they can differ for a cycle with no upset.
  assign q_o = (chain[0] & chain[1]) | (chain[0] & chain[2]) | (chain[1] & chain[2]);

endmodule

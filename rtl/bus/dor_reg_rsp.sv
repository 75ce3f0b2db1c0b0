// One-cycle response stage shared by the register blocks
`include "dor_assert.svh"

module dor_reg_rsp
  import dor_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  logic     valid_i,
  input  logic     write_i,
  input  word_t    rdata_i,
  input  logic     err_i,
  output reg_rsp_t rsp_o
);

  reg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= valid_i;
      rsp_q.err   <= valid_i && err_i;
      rsp_q.rdata <= (valid_i && !write_i) ? rdata_i : '0;
    end
  end

  assign rsp_o = rsp_q;

  `DOR_ASSERT(ResponseNextCycle, valid_i |=> rsp_o.valid)
  `DOR_ASSERT(NoResponseUnasked, !valid_i |=> !rsp_o.valid)

endmodule

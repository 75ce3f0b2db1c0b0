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
  output reg_rsp_t rsp_o,
  output logic     tmr_mismatch_o
);

  reg_rsp_t rsp_q;
  reg_rsp_t rsp_d;

  assign rsp_d.valid = valid_i;
  assign rsp_d.err   = valid_i && err_i;
  assign rsp_d.rdata = (valid_i && !write_i) ? rdata_i : '0;

  // Triplicated, because read data reaches both cores alike and no compare sees its upset. The
  // data can hold unknown bytes of an unwritten RAM, so the copies carry no known-value check.
  dor_tmr_reg #(
    .Width     ($bits(reg_rsp_t)),
    .ResetValue('0),
    .CheckKnown(1'b0)
  ) u_rsp (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (rsp_d),
    .q_o       (rsp_q),
    .mismatch_o(tmr_mismatch_o)
  );

  assign rsp_o = rsp_q;

  `DOR_ASSERT(ResponseNextCycle, valid_i |=> rsp_o.valid)
  `DOR_ASSERT(NoResponseUnasked, !valid_i |=> !rsp_o.valid)

endmodule

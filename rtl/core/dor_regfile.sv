// Register file: 31 words of value and residue, two reads, one write
// The injection port flips one bit of a stored entry so the operand checks can be exercised.
`include "dor_assert.svh"

module dor_regfile (
  input  logic                                                           clk_i,
  input  logic                                                           rst_ni,
  input  dor_pkg::reg_addr_t                                             raddr_a_i,
  output dor_pkg::rword_t                                                rdata_a_o,
  input  dor_pkg::reg_addr_t                                             raddr_b_i,
  output dor_pkg::rword_t                                                rdata_b_o,
  input  logic                                                           we_i,
  input  dor_pkg::reg_addr_t                                             waddr_i,
  input  dor_pkg::rword_t                                                wdata_i,
  input  logic                                                           restore_i,
  input  logic               [dor_pkg::NumRegs-1:1][dor_pkg::RWordW-1:0] restore_regs_i,
  input  logic                                                           flip_i,
  input  dor_pkg::reg_addr_t                                             flip_reg_i,
  input  logic               [                 5:0]                      flip_bit_i
);

  import dor_pkg::*;

  logic [NumRegs-1:1][RWordW-1:0] regs_q;
  logic [NumRegs-1:1][RWordW-1:0] regs_d;
  logic [NumRegs-1:0][RWordW-1:0] read_view;
  logic [RWordW-1:0] flip_mask;

  assign flip_mask = (32'(flip_bit_i) < RWordW) ? (RWordW'(1) << flip_bit_i) : '0;

  always_comb begin
    for (int i = 1; i < NumRegs; i++) begin
      regs_d[i] = regs_q[i];
      if (restore_i) begin
        regs_d[i] = restore_regs_i[i];
      end else if (we_i && (waddr_i == reg_addr_t'(i))) begin
        regs_d[i] = wdata_i;
      end
      if (flip_i && (flip_reg_i == reg_addr_t'(i))) begin
        regs_d[i] = regs_d[i] ^ flip_mask;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else begin
      regs_q <= regs_d;
    end
  end

  // x0 reads as zero with residue zero
  assign read_view = {regs_q, RWordW'(0)};
  assign rdata_a_o = rword_t'(read_view[raddr_a_i]);
  assign rdata_b_o = rword_t'(read_view[raddr_b_i]);

  `DOR_ASSERT(NoWriteDuringRestore, !(restore_i && we_i))
  `DOR_ASSERT_KNOWN(WriteKnown, we_i)

endmodule

// Power-on reset synchronizer and the registered core-complex reset.
// Both are built three times and voted, because a single upset of a last stage would otherwise
// reset the whole block or the core complex for a cycle. Each power-on chain is a two-flop
// synchronizer that the pin clears and that loads 1, so an upset copy heals within two edges.
// The core-complex stage loads the voted power-on reset and the request every cycle.
// Unlike dor_tmr_reg, the copies report no mismatch, because the power-on chains can differ
// for a cycle when the pin is released near a clock edge.
`include "dor_assert.svh"

module dor_rst_gen (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic core_reset_req_i,
  output logic por_rst_no,
  output logic core_rst_no
);

  localparam int unsigned Copies = 3;

  // Power-on reset, asserted at once and released on the second edge
  logic [Copies-1:0] por_copy_n;

  for (genvar c = 0; c < Copies; c++) begin : g_por
    dor_sync #(
      .Width     (1),
      .ResetValue(1'b0)
    ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (por_copy_n[c])
    );
  end

  dor_rst_vote u_por_vote (
    .rst_a_ni(por_copy_n[0]),
    .rst_b_ni(por_copy_n[1]),
    .rst_c_ni(por_copy_n[2]),
    .rst_no  (por_rst_no)
  );

  // Core complex reset. Three plain flops rather than a dor_tmr_reg: every copy loads the
  // request each cycle, so none needs the majority feedback, and the reset net must take the
  // vote of the wrapper, not the register's own.
  logic core_rst_d;
  (* keep *)logic core_rst_a_q;
  (* keep *)logic core_rst_b_q;
  (* keep *)logic core_rst_c_q;

  assign core_rst_d = por_rst_no && !core_reset_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rst_a_q <= 1'b0;
      core_rst_b_q <= 1'b0;
      core_rst_c_q <= 1'b0;
    end else begin
      core_rst_a_q <= core_rst_d;
      core_rst_b_q <= core_rst_d;
      core_rst_c_q <= core_rst_d;
    end
  end

  dor_rst_vote u_core_vote (
    .rst_a_ni(core_rst_a_q),
    .rst_b_ni(core_rst_b_q),
    .rst_c_ni(core_rst_c_q),
    .rst_no  (core_rst_no)
  );

  // The core complex is never out of reset while the rest is still in it
  `DOR_ASSERT(CoreResetFollowsPor, !por_rst_no |-> !core_rst_no, clk_i, rst_ni)
  `DOR_ASSERT(CoreResetOnRequest, core_reset_req_i |=> !core_rst_no, clk_i, rst_ni)

endmodule

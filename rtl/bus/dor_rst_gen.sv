// Power-on reset synchronizer and the registered core-complex reset
`include "dor_assert.svh"

module dor_rst_gen (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic core_reset_req_i,
  output logic por_rst_no,
  output logic core_rst_no
);

  // Power-on reset, asserted at once and released on the second edge
  logic por_meta_q;
  logic por_sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      por_meta_q <= 1'b0;
      por_sync_q <= 1'b0;
    end else begin
      por_meta_q <= 1'b1;
      por_sync_q <= por_meta_q;
    end
  end

  assign por_rst_no = por_sync_q;

  // Core complex reset
  logic core_rst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rst_q <= 1'b0;
    end else begin
      core_rst_q <= por_sync_q && !core_reset_req_i;
    end
  end

  assign core_rst_no = core_rst_q;

  // The core complex is never out of reset while the rest is still in it
  `DOR_ASSERT(CoreResetFollowsPor, !por_rst_no |-> !core_rst_no, clk_i, rst_ni)
  `DOR_ASSERT(CoreResetOnRequest, core_reset_req_i |=> !core_rst_no, clk_i, rst_ni)

endmodule

// Miter of the core and its planted-bug copy
module fv_miter_core
  import dor_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       fetch_ready_i,
  input fetch_rsp_t fetch_rsp_i,
  input logic       dreq_ready_i,
  input drsp_t      drsp_i,
  input logic       stall_i,
  input logic       flush_i,
  input restore_t   restore_i,
  input logic       restart_i,
  input irq_req_t   irq_i,
  input logic       all_verified_i,
  input logic       drained_i,
  input core_inj_t  inj_i
);

  localparam int unsigned NumCopies = 2;

  fetch_req_t fetch_req[NumCopies];
  dreq_t      dreq     [NumCopies];
  kill_t      kill     [NumCopies];
  retire_t    retire   [NumCopies];
  csr_state_t csr      [NumCopies];
  logic       sync_wait[NumCopies];

  dor_core u_gold (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fetch_req_o   (fetch_req[0]),
    .fetch_ready_i (fetch_ready_i),
    .fetch_rsp_i   (fetch_rsp_i),
    .dreq_o        (dreq[0]),
    .dreq_ready_i  (dreq_ready_i),
    .drsp_i        (drsp_i),
    .kill_o        (kill[0]),
    .retire_o      (retire[0]),
    .csr_o         (csr[0]),
    .sync_wait_o   (sync_wait[0]),
    .stall_i       (stall_i),
    .flush_i       (flush_i),
    .restore_i     (restore_i),
    .restart_i     (restart_i),
    .irq_i         (irq_i),
    .all_verified_i(all_verified_i),
    .drained_i     (drained_i),
    .inj_i         (inj_i)
  );

  dor_core_mutant u_mutant (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fetch_req_o   (fetch_req[1]),
    .fetch_ready_i (fetch_ready_i),
    .fetch_rsp_i   (fetch_rsp_i),
    .dreq_o        (dreq[1]),
    .dreq_ready_i  (dreq_ready_i),
    .drsp_i        (drsp_i),
    .kill_o        (kill[1]),
    .retire_o      (retire[1]),
    .csr_o         (csr[1]),
    .sync_wait_o   (sync_wait[1]),
    .stall_i       (stall_i),
    .flush_i       (flush_i),
    .restore_i     (restore_i),
    .restart_i     (restart_i),
    .irq_i         (irq_i),
    .all_verified_i(all_verified_i),
    .drained_i     (drained_i),
    .inj_i         (inj_i)
  );

  // Outputs agree once both copies have been reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assert (fetch_req[0] == fetch_req[1]);
      assert (dreq[0] == dreq[1]);
      assert (kill[0] == kill[1]);
      assert (retire[0] == retire[1]);
      assert (csr[0] == csr[1]);
      assert (sync_wait[0] == sync_wait[1]);
    end
  end

endmodule

// Cover points of the recovery kinds and of the corner cases that span several units
module dor_cov_top
  import dor_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input rewind_t                    rewind_i,
  input retire_t                    vret_i,
  input tag_event_t                 commit_i,
  input err_event_t [NumErrSrc-1:0] err_i,
  input logic                       core_reset_start_i,
  input logic                       safe_mode_i,
  input logic                       div_busy_i,
  input logic                       irq_request_i
);

  logic safe_mode_q;
  logic reexecute_q;
  logic irq_held_q;

  // Re-execution runs from a rollback to the first commit after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_mode_q <= 1'b0;
      reexecute_q <= 1'b0;
      irq_held_q  <= 1'b0;
    end else begin
      safe_mode_q <= safe_mode_i;
      if (rewind_i.valid && rewind_i.rollback) begin
        reexecute_q <= 1'b1;
      end else if (commit_i.valid || core_reset_start_i) begin
        reexecute_q <= 1'b0;
      end

      // The VIC holds a request back while a rollback budget is in use, so an interrupt that
      // arrives during re-execution is entered after the first commit
      if (reexecute_q && irq_request_i) begin
        irq_held_q <= 1'b1;
      end else if ((vret_i.valid && vret_i.cls == CLS_IRQ) || core_reset_start_i) begin
        irq_held_q <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Recovery kinds
  RecoveryRetry_C: cover property (rewind_i.valid && !rewind_i.rollback);
  RecoveryRollback_C: cover property (rewind_i.valid && rewind_i.rollback);
  RecoveryCoreReset_C: cover property (core_reset_start_i);
  RecoverySafeMode_C: cover property (safe_mode_i && !safe_mode_q);

  // Corner cases
  IrqInReexecution_C: cover property (irq_held_q && vret_i.valid && vret_i.cls == CLS_IRQ);
  MismatchMidDivision_C: cover property (err_i[ERR_LOCKSTEP].valid && div_busy_i);

endmodule

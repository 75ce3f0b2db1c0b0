// Recovery unit: checkpoint, retry and rollback
`include "dor_assert.svh"

module dor_recovery_unit
  import dor_pkg::*;
  import dor_recovery_pkg::*;
#(
  parameter bit Lockstep = dor_build_pkg::DefaultBuild == dor_build_pkg::BUILD_LARGE,
  parameter int unsigned RetryMax = 2,
  parameter int unsigned RetryWaitLimit = 16,
  parameter int unsigned RollbackWaitLimit = 255
) (
  input logic clk_i,
  input logic rst_ni,

  input retire_t                      vret_i,
  input csr_state_t                   m_csr_i,
  input csr_state_t                   c_csr_i,
  input logic                         all_verified_i,
  input tag_event_t                   flag_i,
  input word_t                        flag_pc_i,
  input tag_event_t                   commit_i,
  input logic                         commit_ready_i,
  input logic                         ckpt_valid_i,
  input logic                         loads_idle_i,
  input logic       [AhbTimeoutW-1:0] ahb_timeout_i,
  input logic                         rollback_req_i,
  input ckpt_inj_t                    inj_i,

  output logic     flush_o,
  output restore_t restore_o,
  output logic     restart_o,
  output rewind_t  rewind_o,
  output logic     rollback_done_o,
  output logic     busy_o,
  output logic     retry_held_o,
  output logic     retry_start_o,
  output logic     ckpt_close_req_o,
  output logic     vcopy_ok_o,

  output err_event_t err_residue_o,
  output err_event_t err_retry_limit_o,
  output err_event_t err_vcopy_parity_o,
  output err_event_t err_ckpt_walk_o,
  output err_event_t err_ckpt_restore_o,
  output logic       tmr_mismatch_o
);

  logic retry_flush;
  logic retry_restore;
  logic retry_restart;
  rewind_t retry_rewind;
  logic retry_busy;
  err_event_t retry_vcopy_err;

  logic rollback_flush;
  logic rollback_restore;
  logic rollback_reload;
  logic rollback_restart;
  rewind_t rollback_rewind;
  logic rollback_busy;
  logic rollback_settle;
  logic rollback_restoring;
  logic retry_settle;
  logic ckpt_repairing;
  logic ckpt_lost;

  logic src_bad;
  tag_t ckpt_tag;
  logic vcopy_bad;
  err_event_t walk_vcopy_err;

  // Copy mismatches of the triplicated registers
  logic checkpoint_mismatch;
  logic retry_mismatch;
  logic rollback_mismatch;

  // CSR capture source: the checker as of its verified retire, or the main core alone
  csr_state_t capture_csr;
  assign capture_csr = Lockstep ? c_csr_i : m_csr_i;

  // retry tracks the verified stream by tag, which all_verified cannot give after a flag
  logic unused;
  assign unused = ^{all_verified_i, Lockstep ? m_csr_i : c_csr_i};

  // a rollback request during a retry wins
  logic abort_retry;
  assign abort_retry = rollback_busy || (rollback_req_i && ckpt_valid_i);

  dor_checkpoint u_checkpoint (
    .clk_i,
    .rst_ni,
    .vret_i,
    .csr_i            (capture_csr),
    .commit_i,
    .commit_ready_i,
    .vcopy_ok_o,
    .src_ckpt_i       (rollback_busy),
    .src_settle_i     (retry_settle || rollback_settle),
    .restore_valid_i  (retry_restore || rollback_restore),
    .reload_i         (rollback_reload),
    .restoring_i      (rollback_restoring),
    .restore_o,
    .src_bad_o        (src_bad),
    .ckpt_tag_o       (ckpt_tag),
    .ckpt_repairing_o (ckpt_repairing),
    .ckpt_lost_o      (ckpt_lost),
    .inj_i,
    .retry_found_i    (retry_vcopy_err.valid),
    .rollback_active_i(abort_retry),
    .vcopy_bad_o      (vcopy_bad),
    .vcopy_err_o      (walk_vcopy_err),
    .walk_err_o       (err_ckpt_walk_o),
    .close_req_o      (ckpt_close_req_o),
    .tmr_mismatch_o   (checkpoint_mismatch)
  );

  dor_retry_ctrl #(
    .RetryMax (RetryMax),
    .WaitLimit(RetryWaitLimit)
  ) u_retry (
    .clk_i,
    .rst_ni,
    .flag_i,
    .flag_pc_i,
    .vret_i,
    .loads_idle_i,
    .abort_i        (abort_retry),
    .restore_i      (restore_o),
    .rollback_i     (rollback_restore),
    .src_bad_i      (src_bad),
    .flush_o        (retry_flush),
    .restore_valid_o(retry_restore),
    .restart_o      (retry_restart),
    .rewind_o       (retry_rewind),
    .settle_o       (retry_settle),
    .busy_o         (retry_busy),
    .count_held_o   (retry_held_o),
    .err_residue_o,
    .err_limit_o    (err_retry_limit_o),
    .err_vcopy_o    (retry_vcopy_err),
    .tmr_mismatch_o (retry_mismatch)
  );

  dor_rollback_ctrl #(
    .WaitLimit(RollbackWaitLimit),
    .TimeoutW (AhbTimeoutW)
  ) u_rollback (
    .clk_i,
    .rst_ni,
    .rollback_req_i,
    .ckpt_valid_i,
    .loads_idle_i,
    .ahb_timeout_i,
    .src_bad_i      (src_bad),
    .repairing_i    (ckpt_repairing),
    .lost_i         (ckpt_lost),
    .ckpt_tag_i     (ckpt_tag),
    .flush_o        (rollback_flush),
    .restore_valid_o(rollback_restore),
    .reload_o       (rollback_reload),
    .restart_o      (rollback_restart),
    .rewind_o       (rollback_rewind),
    .settle_o       (rollback_settle),
    .restoring_o    (rollback_restoring),
    .busy_o         (rollback_busy),
    .done_o         (rollback_done_o),
    .err_restore_o  (err_ckpt_restore_o),
    .tmr_mismatch_o (rollback_mismatch)
  );

  assign flush_o = retry_flush || rollback_flush;
  assign restart_o = retry_restart || rollback_restart;
  assign rewind_o = rollback_rewind.valid ? rollback_rewind : retry_rewind;
  assign busy_o = retry_busy || rollback_busy;
  assign retry_start_o = retry_flush;

  assign tmr_mismatch_o = checkpoint_mismatch || retry_mismatch || rollback_mismatch;

  // One report per bad copy: the retry's restore check reports only while the checkpoint has
  // not, and in the same cycle the two are one event
  always_comb begin
    err_vcopy_parity_o = walk_vcopy_err;
    if (retry_vcopy_err.valid && !vcopy_bad) begin
      err_vcopy_parity_o = retry_vcopy_err;
    end
  end

  `DOR_ASSERT(OneSequencer, !(retry_restore && rollback_restore))
  `DOR_ASSERT(RestoreAfterRewind, restore_o.valid |-> $past(rewind_o.valid, 2))
  `DOR_ASSERT_KNOWN(FlushKnown, flush_o)

endmodule

// Safety manager: error collection and classification, the escalation ladder,
// the fault log, the watchdog, the deadline monitor and fault injection behind
// one register block. It runs on the power-on reset only, so it keeps its state
// across the core resets it orders.
`include "dor_assert.svh"

module dor_safety_unit
  import dor_pkg::*;
  import dor_build_pkg::*;
  import dor_safety_pkg::*;
#(
  parameter build_e Build = DefaultBuild
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  reg_req_t                     reg_req_i,
  output reg_rsp_t                     reg_rsp_o,
  input  err_event_t [  NumErrSrc-1:0] err_i,
  input  logic       [      TimeW-1:0] time_i,
  input  logic                         tick_i,
  input  logic                         ckpt_valid_i,
  input  tag_event_t                   commit_i,
  input  logic                         rollback_done_i,
  input  logic       [   SbCountW-1:0] released_pending_i,
  input  logic       [AhbTimeoutW-1:0] ahb_timeout_i,
  output logic                         rollback_req_o,
  output logic                         core_reset_req_o,
  output logic                         safe_mode_o,
  output inj_bus_t                     inj_o,
  output logic                         fault_o,
  output logic                         irq_o,
  output logic                         irq_hold_o,
  output logic                         rollback_pending_o,
  output logic                         device_hold_o,
  output logic                         core_reset_start_o,
  output logic                         tmr_mismatch_o
);

  // Copy mismatches of the triplicated registers
  logic regs_mismatch;
  logic collect_mismatch;
  logic escalation_mismatch;
  logic log_mismatch;
  logic wdog_mismatch;
  logic deadline_mismatch;
  logic inject_mismatch;

  assign tmr_mismatch_o = |{regs_mismatch, collect_mismatch, escalation_mismatch, log_mismatch,
                            wdog_mismatch, deadline_mismatch, inject_mismatch};

  // Sources raised inside the safety manager
  err_event_t wdog_event;
  err_event_t deadline_event;
  err_event_t inject_event;
  err_event_t fail_event;
  err_event_t drop_event;
  err_event_t [NumErrSrc-1:0] events;

  always_comb begin
    events                    = err_i;
    events[ERR_WDOG]          = wdog_event;
    events[ERR_DEADLINE]      = deadline_event;
    events[ERR_INJECT]        = inject_event;
    events[ERR_ROLLBACK_FAIL] = fail_event;
    events[ERR_STORE_DROP]    = drop_event;
  end

  // Register block
  err_class_e   [   NumErrSrc-1:0]                class_cfg;
  logic         [   NumErrSrc-1:0]                sticky_clear;
  logic         [ DrainBoundW-1:0]                drain_bound;
  word_t                                          reboot_window;
  logic                                           safe_release;
  wdog_cfg_t                                      wdog_cfg;
  logic                                           kick;
  logic                                           kick_key_ok;
  logic                                           dl_enable;
  logic                                           dl_done;
  logic                                           inj_enable;
  inj_sel_t                                       inj_sel;
  logic                                           inj_fire;
  logic                                           inj_event;
  word_t                                          inj_event_detail;
  logic                                           log_clear;
  logic         [FaultLogIdxW-1:0]                log_rd_index;

  esc_state_e                                     esc_state;
  logic                                           await_commit;
  logic                                           in_window;
  class_event_t                                   class_event;
  logic         [   NumErrSrc-1:0]                sticky;
  logic         [   NumErrSrc-1:0]                pending;
  logic         [   NumErrSrc-1:0][ErrCountW-1:0] counts;
  word_t                                          wdog_count;
  word_t                                          dl_misses;
  word_t                                          dl_cycles;
  word_t                                          dl_last;
  log_event_t                                     log_event;
  logic         [   SrcCountW-1:0]                log_lost;
  logic         [FaultLogIdxW-1:0]                log_write_index;
  logic         [  FaultLogIdxW:0]                log_fill;
  word_t                                          log_wraps;
  word_t                                          log_lost_count;
  log_entry_t                                     log_entry;

  dor_safety_regs #(
    .Build(Build)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .reg_req_i         (reg_req_i),
    .reg_rsp_o         (reg_rsp_o),
    .state_i           (esc_state),
    .await_commit_i    (await_commit),
    .in_window_i       (in_window),
    .class_event_i     (class_event),
    .sticky_i          (sticky),
    .pending_i         (pending),
    .count_i           (counts),
    .wdog_count_i      (wdog_count),
    .dl_misses_i       (dl_misses),
    .dl_cycles_i       (dl_cycles),
    .dl_last_i         (dl_last),
    .log_write_index_i (log_write_index),
    .log_fill_i        (log_fill),
    .log_wraps_i       (log_wraps),
    .log_lost_i        (log_lost_count),
    .log_entry_i       (log_entry),
    .class_o           (class_cfg),
    .sticky_clear_o    (sticky_clear),
    .drain_bound_o     (drain_bound),
    .reboot_window_o   (reboot_window),
    .safe_release_o    (safe_release),
    .wdog_cfg_o        (wdog_cfg),
    .kick_o            (kick),
    .kick_key_ok_o     (kick_key_ok),
    .dl_enable_o       (dl_enable),
    .dl_done_o         (dl_done),
    .inj_enable_o      (inj_enable),
    .inj_sel_o         (inj_sel),
    .inj_fire_o        (inj_fire),
    .inj_event_o       (inj_event),
    .inj_event_detail_o(inj_event_detail),
    .log_clear_o       (log_clear),
    .log_rd_index_o    (log_rd_index),
    .fault_o           (fault_o),
    .irq_o             (irq_o),
    .tmr_mismatch_o    (regs_mismatch)
  );

  // Classification
  dor_err_collect u_collect (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .err_i         (events),
    .time_i        (time_i),
    .class_i       (class_cfg),
    .sticky_clear_i(sticky_clear),
    .class_event_o (class_event),
    .log_event_o   (log_event),
    .lost_o        (log_lost),
    .sticky_o      (sticky),
    .pending_o     (pending),
    .count_o       (counts),
    .tmr_mismatch_o(collect_mismatch)
  );

  // Ladder
  dor_escalation u_escalation (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .class_event_i     (class_event),
    .ckpt_valid_i      (ckpt_valid_i),
    .commit_i          (commit_i),
    .rollback_done_i   (rollback_done_i),
    .released_pending_i(released_pending_i),
    .drain_bound_i     (drain_bound),
    .ahb_timeout_i,
    .reboot_window_i   (reboot_window),
    .safe_release_i    (safe_release),
    .rollback_req_o    (rollback_req_o),
    .core_reset_req_o  (core_reset_req_o),
    .safe_mode_o       (safe_mode_o),
    .reset_start_o     (core_reset_start_o),
    .fail_event_o      (fail_event),
    .drop_event_o      (drop_event),
    .state_o           (esc_state),
    .await_commit_o    (await_commit),
    .irq_hold_o        (irq_hold_o),
    .rollback_pending_o(rollback_pending_o),
    .device_hold_o,
    .in_window_o       (in_window),
    .tmr_mismatch_o    (escalation_mismatch)
  );

  // Fault log
  dor_fault_log u_log (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .event_i       (log_event),
    .lost_i        (log_lost),
    .clear_i       (log_clear),
    .rd_index_i    (log_rd_index),
    .rd_entry_o    (log_entry),
    .write_index_o (log_write_index),
    .fill_o        (log_fill),
    .wraps_o       (log_wraps),
    .lost_count_o  (log_lost_count),
    .tmr_mismatch_o(log_mismatch)
  );

  // Watchdog and deadline monitor
  dor_wdog u_wdog (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (wdog_cfg),
    .kick_i        (kick),
    .kick_key_ok_i (kick_key_ok),
    .core_reset_i  (core_reset_req_o),
    .count_o       (wdog_count),
    .err_o         (wdog_event),
    .tmr_mismatch_o(wdog_mismatch)
  );

  dor_deadline_mon u_deadline (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (dl_enable),
    .done_i        (dl_done),
    .tick_i        (tick_i),
    .core_reset_i  (core_reset_req_o),
    .misses_o      (dl_misses),
    .cycles_o      (dl_cycles),
    .last_o        (dl_last),
    .err_o         (deadline_event),
    .tmr_mismatch_o(deadline_mismatch)
  );

  // Injection
  dor_err_inject u_inject (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (inj_enable),
    .sel_i         (inj_sel),
    .fire_i        (inj_fire),
    .event_i       (inj_event),
    .event_detail_i(inj_event_detail),
    .inj_o         (inj_o),
    .err_o         (inject_event),
    .tmr_mismatch_o(inject_mismatch)
  );

  // The sources raised here are never driven from outside
  `DOR_ASSERT(NoOutsideWdog, !err_i[ERR_WDOG].valid)
  `DOR_ASSERT(NoOutsideDeadline, !err_i[ERR_DEADLINE].valid)
  `DOR_ASSERT(NoOutsideInject, !err_i[ERR_INJECT].valid)
  `DOR_ASSERT(NoOutsideRollbackFail, !err_i[ERR_ROLLBACK_FAIL].valid)
  `DOR_ASSERT(NoOutsideStoreDrop, !err_i[ERR_STORE_DROP].valid)
  `DOR_ASSERT_KNOWN(SafeModeKnown, safe_mode_o)
  `DOR_ASSERT_KNOWN(CoreResetKnown, core_reset_req_o)

endmodule

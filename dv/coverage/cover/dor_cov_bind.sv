// Cover modules of the test plan, bound into the RTL. A bind whose target is not part of a
// build is ignored, so every coverage build reads this file.
bind dor_err_collect dor_cov_collect u_cov_collect (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .err_i (err_i)
);

bind dor_escalation dor_cov_escalation u_cov_escalation (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .state_q      (state_q),
  .state_d      (state_d),
  .class_event_i(class_event_i),
  .fail_valid   (fail_valid),
  .drop_valid   (drop_valid)
);

bind dor_checkpoint dor_cov_checkpoint u_cov_checkpoint (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .repair_write(repair_write),
  .lost_event  (lost_event)
);

bind dor_epoch_ctrl dor_cov_epoch_ctrl u_cov_epoch_ctrl (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .buffer_close  (buffer_close),
  .store         (retire_i.store),
  .closed_count_q(closed_count_q)
);

bind dor_store_buffer dor_cov_store_buffer u_cov_store_buffer (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .full_o (full_o),
  .empty_o(empty_o)
);

bind dor_io_log dor_cov_io_log u_cov_io_log (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .full_o         (full_o),
  .count          (count),
  .take_i         (take_i),
  .replay_active_o(replay_active_o),
  .rewind_i       (rewind_i)
);

bind dor_dcls_top dor_cov_top u_cov_top (
  .clk_i             (clk_i),
  .rst_ni            (por_rst_n),
  .rewind_i          (rewind),
  .vret_i            (vret),
  .commit_i          (commit),
  .err_i             (err_events),
  .core_reset_start_i(u_periph.core_reset_start),
  .safe_mode_i       (safe_mode),
  .div_busy_i        (u_core_main.u_ex.div_busy),
  .irq_request_i     (u_periph.u_vic.irq_valid_q)
);

// Formal properties of the epoch unit, bound into the RTL for the unit tests
bind dor_store_buffer fv_sb_check u_fv_sb_check (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .push_i        (push_i),
  .full_o        (full_o),
  .free_o        (free_o),
  .empty_o       (empty_o),
  .retire_i      (retire_i),
  .release_i     (release_i),
  .kill_i        (kill_i),
  .rewind_i      (rewind_i),
  .drain_o       (drain_o),
  .drain_accept_i(drain_accept_i),
  .head_q        (head_q),
  .tail_q        (tail_q),
  .valid_q       (valid_q),
  .retired_q     (retired_q),
  .released_q    (released_q),
  .bad_q         (bad_q),
  .meta_q        (meta_q),
  .data_q        (data_q),
  .check_q       (check_q),
  .commit_tag_q  (commit_tag_q),
  .committed_q   (committed_q),
  .ostage_valid_q(ostage_valid_q),
  .ostage_q      (ostage_q)
);

bind dor_io_log fv_log_check u_fv_log_check (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .append_i       (append_i),
  .take_i         (take_i),
  .replay_o       (replay_o),
  .replay_active_o(replay_active_o),
  .free_o         (free_o),
  .release_i      (release_i),
  .rewind_i       (rewind_i),
  .verified_i     (verified_i)
);

bind dor_epoch_ctrl fv_ctrl_check u_fv_ctrl_check (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .retire_i           (retire_i),
  .vret_i             (vret_i),
  .release_o          (release_o),
  .csr_ok_i           (csr_ok_i),
  .vcopy_ok_i         (vcopy_ok_i),
  .rewind_i           (rewind_i),
  .commit_o           (commit_o),
  .err_order_o        (err_order_o),
  .mode_q             (mode_q),
  .retire_counted     (retire_counted),
  .count_q            (count_q),
  .closed_count_q     (closed_count_q),
  .verify_next_q      (verify_next_q),
  .ctrl_verified_any_q(verified_any_q)
);

bind dor_epoch_unit fv_dr01_check #(
  .Bound     (12),
  .MaxLag    (6),
  .MeasureLag(1'b1)
) u_fv_dr01_check (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .dreq_i            (dreq_i),
  .retire_i          (retire_i),
  .vret_i            (vret_i),
  .reg_req_o         (reg_req_o),
  .ahb_req_o         (ahb_req_o),
  .dreq_ready_o      (dreq_ready_o),
  .kill_i            (kill_i),
  .rewind_i          (rewind_i),
  .csr_ok_i          (csr_ok_i),
  .vcopy_ok_i        (vcopy_ok_i),
  .reg_ready_i       (reg_ready_i),
  .ahb_ready_i       (ahb_ready_i),
  .itcm_drain_ready_i(itcm_drain_ready_i),
  .dtcm_drain_ready_i(dtcm_drain_ready_i),
  .replay_active_o   (replay_active_o),
  .loads_idle_o      (loads_idle_o),
  .ahb_idle_i        (u_data_router.u_issue.ahb_count_q == '0),
  .device_load_i     (u_data_router.req_device)
);

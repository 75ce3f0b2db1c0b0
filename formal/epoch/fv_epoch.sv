// Epoch controller and replay log under a core, lockstep and recovery model
module fv_epoch
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Core, lockstep and recovery choices
  input logic issue_i,
  input logic issue_store_i,
  input logic issue_device_i,
  input logic issue_serial_i,
  input logic retire_i,
  input logic kill_i,
  input logic verify_i,
  input logic retry_i,
  input logic rollback_i,
  input logic sync_wait_i,
  input logic csr_ok_i,
  input logic vcopy_ok_i,

  // Store buffer and router side
  input logic [SbPtrW-1:0] sb_free_i,
  input logic              wait_commit_i,
  input logic [       3:0] read_addr_i,
  input logic [       3:0] read_data_i,
  input logic              read_err_i,

  // Configuration
  input logic       ckpt_enable_i,
  input logic [4:0] sb_watermark_i
);

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (sb_watermark_i < 5'(SbDepth));
    assume (sb_free_i <= SbPtrW'(SbDepth));
  end

  // Units under test
  retire_t    retire;
  retire_t    vret;
  kill_t      kill;
  rewind_t    rewind;
  logic       all_verified;
  logic       stall;
  tag_event_t commit;
  logic       ckpt_valid;
  release_t   release_event;
  tag_event_t verified;
  tag_t       verify_next;
  tag_t       close_tag;
  err_event_t err_order;
  logic [LogPtrW-1:0] log_free;
  logic [LogPtrW-1:0] log_mark;

  dor_epoch_ctrl u_epoch_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .retire_i      (retire),
    .vret_i        (vret),
    .csr_ok_i      (csr_ok_i),
    .vcopy_ok_i    (vcopy_ok_i),
    .rewind_i      (rewind),
    .core_reset_req_i(1'b0),
    .switch_hold_i(1'b0),
    .ckpt_enable_i (ckpt_enable_i),
    .sb_watermark_i(sb_watermark_i),
    .sync_wait_i   (sync_wait_i),
    .wait_commit_i (wait_commit_i),
    .sb_free_i     (sb_free_i),
    .log_free_i    (log_free),
    .log_mark_i    (log_mark),
    .all_verified_o(all_verified),
    .stall_o       (stall),
    .commit_o      (commit),
    .commit_ready_o(),
    .ckpt_valid_o  (ckpt_valid),
    .release_o     (release_event),
    .verified_o    (verified),
    .verify_next_o (verify_next),
    .close_tag_o   (close_tag),
    .retire_tag_o  (),
    .vret_taken_o  (),
    .err_order_o   (err_order)
  );

  log_entry_t  append;
  log_take_t   take;
  log_replay_t replay;
  logic        replay_active;
  logic        log_full;
  err_event_t  log_err_replay;
  err_event_t  log_err_parity;

  dor_io_log u_io_log (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .append_i       (append),
    .take_i         (take),
    .replay_o       (replay),
    .replay_active_o(replay_active),
    .full_o         (log_full),
    .free_o         (log_free),
    .close_tag_i    (close_tag),
    .mark_o         (log_mark),
    .release_i      (release_event),
    .rewind_i       (rewind),
    .verified_i     (verified),
    .err_replay_o   (log_err_replay),
    .err_parity_o   (log_err_parity)
  );

  // Log entries still to be replayed that belong to the next instruction
  logic replay_pending;
  tag_t issue_tag;

  always_comb begin
    logic [LogPtrW-1:0] ptr;
    logic               pending;
    replay_pending = 1'b0;
    pending = replay_active;
    for (int i = 0; i < LogDepth; i++) begin
      ptr = u_io_log.replay_q + LogPtrW'(i);
      if (ptr == u_io_log.tail_q) begin
        pending = 1'b0;
      end
      if (pending && (u_io_log.entry_q[ptr[LogIdxW-1:0]].tag == issue_tag)) begin
        replay_pending = 1'b1;
      end
    end
  end

  // Core model; a rollback restarts after the last commit
  tag_t commit_tag_q;
  logic push;
  logic append_go;
  logic take_go;
  tag_t read_tag;
  tag_t verify_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_tag_q <= ResetTag - tag_t'(1);
    end else if (commit.valid) begin
      commit_tag_q <= commit.tag;
    end
  end

  fv_core_model u_core (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .issue_i           (issue_i),
    .issue_store_i     (issue_store_i),
    .issue_device_i    (issue_device_i),
    .issue_serial_i    (issue_serial_i),
    .retire_i          (retire_i),
    .kill_i            (kill_i),
    .verify_i          (verify_i),
    .retry_i           (retry_i),
    .rollback_i        (rollback_i),
    .hold_i            (sync_wait_i),
    .stall_i           (stall),
    .sb_full_i         (sb_free_i == '0),
    .replay_active_i   (replay_active),
    .replay_own_i      (replay.ok),
    .replay_tag_i      (u_io_log.replay_entry.tag),
    .replay_pending_i  (replay_pending),
    .log_full_i        (log_full),
    .rollback_allowed_i(ckpt_valid),
    .rollback_tag_i    (commit_tag_q + tag_t'(1)),
    .retire_o          (retire),
    .vret_o            (vret),
    .kill_o            (kill),
    .rewind_o          (rewind),
    .push_o            (push),
    .issue_tag_o       (issue_tag),
    .append_o          (append_go),
    .take_o            (take_go),
    .read_tag_o        (read_tag),
    .verify_tag_o      (verify_tag)
  );

  // Device reads: a few address and data bits are enough to tell entries apart
  always_comb begin
    append = '0;
    append.valid = append_go;
    append.addr = word_t'(read_addr_i);
    append.data = word_t'(read_data_i);
    append.err = read_err_i;
    append.tag = read_tag;

    take = '0;
    take.valid = take_go;
    take.addr = word_t'(read_addr_i);
  end

  // Properties
  // The model's verified stream is legal (retries, rollbacks, kills, checkpointing switched),
  // so the tag-order check must stay quiet
  always_comb begin
    if (rst_ni) begin
      FvNoOrderEvent: assert (!err_order.valid);
    end
  end

  fv_ctrl_check u_ctrl_check (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .retire_i           (retire),
    .vret_i             (vret),
    .release_o          (release_event),
    .csr_ok_i           (csr_ok_i),
    .vcopy_ok_i         (vcopy_ok_i),
    .rewind_i           (rewind),
    .commit_o           (commit),
    .err_order_o        (err_order),
    .mode_q             (u_epoch_ctrl.mode_q),
    .retire_counted     (u_epoch_ctrl.retire_counted),
    .count_q            (u_epoch_ctrl.count_q),
    .closed_count_q     (u_epoch_ctrl.closed_count_q),
    .verify_next_q      (u_epoch_ctrl.verify_next_q),
    .ctrl_verified_any_q(u_epoch_ctrl.verified_any_q)
  );

  fv_log_check u_log_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .append_i       (append),
    .take_i         (take),
    .replay_o       (replay),
    .replay_active_o(replay_active),
    .free_o         (log_free),
    .release_i      (release_event),
    .rewind_i       (rewind),
    .verified_i     (verified)
  );

endmodule

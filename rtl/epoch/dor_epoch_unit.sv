// Epoch unit: epoch control, store buffer, replay log and data router. We also hold every
// logged read while a verified interrupt entry waits for its release, because a rollback in
// that stretch undoes the entry and would leave the handler's read in the replay log.
`include "dor_assert.svh"

module dor_epoch_unit
  import dor_pkg::*;
  import dor_epoch_pkg::*;
#(
  parameter int unsigned ItcmBytes = 65536,
  parameter int unsigned DtcmBytes = 65536
) (
  input logic clk_i,
  input logic rst_ni,

  input  dreq_t   dreq_i,
  output logic    dreq_ready_o,
  output drsp_t   drsp_o,
  input  kill_t   kill_i,
  input  retire_t retire_i,
  input  logic    sync_wait_i,
  input  logic    close_req_i,

  input tag_event_t match_i,
  input retire_t    vret_i,
  input logic       csr_ok_i,
  input logic       vcopy_ok_i,
  input rewind_t    rewind_i,
  input logic       core_reset_req_i,
  input logic       ckpt_switch_hold_i,
  input logic       device_hold_i,
  // The scrub periods and the AHB timeout belong to other units
  // verilator lint_off UNUSEDSIGNAL
  input sys_cfg_t   cfg_i,
  // verilator lint_on UNUSEDSIGNAL

  output logic                    all_verified_o,
  output logic                    drained_o,
  output logic                    stall_o,
  output tag_event_t              commit_o,
  output logic                    commit_ready_o,
  output logic                    ckpt_valid_o,
  output logic                    loads_idle_o,
  output logic                    replay_active_o,
  output logic                    released_o,
  output logic       [SbPtrW-1:0] released_pending_o,

  output tcm_req_t itcm_load_req_o,
  input  logic     itcm_load_ready_i,
  input  tcm_rsp_t itcm_load_rsp_i,
  output tcm_req_t dtcm_load_req_o,
  input  logic     dtcm_load_ready_i,
  input  tcm_rsp_t dtcm_load_rsp_i,
  output tcm_req_t itcm_drain_req_o,
  input  logic     itcm_drain_ready_i,
  output tcm_req_t dtcm_drain_req_o,
  input  logic     dtcm_drain_ready_i,
  output reg_req_t reg_req_o,
  input  logic     reg_ready_i,
  input  reg_rsp_t reg_rsp_i,
  output ahb_req_t ahb_req_o,
  input  logic     ahb_ready_i,
  input  ahb_rsp_t ahb_rsp_i,

  output err_event_t err_replay_o,
  output err_event_t err_log_parity_o,
  output err_event_t err_sb_uncommit_o,
  output err_event_t err_sb_commit_o,
  output err_event_t err_order_o,
  output logic       tmr_mismatch_o
);

  // Copy mismatches of the triplicated registers
  logic ctrl_mismatch;
  logic entry_open_mismatch;
  logic sb_mismatch;
  logic log_mismatch;
  logic router_mismatch;

  assign tmr_mismatch_o = |{ctrl_mismatch, entry_open_mismatch, sb_mismatch, log_mismatch,
                            router_mismatch};

  // Epoch control
  logic                     wait_commit;
  logic       [ SbPtrW-1:0] sb_free;
  logic       [LogPtrW-1:0] log_free;
  logic       [LogPtrW-1:0] log_mark;
  release_t                 release_event;
  tag_event_t               verified;
  tag_t                     verify_next;
  tag_t                     close_tag;
  tag_t                     retire_tag;
  logic                     vret_taken;

  dor_epoch_ctrl u_epoch_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .retire_i        (retire_i),
    .vret_i          (vret_i),
    .csr_ok_i        (csr_ok_i),
    .vcopy_ok_i      (vcopy_ok_i),
    .rewind_i        (rewind_i),
    .ckpt_enable_i   (cfg_i.ckpt_enable),
    .sb_watermark_i  (cfg_i.sb_watermark),
    .sync_wait_i     (sync_wait_i || close_req_i),
    .wait_commit_i   (wait_commit),
    .core_reset_req_i(core_reset_req_i),
    .switch_hold_i   (ckpt_switch_hold_i),
    .sb_free_i       (sb_free),
    .log_free_i      (log_free),
    .log_mark_i      (log_mark),
    .all_verified_o  (all_verified_o),
    .stall_o         (stall_o),
    .commit_o        (commit_o),
    .commit_ready_o  (commit_ready_o),
    .ckpt_valid_o    (ckpt_valid_o),
    .release_o       (release_event),
    .verified_o      (verified),
    .verify_next_o   (verify_next),
    .close_tag_o     (close_tag),
    .retire_tag_o    (retire_tag),
    .vret_taken_o    (vret_taken),
    .err_order_o     (err_order_o),
    .tmr_mismatch_o  (ctrl_mismatch)
  );

  assign released_o = release_event.valid;

  // Interrupt entry waiting for its release. A release covers every instruction verified up
  // to its own cycle, and without a valid checkpoint no rollback can undo the entry, so an
  // entry verified then is final at once.
  logic entry_open_q;
  logic entry_open_d;
  logic entry_verified;

  assign entry_verified = vret_taken && (vret_i.cls == CLS_IRQ) && ckpt_valid_o;
  assign entry_open_d = (entry_open_q || entry_verified) && ckpt_valid_o &&
      !release_event.valid && !(rewind_i.valid && rewind_i.rollback);

  dor_tmr_reg #(
    .Width     ($bits(entry_open_q)),
    .ResetValue(1'b0)
  ) u_entry_open (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (entry_open_d),
    .q_o       (entry_open_q),
    .mismatch_o(entry_open_mismatch)
  );

  // The store buffer matches its entries against the controller's retire count
  retire_t sb_retire;

  always_comb begin
    sb_retire = retire_i;
    sb_retire.tag = retire_tag;
  end

  // Store buffer
  sb_push_t                  sb_push;
  logic                      sb_full;
  logic                      sb_lookup_valid;
  logic      [WordAddrW-1:0] sb_lookup_waddr;
  logic                      sb_fwd_wait;
  sb_fwd_t                   sb_fwd;
  sb_drain_t                 sb_drain;
  logic                      sb_drain_accept;
  logic      [  SbDepth-1:0] sb_device;
  logic      [  SbDepth-1:0] sb_device_unreleased;
  logic      [  SbDepth-1:0] sb_leave;
  logic      [   SbPtrW-1:0] sb_released_pending;

  dor_store_buffer u_store_buffer (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .push_i             (sb_push),
    .full_o             (sb_full),
    .free_o             (sb_free),
    .retire_i           (sb_retire),
    .kill_i             (kill_i),
    .rewind_i           (rewind_i),
    .release_i          (release_event),
    .lookup_valid_i     (sb_lookup_valid),
    .lookup_waddr_i     (sb_lookup_waddr),
    .fwd_wait_o         (sb_fwd_wait),
    .fwd_o              (sb_fwd),
    .drain_o            (sb_drain),
    .drain_accept_i     (sb_drain_accept),
    .device_o           (sb_device),
    .device_unreleased_o(sb_device_unreleased),
    .leave_o            (sb_leave),
    .released_pending_o (sb_released_pending),
    .empty_o            (drained_o),
    .err_commit_o       (err_sb_commit_o),
    .err_uncommit_o     (err_sb_uncommit_o),
    .tmr_mismatch_o     (sb_mismatch)
  );

  // The ladder counts the released stores left in the first cycle of a core reset request, and
  // the reset takes the buffer at the next edge. Nothing is released in that cycle, but an offer
  // already on a port must stay there and may still be taken, so the store taken in this cycle
  // is not counted. This puts the target's ready on the path to the ladder's registers.
  assign released_pending_o = sb_released_pending - SbPtrW'(sb_drain_accept);

  // Replay log
  log_entry_t  log_append;
  log_take_t   log_take;
  log_replay_t log_replay;
  logic        log_full;

  dor_io_log u_io_log (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .append_i       (log_append),
    .take_i         (log_take),
    .replay_o       (log_replay),
    .replay_active_o(replay_active_o),
    .full_o         (log_full),
    .free_o         (log_free),
    .close_tag_i    (close_tag),
    .mark_o         (log_mark),
    .release_i      (release_event),
    .verified_i     (verified),
    .rewind_i       (rewind_i),
    .err_replay_o   (err_replay_o),
    .err_parity_o   (err_log_parity_o),
    .tmr_mismatch_o (log_mismatch)
  );

  // Loads, stores and drains
  dor_data_router #(
    .ItcmBytes(ItcmBytes),
    .DtcmBytes(DtcmBytes)
  ) u_data_router (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .dreq_i                (dreq_i),
    .dreq_ready_o          (dreq_ready_o),
    .drsp_o                (drsp_o),
    .kill_i                (kill_i),
    .rewind_i              (rewind_i.valid),
    .match_i               (match_i),
    .verify_next_i         (verify_next),
    .entry_open_i          (entry_open_q),
    .device_hold_i         (device_hold_i),
    .sb_push_o             (sb_push),
    .sb_full_i             (sb_full),
    .sb_lookup_valid_o     (sb_lookup_valid),
    .sb_lookup_waddr_o     (sb_lookup_waddr),
    .sb_fwd_wait_i         (sb_fwd_wait),
    .sb_fwd_i              (sb_fwd),
    .sb_drain_i            (sb_drain),
    .sb_drain_accept_o     (sb_drain_accept),
    .sb_device_i           (sb_device),
    .sb_device_unreleased_i(sb_device_unreleased),
    .sb_leave_i            (sb_leave),
    .log_append_o          (log_append),
    .log_take_o            (log_take),
    .log_replay_i          (log_replay),
    .log_replay_active_i   (replay_active_o),
    .log_full_i            (log_full),
    .itcm_load_req_o       (itcm_load_req_o),
    .itcm_load_ready_i     (itcm_load_ready_i),
    .itcm_load_rsp_i       (itcm_load_rsp_i),
    .dtcm_load_req_o       (dtcm_load_req_o),
    .dtcm_load_ready_i     (dtcm_load_ready_i),
    .dtcm_load_rsp_i       (dtcm_load_rsp_i),
    .itcm_drain_req_o      (itcm_drain_req_o),
    .itcm_drain_ready_i    (itcm_drain_ready_i),
    .dtcm_drain_req_o      (dtcm_drain_req_o),
    .dtcm_drain_ready_i    (dtcm_drain_ready_i),
    .reg_req_o             (reg_req_o),
    .reg_ready_i           (reg_ready_i),
    .reg_rsp_i             (reg_rsp_i),
    .ahb_req_o             (ahb_req_o),
    .ahb_ready_i           (ahb_ready_i),
    .ahb_rsp_i             (ahb_rsp_i),
    .loads_idle_o          (loads_idle_o),
    .wait_commit_o         (wait_commit),
    .tmr_mismatch_o        (router_mismatch)
  );

  // Assertions
  `DOR_ASSERT(DrainedMeansNoRelease_A, drained_o |-> (released_pending_o == '0))
  `DOR_ASSERT(NoDeviceReadInReplay_A,
              (reg_req_o.valid && (reg_req_o.src == REG_SRC_CORE)) |-> !replay_active_o)
  `DOR_ASSERT(NoDeviceReadAtOpenEntry_A,
              (reg_req_o.valid && (reg_req_o.src == REG_SRC_CORE)) |-> !entry_open_q)
  `DOR_ASSERT(NoReleaseAtResetRequest_A, core_reset_req_i |-> !release_event.valid)
  `DOR_COVER(DrainAtResetRequest_C, core_reset_req_i && sb_drain_accept)
  `DOR_COVER(EntryOpenAtRollback_C, entry_open_q && rewind_i.valid && rewind_i.rollback)
  `DOR_ASSERT_KNOWN(StallKnown_A, stall_o)
  `DOR_ASSERT_KNOWN(LoadsIdleKnown_A, loads_idle_o)

`ifndef SYNTHESIS
  // Handler reads against the entry's release. We follow the entry by its tag rather than by
  // the hold flag, so a release that leaves the entry unreleased shows up here.
  logic    handler_entry_q;
  tag_t    handler_entry_tag_q;
  logic    release_covers_new;
  logic    release_covers_held;
  logic    handler_entry_new;
  logic    handler_entry_released;
  logic    handler_entry_waits;
  region_e ahb_region;
  logic    ahb_device_read;
  logic    device_read_leaves;

  assign release_covers_new = tag_ge(release_event.tag, vret_i.tag);
  assign release_covers_held = tag_ge(release_event.tag, handler_entry_tag_q);
  assign handler_entry_new = vret_taken && (vret_i.cls == CLS_IRQ) && ckpt_valid_o &&
      !(release_event.valid && release_covers_new);
  assign handler_entry_released = release_event.valid && release_covers_held;
  assign handler_entry_waits = handler_entry_q && !handler_entry_released;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handler_entry_q <= 1'b0;
      handler_entry_tag_q <= '0;
    end else if (rewind_i.valid && rewind_i.rollback) begin
      handler_entry_q <= 1'b0;
    end else if (handler_entry_new) begin
      handler_entry_q <= 1'b1;
      handler_entry_tag_q <= vret_i.tag;
    end else if (handler_entry_released) begin
      handler_entry_q <= 1'b0;
    end
  end

  // To a device through either port, or to the log as a replayed value
  assign ahb_region = addr_region(ahb_req_o.addr, ItcmBytes, DtcmBytes);
  assign ahb_device_read = ahb_req_o.valid && !ahb_req_o.write && region_is_device(ahb_region);
  assign device_read_leaves = (reg_req_o.valid && (reg_req_o.src == REG_SRC_CORE)) ||
      ahb_device_read || log_take.valid;

  `DOR_ASSERT(NoHandlerReadBeforeRelease_A, handler_entry_waits |-> !device_read_leaves)
  `DOR_COVER(HandlerEntryWaits_C, handler_entry_waits)
`endif

endmodule

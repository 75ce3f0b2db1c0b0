// Store buffer under a core, lockstep and recovery model, with releases of any verified tag.
// Forwarding lookups are left out, since they change no entry when nothing is corrupted.
module fv_sb
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Core, lockstep and recovery choices
  input logic issue_i,
  input logic issue_store_i,
  input logic retire_i,
  input logic kill_i,
  input logic verify_i,
  input logic retry_i,
  input logic rollback_i,
  input logic stall_i,

  // Stores: a few address and data bits are enough to tell entries apart
  input logic [       2:0] store_waddr_i,
  input logic [       1:0] store_offset_i,
  input logic [       3:0] store_strb_i,
  input size_e             store_size_i,
  input target_e           store_target_i,
  input logic              store_device_i,
  input logic [       3:0] store_data_i,

  // Releases and the drain port
  input logic              release_i,
  input logic [       3:0] release_back_i,
  input logic              drain_accept_i
);

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Unit under test
  sb_push_t                push;
  logic                    sb_full;
  logic      [ SbPtrW-1:0] sb_free;
  retire_t                 retire;
  retire_t                 vret;
  kill_t                   kill;
  rewind_t                 rewind;
  release_t                release_event;
  logic                    sb_fwd_wait;
  sb_fwd_t                 sb_fwd;
  sb_drain_t               sb_drain;
  logic      [SbDepth-1:0] sb_device;
  logic      [SbDepth-1:0] sb_device_unreleased;
  logic      [SbDepth-1:0] sb_leave;
  logic      [ SbPtrW-1:0] sb_released_pending;
  logic                    sb_empty;
  err_event_t              sb_err_commit;
  err_event_t              sb_err_uncommit;

  dor_store_buffer u_store_buffer (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .push_i             (push),
    .full_o             (sb_full),
    .free_o             (sb_free),
    .retire_i           (retire),
    .release_i          (release_event),
    .kill_i             (kill),
    .rewind_i           (rewind),
    .lookup_valid_i     (1'b0),
    .lookup_waddr_i     ('0),
    .fwd_wait_o         (sb_fwd_wait),
    .fwd_o              (sb_fwd),
    .drain_o            (sb_drain),
    .drain_accept_i     (drain_accept_i),
    .device_o           (sb_device),
    .device_unreleased_o(sb_device_unreleased),
    .leave_o            (sb_leave),
    .released_pending_o (sb_released_pending),
    .empty_o            (sb_empty),
    .err_commit_o       (sb_err_commit),
    .err_uncommit_o     (sb_err_uncommit)
  );

  // Core model; a rollback restarts after the last release
  logic push_go;
  logic hold;
  tag_t release_base;
  tag_t issue_tag;
  logic unused_append;
  logic unused_take;
  tag_t unused_read_tag;
  tag_t verify_tag;
  logic released_any_q;
  tag_t released_tag_q;

  fv_core_model u_core (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .issue_i           (issue_i),
    .issue_store_i     (issue_store_i),
    .issue_device_i    (1'b0),
    .issue_serial_i    (1'b0),
    .retire_i          (retire_i),
    .kill_i            (kill_i),
    .verify_i          (verify_i),
    .retry_i           (retry_i),
    .rollback_i        (rollback_i),
    .hold_i            (hold),
    .stall_i           (stall_i),
    .sb_full_i         (sb_full),
    .replay_active_i   (1'b0),
    .replay_own_i      (1'b0),
    .replay_tag_i      ('0),
    .replay_pending_i  (1'b0),
    .log_full_i        (1'b0),
    .rollback_allowed_i(released_any_q),
    .rollback_tag_i    (released_tag_q + tag_t'(1)),
    .retire_o          (retire),
    .vret_o            (vret),
    .kill_o            (kill),
    .rewind_o          (rewind),
    .push_o            (push_go),
    .issue_tag_o       (issue_tag),
    .append_o          (unused_append),
    .take_o            (unused_take),
    .read_tag_o        (unused_read_tag),
    .verify_tag_o      (verify_tag)
  );

  always_comb begin
    push = '0;
    push.valid = push_go;
    push.meta.waddr = WordAddrW'(store_waddr_i);
    push.meta.offset = store_offset_i;
    push.meta.strb = store_strb_i;
    push.meta.size = store_size_i;
    push.meta.target = store_target_i;
    push.meta.device = store_device_i;
    push.meta.tag = issue_tag;
    push.wdata = word_t'(store_data_i);
  end

  // Issue stops two epochs past the last release, as the epoch controller stalls it. Without
  // this a store could stay unreleased until the tags wrap around.
  localparam int unsigned ReleaseSpan = 2 * EpochLen;

  assign release_base = released_any_q ? released_tag_q : ResetTag - tag_t'(1);
  assign hold = ((issue_tag - release_base) > tag_t'(ReleaseSpan));

  // Release up to a verified tag, never behind the previous release
  tag_t release_tag;

  assign release_tag = verify_tag - tag_t'(1) - tag_t'(release_back_i);

  always_comb begin
    release_event = '0;
    release_event.valid = release_i;
    release_event.tag = release_tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_any_q <= 1'b0;
      released_tag_q <= '0;
    end else if (release_i) begin
      released_any_q <= 1'b1;
      released_tag_q <= release_tag;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (!drain_accept_i || sb_drain.valid);
    assume (!release_i || ((verify_tag != ResetTag) || released_any_q));
    assume (!release_i || tag_ge(release_tag, release_base));
    assume (!release_i || !rewind.valid);
  end

  // Properties
  fv_sb_check #(
    .CheckIntact(1'b1)
  ) u_sb_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (push),
    .full_o        (sb_full),
    .free_o        (sb_free),
    .empty_o       (sb_empty),
    .retire_i      (retire),
    .release_i     (release_event),
    .kill_i        (kill),
    .rewind_i      (rewind),
    .drain_o       (sb_drain),
    .drain_accept_i(drain_accept_i),
    .head_q        (u_store_buffer.head_q),
    .tail_q        (u_store_buffer.tail_q),
    .valid_q       (u_store_buffer.valid_q),
    .retired_q     (u_store_buffer.retired_q),
    .released_q    (u_store_buffer.released_q),
    .bad_q         (u_store_buffer.bad_q),
    .meta_q        (u_store_buffer.meta_q),
    .data_q        (u_store_buffer.data_q),
    .check_q       (u_store_buffer.check_q),
    .commit_tag_q  (u_store_buffer.commit_tag_q),
    .committed_q   (u_store_buffer.committed_q),
    .ostage_valid_q(u_store_buffer.ostage_valid_q),
    .ostage_q      (u_store_buffer.ostage_q)
  );

  // Harness invariants for the induction: tags counted from the last release
  function automatic tag_t since_base(tag_t tag);
    return tag - release_base - tag_t'(1);
  endfunction

  logic core_ordered;
  logic [SbDepth-1:0] entry_in_flight;

  assign core_ordered =
      (since_base(u_core.verify_tag_q) <= since_base(u_core.retire_tag_q)) &&
      (since_base(u_core.retire_tag_q) <= since_base(u_core.issue_tag_q)) &&
      (since_base(u_core.issue_tag_q) <= tag_t'(ReleaseSpan)) &&
      ((u_core.issue_tag_q - u_core.retire_tag_q) <= tag_t'(3)) &&
      !u_core.serial_open_q && (u_core.flight_device_q == '0);

  always_comb begin
    tag_t tag;
    for (int i = 0; i < SbDepth; i++) begin
      tag = u_sb_check.ref_meta_q[i].tag;
      entry_in_flight[i] = !u_sb_check.ref_valid_q[i] || u_sb_check.ref_released_q[i] || (
          (since_base(tag) < since_base(u_core.issue_tag_q)) &&
          (u_sb_check.ref_retired_q[i] == (since_base(tag) < since_base(u_core.retire_tag_q))) &&
          (u_sb_check.ref_retired_q[i] || u_core.flight_store_q[tag[1:0]]));
    end
  end

  always_comb begin
    if (rst_ni) begin
      CoreOrdered_P: assert (core_ordered);
      EntryInFlight_P: assert (&entry_in_flight);
      CommitTag_P: assert (u_store_buffer.commit_tag_q == release_base);
    end
  end

endmodule

// Epoch controller. We count the main core's retires into the open epoch and close it on the
// length, store buffer, log and serializing rules, or at the last retire when an instruction
// waits for a commit. Closed epochs wait in a two-deep queue and commit when their last
// instruction is verified, or with checkpointing off every verified instruction releases at once.
// A verified retire out of tag order raises ERR_LOCKSTEP and stops the stream until the rewind.
`include "dor_assert.svh"

module dor_epoch_ctrl
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Only the tag and flags of the retire bundles are needed here
  // verilator lint_off UNUSEDSIGNAL
  input retire_t       retire_i,
  input retire_t       vret_i,
  // verilator lint_on UNUSEDSIGNAL
  input logic          csr_ok_i,
  input logic          vcopy_ok_i,
  input rewind_t       rewind_i,
  input logic          ckpt_enable_i,
  input logic    [4:0] sb_watermark_i,
  input logic          sync_wait_i,
  input logic          wait_commit_i,
  input logic          core_reset_req_i,
  input logic          switch_hold_i,

  input logic [ SbPtrW-1:0] sb_free_i,
  input logic [LogPtrW-1:0] log_free_i,
  input logic [LogPtrW-1:0] log_mark_i,

  output logic       all_verified_o,
  output logic       stall_o,
  output tag_event_t commit_o,
  output logic       commit_ready_o,
  output logic       ckpt_valid_o,
  output release_t   release_o,
  output tag_event_t verified_o,
  output tag_t       verify_next_o,
  output tag_t       close_tag_o,
  output tag_t       retire_tag_o,
  output logic       vret_taken_o,
  output err_event_t err_order_o,
  output logic       tmr_mismatch_o
);

  typedef struct packed {
    tag_t               first;
    tag_t               last;
    logic [LogPtrW-1:0] log_ptr;
  } epoch_t;

  localparam int unsigned OutstandingW = TagW + 1;
  localparam int unsigned ClosedW = $bits(epoch_t) * NumEpochs;
  localparam logic [EpochCntW-1:0] EpochLast = EpochCntW'(EpochLen - 1);
  localparam logic [EpochCntW-1:0] EpochNear = EpochCntW'(EpochLen - StallMargin);

  // Order event detail: 0x31 in the top byte, the expected tag from bit 12, the received tag
  // from bit 0. The address is unmapped, like the comparator's signature detail.
  localparam word_t OrderDetailBase = 32'h3100_0000;
  localparam int unsigned OrderExpectedLsb = 12;

  logic mode_q, mode_d;
  logic ckpt_valid_q, ckpt_valid_d;
  logic [EpochCntW-1:0] count_q, count_d;
  tag_t open_first_q, open_first_d;
  tag_t last_retired_q, last_retired_d;
  tag_t verify_next_q, verify_next_d;
  logic verified_any_q, verified_any_d;
  logic [OutstandingW-1:0] outstanding_q, outstanding_d;
  epoch_t [NumEpochs-1:0] closed_q, closed_d;
  logic [1:0] closed_count_q, closed_count_d;

  // Tag order of the verified stream. Every legal gap in the tags comes with a rewind, which
  // sets the next tag, so a bundle with another tag can only come from an upset tag in a core
  // that no compare saw (the small build). We drop it and every bundle after it until the rewind,
  // so the commit, the release and the log never see the moved tags, and we report it once.
  logic tag_gap;
  logic vret_taken;
  logic order_error;
  logic order_stop_q, order_stop_d;
  err_event_t order_event_d;

  assign tag_gap = vret_i.valid && (vret_i.tag != verify_next_q);
  assign vret_taken = vret_i.valid && !tag_gap && !order_stop_q;
  assign order_error = tag_gap && !order_stop_q && !rewind_i.valid;
  assign order_stop_d = (order_stop_q || order_error) && !rewind_i.valid;
  assign vret_taken_o = vret_taken;

  always_comb begin
    order_event_d.valid = order_error;
    order_event_d.detail = OrderDetailBase |
        (word_t'(verify_next_q) << OrderExpectedLsb) | word_t'(vret_i.tag);
    order_event_d.parity = err_parity(order_event_d.detail);
  end

  // Verified position. A taken bundle carries verify_next_q, so we build the position and the
  // commit compares below from registers, and only the order compare lies between vret_i and
  // the commit.
  tag_t verified_tag;
  tag_t verified_prev;
  assign verified_prev = verify_next_q - tag_t'(1);
  assign verified_tag = vret_taken ? verify_next_q : verified_prev;
  assign verified_any_d = verified_any_q | vret_taken;

  assign verified_o.valid = verified_any_d;
  assign verified_o.tag = verified_tag;
  assign verify_next_o = verify_next_q;

  // Retire tag. The main core's own tag is not compared yet when it reaches us, and an upset
  // there can make a retire look older than everything verified. We number the retires
  // ourselves instead, since they come in tag order, and the lockstep flags the core's tag.
  tag_t retire_tag;
  assign retire_tag   = last_retired_q + tag_t'(1);
  assign retire_tag_o = retire_tag;

  // Retire into the open epoch
  logic retire_counted;
  logic forced_close;
  logic wait_close;
  logic close_now;
  tag_t close_tag;
  logic [SbPtrW-1:0] sb_limit;

  assign sb_limit = SbPtrW'(sb_watermark_i);
  assign retire_counted = mode_q && retire_i.valid && tag_ge(retire_tag, open_first_q);

  // The buffer and log rules close at once only with no closed epoch pending.
  // Otherwise we keep the request and close at the last retire after the
  // commit, because in-flight instructions could already be past a stall.
  logic buffer_close;
  logic defer_q, defer_d;

  assign buffer_close = retire_counted &&
      ((retire_i.store && (sb_free_i <= sb_limit)) ||
       (retire_i.dev_read && (log_free_i == '0)));

  always_comb begin
    forced_close = 1'b0;
    if (retire_counted) begin
      if (count_q >= EpochLast) begin
        forced_close = 1'b1;
      end
      if (retire_i.serial) begin
        forced_close = 1'b1;
      end
      if (buffer_close && (closed_count_q == 2'd0)) begin
        forced_close = 1'b1;
      end
    end
  end

  // A waiting instruction closes the epoch only when no closed epoch is pending,
  // for the same reason
  assign wait_close = mode_q && (sync_wait_i || wait_commit_i || defer_q) &&
      (closed_count_q == 2'd0) && ((count_q != '0) || retire_counted);
  assign close_now = (forced_close || wait_close) && !rewind_i.valid;
  assign close_tag = retire_counted ? retire_tag : last_retired_q;
  assign close_tag_o = rewind_i.valid ? rewind_i.tag - tag_t'(1) : close_tag;

  // Commit of the oldest closed epoch
  logic oldest_done;
  logic commit_ready;
  logic commit;
  logic late_commit;
  tag_t commit_tag;

  logic oldest_done_taken;
  logic oldest_done_prev;
  logic at_end_taken;
  logic at_end_prev;

  assign oldest_done_taken = tag_ge(verify_next_q, closed_q[0].last);
  assign oldest_done_prev = tag_ge(verified_prev, closed_q[0].last);
  assign at_end_taken = (verify_next_q == closed_q[0].last);
  assign at_end_prev = (verified_prev == closed_q[0].last);
  assign oldest_done = (closed_count_q != 2'd0) && verified_any_d &&
      (vret_taken ? oldest_done_taken : oldest_done_prev);

  // The verified copy has already taken a dropped bundle, so no commit may take it from then on
  assign commit_ready = mode_q && oldest_done && csr_ok_i && !rewind_i.valid && !order_stop_q &&
      !order_error;

  // A verified copy that fails its parity holds the commit. The checkpoint then keeps the
  // refusal until the rollback reloads the copy, so a commit held here never fires late.
  assign commit = commit_ready && vcopy_ok_i && !core_reset_req_i;

  // A commit held by csr_ok while the verified stream went on (a flag that stops the compares
  // comes before the checker reaches the epoch end) is late. It commits at the newest verified
  // tag, because the verified copy has already moved past the epoch end and every instruction
  // up to that tag is verified. Its release has no log mark, so the log frees what it has
  // verified.
  assign late_commit = commit && !(vret_taken ? at_end_taken : at_end_prev);
  assign commit_tag = late_commit ? verified_tag : closed_q[0].last;

  assign commit_o.valid = commit;
  assign commit_o.tag = commit_tag;
  assign commit_ready_o = commit_ready;

  // Release with checkpointing off follows every verified instruction
  logic insn_commit;
  assign insn_commit = !mode_q && vret_taken && csr_ok_i && !rewind_i.valid && !core_reset_req_i;

  always_comb begin
    release_o = '0;
    if (commit) begin
      release_o.valid = 1'b1;
      release_o.tag = commit_tag;
      release_o.epoch = !late_commit;
      release_o.log_ptr = closed_q[0].log_ptr;
    end else if (!mode_q && verified_any_d && csr_ok_i && !rewind_i.valid && !core_reset_req_i) begin
      release_o.valid = 1'b1;
      release_o.tag   = verified_tag;
    end
  end

  // Next state
  always_comb begin
    mode_d = mode_q;
    ckpt_valid_d = ckpt_valid_q;
    count_d = count_q;
    open_first_d = open_first_q;
    last_retired_d = retire_i.valid ? retire_tag : last_retired_q;
    verify_next_d = vret_taken ? verify_next_q + tag_t'(1) : verify_next_q;
    outstanding_d = outstanding_q;
    closed_d = closed_q;
    closed_count_d = closed_count_q;
    defer_d = defer_q;

    if (buffer_close && (closed_count_q != 2'd0)) begin
      defer_d = 1'b1;
    end

    if (retire_i.valid) begin
      outstanding_d = outstanding_d + OutstandingW'(1);
    end
    if (vret_taken) begin
      outstanding_d = outstanding_d - OutstandingW'(1);
    end

    if (retire_counted) begin
      count_d = count_q + EpochCntW'(1);
    end

    // Commit pops, close pushes
    if (commit) begin
      closed_d[0] = closed_q[1];
      closed_count_d = closed_count_d - 2'd1;
    end

    // The enable takes effect at a commit outside a rollback. A commit that switched
    // checkpointing off while the ladder rolls back would leave the rollback without its
    // checkpoint and release stores that the rewind then runs again.
    if (commit && !switch_hold_i) begin
      mode_d = ckpt_enable_i;
      ckpt_valid_d = ckpt_enable_i;
    end
    // A late commit also covers the verified part of the epochs behind it. In a commit cycle
    // only a counted retire can close, and its tag is never verified yet, so the epoch pushed
    // below is never empty.
    if (late_commit) begin
      if ((closed_count_q == 2'd2) && tag_ge(verified_tag, closed_q[1].last)) begin
        closed_count_d = 2'd0;
      end else if ((closed_count_q == 2'd2) && tag_ge(verified_tag, closed_q[1].first)) begin
        closed_d[0].first = verified_tag + tag_t'(1);
      end
      if (tag_ge(verified_tag, open_first_q)) begin
        open_first_d = verified_tag + tag_t'(1);
        if (count_d > EpochCntW'(open_first_d - open_first_q)) begin
          count_d = count_d - EpochCntW'(open_first_d - open_first_q);
        end else begin
          count_d = '0;
        end
      end
    end

    if (close_now) begin
      closed_d[closed_count_d[0]].first = open_first_d;
      closed_d[closed_count_d[0]].last = close_tag;
      closed_d[closed_count_d[0]].log_ptr = log_mark_i;
      closed_count_d = closed_count_d + 2'd1;
      open_first_d = close_tag + tag_t'(1);
      count_d = '0;
      defer_d = 1'b0;
    end

    // Checkpointing switched off at this commit: no epochs from here on
    if (commit && !switch_hold_i && !ckpt_enable_i) begin
      closed_count_d = 2'd0;
      count_d = '0;
    end

    // Switched on at a verified instruction: the unverified rest opens the epoch
    if (insn_commit && ckpt_enable_i) begin
      mode_d = 1'b1;
      open_first_d = verify_next_q + tag_t'(1);
      count_d = (outstanding_d >= OutstandingW'(EpochLen)) ? EpochLast : EpochCntW'(outstanding_d);
      closed_count_d = 2'd0;
    end

    // Rewind to the first tag executed again
    if (rewind_i.valid) begin
      verify_next_d = rewind_i.tag;
      last_retired_d = rewind_i.tag - tag_t'(1);
      outstanding_d = '0;
      defer_d = 1'b0;
      if (rewind_i.rollback || !mode_q) begin
        closed_count_d = 2'd0;
        open_first_d = rewind_i.tag;
        count_d = '0;
      end else begin
        // Retry: drop closed epochs that start at the tag and cut the one that
        // holds it just before the tag. A closed epoch must never hold an
        // instruction that is executed again, or a device load in it could wait
        // for its own epoch to commit.
        closed_count_d = closed_count_q;
        if ((closed_count_q == 2'd2) && tag_ge(closed_q[1].first, rewind_i.tag)) begin
          closed_count_d = 2'd1;
        end
        if ((closed_count_q != 2'd0) && tag_ge(closed_q[0].first, rewind_i.tag)) begin
          closed_count_d = 2'd0;
        end
        if (closed_count_d != closed_count_q) begin
          open_first_d = rewind_i.tag;
          count_d = '0;
        end else begin
          open_first_d = open_first_q;
          count_d = EpochCntW'(rewind_i.tag - open_first_q);
        end
        if ((closed_count_d != 2'd0) && tag_ge(
                closed_q[closed_count_d[1]].last, rewind_i.tag
            )) begin
          closed_d[closed_count_d[1]].last = rewind_i.tag - tag_t'(1);
          closed_d[closed_count_d[1]].log_ptr = log_mark_i;
          open_first_d = rewind_i.tag;
          count_d = '0;
        end
      end
    end
  end

  // Copy mismatches of the triplicated registers
  logic mode_mismatch;
  logic ckpt_valid_mismatch;
  logic count_mismatch;
  logic open_first_mismatch;
  logic last_retired_mismatch;
  logic verify_next_mismatch;
  logic verified_any_mismatch;
  logic outstanding_mismatch;
  logic closed_mismatch;
  logic closed_count_mismatch;
  logic defer_mismatch;
  logic order_stop_mismatch;
  logic order_valid_mismatch;

  // Every control register is triplicated, because no compare or check bit watches this
  // state and a single upset here stalls the pair or loses the epoch end.
  dor_tmr_reg #(
    .Width     ($bits(mode_q)),
    .ResetValue(1'b1)
  ) u_mode (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (mode_d),
    .q_o       (mode_q),
    .mismatch_o(mode_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(ckpt_valid_q)),
    .ResetValue(1'b0)
  ) u_ckpt_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ckpt_valid_d),
    .q_o       (ckpt_valid_q),
    .mismatch_o(ckpt_valid_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(count_q)),
    .ResetValue('0)
  ) u_count (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (count_d),
    .q_o       (count_q),
    .mismatch_o(count_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(open_first_q)),
    .ResetValue(ResetTag)
  ) u_open_first (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (open_first_d),
    .q_o       (open_first_q),
    .mismatch_o(open_first_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(last_retired_q)),
    .ResetValue(ResetTag - tag_t'(1))
  ) u_last_retired (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (last_retired_d),
    .q_o       (last_retired_q),
    .mismatch_o(last_retired_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(verify_next_q)),
    .ResetValue(ResetTag)
  ) u_verify_next (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (verify_next_d),
    .q_o       (verify_next_q),
    .mismatch_o(verify_next_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(verified_any_q)),
    .ResetValue(1'b0)
  ) u_verified_any (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (verified_any_d),
    .q_o       (verified_any_q),
    .mismatch_o(verified_any_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(outstanding_q)),
    .ResetValue('0)
  ) u_outstanding (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (outstanding_d),
    .q_o       (outstanding_q),
    .mismatch_o(outstanding_mismatch)
  );

  dor_tmr_reg #(
    .Width     (ClosedW),
    .ResetValue('0)
  ) u_closed (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (ClosedW'(closed_d)),
    .q_o       (closed_q),
    .mismatch_o(closed_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(closed_count_q)),
    .ResetValue(2'd0)
  ) u_closed_count (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (closed_count_d),
    .q_o       (closed_count_q),
    .mismatch_o(closed_count_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(defer_q)),
    .ResetValue(1'b0)
  ) u_defer (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (defer_d),
    .q_o       (defer_q),
    .mismatch_o(defer_mismatch)
  );

  dor_tmr_reg #(
    .Width     ($bits(order_stop_q)),
    .ResetValue(1'b0)
  ) u_order_stop (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (order_stop_d),
    .q_o       (order_stop_q),
    .mismatch_o(order_stop_mismatch)
  );

  // Order event. Only the valid bit is triplicated, as for the store buffer's events.
  logic  order_valid_q;
  word_t order_detail_q;
  logic  order_parity_q;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_order_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (order_event_d.valid),
    .q_o       (order_valid_q),
    .mismatch_o(order_valid_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_detail_q <= '0;
      order_parity_q <= 1'b0;
    end else begin
      order_detail_q <= order_event_d.detail;
      order_parity_q <= order_event_d.parity;
    end
  end

  assign err_order_o = '{valid: order_valid_q, detail: order_detail_q, parity: order_parity_q};

  assign tmr_mismatch_o = |{mode_mismatch, ckpt_valid_mismatch, count_mismatch,
                            open_first_mismatch, last_retired_mismatch, verify_next_mismatch,
                            verified_any_mismatch, outstanding_mismatch, closed_mismatch,
                            closed_count_mismatch, defer_mismatch, order_stop_mismatch,
                            order_valid_mismatch};

  // Outputs
  assign stall_o = mode_q &&
      ((closed_count_q == 2'd2) || ((closed_count_q == 2'd1) && (count_q >= EpochNear)));
  assign all_verified_o = (outstanding_q == '0);
  assign ckpt_valid_o = ckpt_valid_q;

  // Assertions
  `DOR_COVER(DeferredClose_C, wait_close && defer_q)
  `DOR_COVER(WaitClose_C, wait_close && !defer_q)
  `DOR_COVER(EarlyStall_C, stall_o && (closed_count_q == 2'd1))
  `DOR_COVER(CommitHeld_C, oldest_done && !csr_ok_i)
  `DOR_COVER(CommitHeldByCopy_C, commit_ready && !vcopy_ok_i)
  `DOR_COVER(LateCommit_C, late_commit)
  `DOR_COVER(LateCommitCoversNext_C, late_commit && (closed_count_q == 2'd2))
  `DOR_COVER(CoreTagDiffers_C, retire_i.valid && (retire_i.tag != retire_tag))
  `DOR_COVER(RetryCutsEpoch_C, rewind_i.valid && !rewind_i.rollback && (closed_count_q != 2'd0))
  `DOR_ASSERT(CommitNeedsCopy_A, commit_o.valid |-> vcopy_ok_i)
  `DOR_ASSERT(ClosedBounded_A, closed_count_q <= 2'd2)
  `DOR_ASSERT(NoThirdEpoch_A, (closed_count_q == 2'd2) |-> !retire_counted)
  `DOR_ASSERT(NoCloseOverflow_A, close_now |-> (closed_count_q < 2'd2) || commit)
  `DOR_ASSERT(ClosedRetired_A, (closed_count_q != 2'd0) |-> !tag_ge(
                               closed_q[closed_count_q[1]].last,
                               verify_next_q + tag_t'(outstanding_q)))
  `DOR_ASSERT(CountBounded_A, count_q <= EpochCntW'(EpochLen))
  `DOR_COVER(OrderError_C, order_error)
  `DOR_COVER(OrderStopAtRewind_C, order_stop_q && rewind_i.valid)
  `DOR_ASSERT(VerifiedInOrder_A, vret_taken |-> (vret_i.tag == verify_next_q))
  `DOR_ASSERT(OrderReported_A, (tag_gap && !order_stop_q && !rewind_i.valid) |=> err_order_o.valid)
  `DOR_ASSERT(NoCommitAfterOrderError_A, order_stop_q |-> !commit_o.valid)
  `DOR_ASSERT(VerifiedRetired_A, vret_taken |-> (outstanding_q != '0) || retire_i.valid)
  `DOR_ASSERT_INIT(OrderDetailFits_A, TagW <= OrderExpectedLsb)
  `DOR_ASSERT_KNOWN(StallKnown_A, stall_o)
  `DOR_ASSERT_KNOWN(CommitKnown_A, commit_o.valid)

endmodule

// Escalation ladder: retry-class errors are only logged, a rollback-class error
// asks the recovery unit for a rollback, and a reset-class error drains the
// released stores for a bounded time and then holds the core complex in reset.
// A rollback that cannot be trusted comes back as ERR_ROLLBACK_FAIL through
// classification, and a reset-class error while a reset is pending or inside the
// reboot window enters safe mode, which only power-on reset or the keyed release ends.
`include "dor_assert.svh"

module dor_escalation
  import dor_pkg::*;
  import dor_safety_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  class_event_t                   class_event_i,
  input  logic                           ckpt_valid_i,
  input  tag_event_t                     commit_i,
  input  logic                           rollback_done_i,
  input  logic         [   SbCountW-1:0] released_pending_i,
  input  logic         [DrainBoundW-1:0] drain_bound_i,
  input  word_t                          reboot_window_i,
  input  logic                           safe_release_i,
  output logic                           rollback_req_o,
  output logic                           core_reset_req_o,
  output logic                           safe_mode_o,
  output logic                           reset_start_o,
  output err_event_t                     fail_event_o,
  output err_event_t                     drop_event_o,
  output esc_state_e                     state_o,
  output logic                           await_commit_o,
  output logic                           in_window_o
);

  // Core complex held in reset this long before release
  localparam int unsigned HoldCycles = 8;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  // A rollback takes a few hundred cycles; one that has not finished by then never will
  localparam int unsigned RollbackLimit = 2048;
  localparam int unsigned RollbackW = $clog2(RollbackLimit + 1);

  // ERR_ROLLBACK_FAIL detail bits
  localparam int unsigned FailNoCkptBit = 0;
  localparam int unsigned FailNoCommitBit = 1;
  localparam int unsigned FailTimeoutBit = 2;

  esc_state_e                   state_q;
  esc_state_e                   state_d;
  logic                         await_commit_q;
  logic                         await_commit_d;
  word_t                        window_q;
  logic       [DrainBoundW-1:0] drain_q;
  logic       [      HoldW-1:0] hold_q;
  logic       [  RollbackW-1:0] rollback_q;

  logic                         is_safe;
  logic                         is_reset;
  logic                         is_rollback;
  logic                         in_window;
  logic                         drain_done;
  logic                         drain_expired;
  logic                         rollback_timeout;

  assign is_safe          = class_event_i.valid && (class_event_i.cls == ECLS_SAFE);
  assign is_reset         = class_event_i.valid && (class_event_i.cls == ECLS_RESET);
  assign is_rollback      = class_event_i.valid && (class_event_i.cls == ECLS_ROLLBACK);
  assign in_window        = (window_q != '0);

  assign drain_done       = (released_pending_i == '0);
  assign drain_expired    = (drain_q >= drain_bound_i);
  assign rollback_timeout = (rollback_q == RollbackW'(RollbackLimit));

  // Ladder
  logic  rollback_req;
  logic  fail_valid;
  word_t fail_detail;
  logic  drop_valid;
  logic  reset_start;

  always_comb begin
    state_d        = state_q;
    await_commit_d = await_commit_q;
    rollback_req   = 1'b0;
    fail_valid     = 1'b0;
    fail_detail    = '0;
    drop_valid     = 1'b0;
    reset_start    = 1'b0;

    unique case (state_q)
      ESC_RUN: begin
        if (commit_i.valid) begin
          await_commit_d = 1'b0;
        end
        if (is_safe || (is_reset && in_window)) begin
          state_d = ESC_SAFE;
        end else if (is_reset) begin
          state_d = ESC_DRAIN;
        end else if (is_rollback) begin
          if (!ckpt_valid_i || await_commit_q) begin
            fail_valid                   = 1'b1;
            fail_detail[FailNoCkptBit]   = !ckpt_valid_i;
            fail_detail[FailNoCommitBit] = await_commit_q;
          end else begin
            rollback_req   = 1'b1;
            await_commit_d = 1'b1;
            state_d        = ESC_ROLLBACK;
          end
        end
      end

      // Commits seen before the rollback completes belong to the discarded epochs
      ESC_ROLLBACK: begin
        if (is_safe || (is_reset && in_window)) begin
          state_d = ESC_SAFE;
        end else if (is_reset) begin
          state_d = ESC_DRAIN;
        end else if (is_rollback) begin
          fail_valid                   = 1'b1;
          fail_detail[FailNoCommitBit] = 1'b1;
          state_d                      = ESC_RUN;
        end else if (rollback_timeout) begin
          fail_valid                  = 1'b1;
          fail_detail[FailTimeoutBit] = 1'b1;
          state_d                     = ESC_RUN;
        end else if (rollback_done_i) begin
          state_d = ESC_RUN;
        end
      end

      ESC_DRAIN: begin
        if (is_safe || is_reset) begin
          state_d = ESC_SAFE;
        end else if (drain_done || drain_expired) begin
          drop_valid  = !drain_done;
          reset_start = 1'b1;
          state_d     = ESC_HOLD;
        end
      end

      ESC_HOLD: begin
        if (is_safe || is_reset) begin
          state_d = ESC_SAFE;
        end else if (hold_q == HoldW'(HoldCycles)) begin
          await_commit_d = 1'b0;
          state_d        = ESC_RUN;
        end
      end

      ESC_SAFE: begin
        if (safe_release_i) begin
          await_commit_d = 1'b0;
          state_d        = ESC_RUN;
        end
      end

      default: state_d = ESC_SAFE;
    endcase
  end

  // State and timers
  logic release_now;

  assign release_now = (state_q inside {ESC_HOLD, ESC_SAFE}) && (state_d == ESC_RUN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ESC_RUN;
      await_commit_q <= 1'b0;
      window_q       <= '0;
      drain_q        <= '0;
      hold_q         <= '0;
      rollback_q     <= '0;
    end else begin
      state_q        <= state_d;
      await_commit_q <= await_commit_d;

      if (release_now) begin
        window_q <= reboot_window_i;
      end else if (in_window) begin
        window_q <= window_q - 1'b1;
      end

      if (state_q == ESC_DRAIN && !drain_expired) begin
        drain_q <= drain_q + 1'b1;
      end else if (state_q != ESC_DRAIN) begin
        drain_q <= '0;
      end

      if (state_q == ESC_HOLD) begin
        hold_q <= hold_q + 1'b1;
      end else begin
        hold_q <= '0;
      end

      if (state_q == ESC_ROLLBACK && !rollback_timeout) begin
        rollback_q <= rollback_q + 1'b1;
      end else if (state_q != ESC_ROLLBACK) begin
        rollback_q <= '0;
      end
    end
  end

  // Outputs, registered
  logic       rollback_req_q;
  logic       reset_start_q;
  err_event_t fail_event_q;
  err_event_t drop_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_req_q <= 1'b0;
      reset_start_q  <= 1'b0;
      fail_event_q   <= '0;
      drop_event_q   <= '0;
    end else begin
      rollback_req_q      <= rollback_req;
      reset_start_q       <= reset_start;
      fail_event_q.valid  <= fail_valid;
      fail_event_q.detail <= fail_detail;
      drop_event_q.valid  <= drop_valid;
      drop_event_q.detail <= word_t'(released_pending_i);
    end
  end

  assign rollback_req_o   = rollback_req_q;
  assign reset_start_o    = reset_start_q;
  assign fail_event_o     = fail_event_q;
  assign drop_event_o     = drop_event_q;
  assign core_reset_req_o = (state_q == ESC_HOLD) || (state_q == ESC_SAFE);
  assign safe_mode_o      = (state_q == ESC_SAFE);
  assign state_o          = state_q;
  assign await_commit_o   = await_commit_q;
  assign in_window_o      = in_window;

  // Only the fact of a commit matters here, not its tag
  logic unused_bits;
  assign unused_bits = ^commit_i.tag;

  `DOR_ASSERT(SafeHoldsReset, safe_mode_o |-> core_reset_req_o)
  `DOR_ASSERT(SafeIsSticky, safe_mode_o && !safe_release_i |=> safe_mode_o)
  `DOR_ASSERT(RollbackIsPulse, rollback_req_o |=> !rollback_req_o)
  `DOR_ASSERT(RollbackNeedsCheckpoint, rollback_req && state_q == ESC_RUN |-> ckpt_valid_i)
  `DOR_ASSERT(DrainBounded, state_q == ESC_DRAIN && drain_expired |=> state_q != ESC_DRAIN)
  `DOR_ASSERT(ResetInDrainIsSafe, state_q == ESC_DRAIN && is_reset |=> safe_mode_o)
  `DOR_ASSERT(HoldReleases, state_q == ESC_HOLD |-> hold_q <= HoldW'(HoldCycles))
  `DOR_ASSERT_KNOWN(StateKnown, state_q)
  `DOR_COVER(DrainDropped, drop_valid)
  `DOR_COVER(RollbackTimedOut, state_q == ESC_ROLLBACK && rollback_timeout)

endmodule

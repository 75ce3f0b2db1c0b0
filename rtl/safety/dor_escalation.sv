// Escalation ladder: retry-class errors are only logged, a rollback-class error
// asks the recovery unit for a rollback, and a reset-class error drains the
// released stores for a bounded time and then holds the core complex in reset.
// Released stores still waiting in the first cycle of the reset request, or of
// safe mode, are counted in ERR_STORE_DROP.
// A rollback may wait for a device read behind four AHB transfers, so its time-out grows by
// five data phases of the AHB timeout. While a rollback or a core reset is on its way, device
// loads are kept at their gate, because the answer of a read that left then would be lost.
// We allow two rollbacks to one checkpoint. An error during a rollback waits for
// its end, and a third error before a commit, like a rollback that cannot be
// trusted, comes back as ERR_ROLLBACK_FAIL through classification. A reset-class
// error while a reset is pending or inside the reboot window enters safe mode,
// which only power-on reset or the keyed release ends.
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
  input  logic         [AhbTimeoutW-1:0] ahb_timeout_i,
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
  output logic                           irq_hold_o,
  output logic                           rollback_pending_o,
  output logic                           device_hold_o,
  output logic                           in_window_o,
  output logic                           tmr_mismatch_o
);

  // Core complex held in reset this long before release
  localparam int unsigned HoldCycles = 8;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  // A rollback takes a few hundred cycles besides its wait for a device read; one that has not
  // finished by then never will
  localparam int unsigned RollbackLimit = 2048;
  localparam int unsigned LoadPhases = 5;
  localparam int unsigned PhaseMax = 2 ** AhbTimeoutW;
  localparam int unsigned RollbackW = $clog2(RollbackLimit + LoadPhases * PhaseMax + 1);

  // Rollbacks to one checkpoint
  localparam int unsigned RollbackBudget = 2;
  localparam int unsigned BudgetW = $clog2(RollbackBudget + 1);

  // ERR_ROLLBACK_FAIL detail bits
  localparam int unsigned FailNoCkptBit = 0;
  localparam int unsigned FailBudgetBit = 1;
  localparam int unsigned FailTimeoutBit = 2;

  // Copy mismatches of the triplicated registers
  logic budget_mismatch;
  logic state_mismatch;

  assign tmr_mismatch_o = budget_mismatch || state_mismatch;

  typedef struct packed {
    logic [BudgetW-1:0] count;
    logic               pending;
  } budget_t;

  // Ladder state, its timers and the valid bits of its outputs
  typedef struct packed {
    esc_state_e             state;
    word_t                  window;
    logic [DrainBoundW-1:0] drain;
    logic [HoldW-1:0]       hold;
    logic [RollbackW-1:0]   rollback;
    logic                   rollback_req;
    logic                   reset_start;
    logic                   fail_valid;
    logic                   drop_valid;
    logic                   reset_first;
  } control_t;

  localparam control_t ControlReset = '{state: ESC_RUN, default: '0};

  control_t                     control_q;
  control_t                     control_d;
  esc_state_e                   state_q;
  esc_state_e                   state_d;
  budget_t                      budget_q;
  budget_t                      budget_d;
  word_t                        window_q;
  logic       [DrainBoundW-1:0] drain_q;
  logic       [      HoldW-1:0] hold_q;
  logic       [  RollbackW-1:0] rollback_q;

  assign state_q    = control_q.state;
  assign window_q   = control_q.window;
  assign drain_q    = control_q.drain;
  assign hold_q     = control_q.hold;
  assign rollback_q = control_q.rollback;

  logic is_safe;
  logic is_reset;
  logic is_rollback;
  logic in_window;
  logic drain_done;
  logic stores_left;
  logic drain_expired;
  logic rollback_timeout;
  logic budget_spent;

  assign is_safe       = class_event_i.valid && (class_event_i.cls == ECLS_SAFE);
  assign is_reset      = class_event_i.valid && (class_event_i.cls == ECLS_RESET);
  assign is_rollback   = class_event_i.valid && (class_event_i.cls == ECLS_ROLLBACK);
  assign in_window     = (window_q != '0);

  assign drain_done    = (released_pending_i == '0);
  assign stores_left   = !drain_done;
  assign drain_expired = (drain_q >= drain_bound_i);
  // A timeout of 0 is off and counts as its largest value
  logic [RollbackW-1:0] phase_cycles;
  logic [RollbackW-1:0] rollback_limit;

  assign phase_cycles = (ahb_timeout_i == '0) ? RollbackW'(PhaseMax) : RollbackW'(ahb_timeout_i);
  assign rollback_limit = RollbackW'(RollbackLimit) + RollbackW'(LoadPhases) * phase_cycles;
  assign rollback_timeout = (rollback_q >= rollback_limit);
  assign budget_spent = (budget_q.count == BudgetW'(RollbackBudget));

  // Ladder
  logic  rollback_req;
  logic  fail_valid;
  word_t fail_detail;
  logic  reset_start;
  logic  rollback_again;

  always_comb begin
    state_d        = state_q;
    budget_d       = budget_q;
    rollback_req   = 1'b0;
    rollback_again = 1'b0;
    fail_valid     = 1'b0;
    fail_detail    = '0;
    reset_start    = 1'b0;

    unique case (state_q)
      // A commit in the cycle we take a rollback-class error does not count, so the decision
      // rests on registered state only and never on the commit of the same cycle.
      ESC_RUN: begin
        if (commit_i.valid && !is_rollback) begin
          budget_d.count = '0;
        end
        if (is_safe || (is_reset && in_window)) begin
          state_d = ESC_SAFE;
        end else if (is_reset) begin
          state_d = ESC_DRAIN;
        end else if (is_rollback) begin
          if (!ckpt_valid_i || budget_spent) begin
            fail_valid                 = 1'b1;
            fail_detail[FailNoCkptBit] = !ckpt_valid_i;
            fail_detail[FailBudgetBit] = budget_spent;
          end else begin
            rollback_req   = 1'b1;
            budget_d.count = budget_q.count + 1'b1;
            state_d        = ESC_ROLLBACK;
          end
        end
      end

      // Commits seen before the rollback completes belong to the discarded epochs. An error
      // in the cycle of the completion still counts as one during the rollback.
      ESC_ROLLBACK: begin
        if (is_safe || (is_reset && in_window)) begin
          budget_d.pending = 1'b0;
          state_d          = ESC_SAFE;
        end else if (is_reset) begin
          budget_d.pending = 1'b0;
          state_d          = ESC_DRAIN;
        end else if (is_rollback && budget_spent) begin
          fail_valid                 = 1'b1;
          fail_detail[FailBudgetBit] = 1'b1;
          budget_d.pending           = 1'b0;
          state_d                    = ESC_RUN;
        end else if (rollback_timeout) begin
          fail_valid                  = 1'b1;
          fail_detail[FailTimeoutBit] = 1'b1;
          budget_d.pending            = 1'b0;
          state_d                     = ESC_RUN;
        end else if (rollback_done_i && (budget_q.pending || is_rollback)) begin
          budget_d.pending = 1'b0;
          if (!ckpt_valid_i) begin
            fail_valid                 = 1'b1;
            fail_detail[FailNoCkptBit] = 1'b1;
            state_d                    = ESC_RUN;
          end else begin
            rollback_req   = 1'b1;
            rollback_again = 1'b1;
            budget_d.count = budget_q.count + 1'b1;
          end
        end else if (is_rollback) begin
          budget_d.pending = 1'b1;
        end else if (rollback_done_i) begin
          state_d = ESC_RUN;
        end
      end

      ESC_DRAIN: begin
        if (is_safe || is_reset) begin
          state_d = ESC_SAFE;
        end else if (drain_done || drain_expired) begin
          reset_start = 1'b1;
          state_d     = ESC_HOLD;
        end
      end

      ESC_HOLD: begin
        if (is_safe || is_reset) begin
          state_d = ESC_SAFE;
        end else if (hold_q == HoldW'(HoldCycles)) begin
          budget_d = '0;
          state_d  = ESC_RUN;
        end
      end

      ESC_SAFE: begin
        if (safe_release_i) begin
          budget_d = '0;
          state_d  = ESC_RUN;
        end
      end

      default: state_d = ESC_SAFE;
    endcase
  end

  // Release to RUN
  logic release_now;

  assign release_now = (state_q inside {ESC_HOLD, ESC_SAFE}) && (state_d == ESC_RUN);

  // The epoch unit neither releases nor drains while the reset is requested, and the reset
  // takes the store buffer at the next edge. The released stores of the first cycle of the
  // request are therefore exactly the ones lost, whether the drain ended, hit its bound or was
  // skipped for safe mode.
  logic reset_req_d;
  logic reset_first;
  logic drop_valid;

  assign reset_req_d = (state_d == ESC_HOLD) || (state_d == ESC_SAFE);
  assign reset_first = control_q.reset_first;
  assign drop_valid  = reset_first && stores_left;

  // Budget
  dor_tmr_reg #(
    .Width     ($bits(budget_t)),
    .ResetValue('0)
  ) u_budget (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (budget_d),
    .q_o       (budget_q),
    .mismatch_o(budget_mismatch)
  );

  // Timers
  always_comb begin
    control_d.state  = state_d;

    control_d.window = window_q;
    if (release_now) begin
      control_d.window = reboot_window_i;
    end else if (in_window) begin
      control_d.window = window_q - 1'b1;
    end

    control_d.drain = drain_q;
    if (state_q == ESC_DRAIN && !drain_expired) begin
      control_d.drain = drain_q + 1'b1;
    end else if (state_q != ESC_DRAIN) begin
      control_d.drain = '0;
    end

    control_d.hold = '0;
    if (state_q == ESC_HOLD) begin
      control_d.hold = hold_q + 1'b1;
    end

    control_d.rollback = rollback_q;
    if (state_q != ESC_ROLLBACK || rollback_again) begin
      control_d.rollback = '0;
    end else if (!rollback_timeout) begin
      control_d.rollback = rollback_q + 1'b1;
    end

    control_d.rollback_req = rollback_req;
    control_d.reset_start  = reset_start;
    control_d.fail_valid   = fail_valid;
    control_d.drop_valid   = drop_valid;
    control_d.reset_first  = reset_req_d && !core_reset_req_o;
  end

  // The state, the timers and the output valid bits are triplicated. An upset of any of them
  // would start a rollback or a core reset, or enter safe mode, and no compare sees it.
  dor_tmr_reg #(
    .Width     ($bits(control_t)),
    .ResetValue(ControlReset)
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (control_d),
    .q_o       (control_q),
    .mismatch_o(state_mismatch)
  );

  // Event details stay single, because their parity is checked on the way to the log and they
  // act on nothing
  word_t fail_detail_q;
  logic  fail_parity_q;
  word_t drop_detail_q;
  logic  drop_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_detail_q <= '0;
      fail_parity_q <= 1'b0;
      drop_detail_q <= '0;
      drop_parity_q <= 1'b0;
    end else begin
      fail_detail_q <= fail_detail;
      fail_parity_q <= err_parity(fail_detail);
      drop_detail_q <= word_t'(released_pending_i);
      drop_parity_q <= err_parity(word_t'(released_pending_i));
    end
  end

  assign rollback_req_o = control_q.rollback_req;
  assign reset_start_o = control_q.reset_start;
  assign fail_event_o.valid = control_q.fail_valid;
  assign fail_event_o.detail = fail_detail_q;
  assign fail_event_o.parity = fail_parity_q;
  assign drop_event_o.valid = control_q.drop_valid;
  assign drop_event_o.detail = drop_detail_q;
  assign drop_event_o.parity = drop_parity_q;
  assign core_reset_req_o = (state_q == ESC_HOLD) || (state_q == ESC_SAFE);
  assign safe_mode_o = (state_q == ESC_SAFE);
  assign state_o = state_q;
  assign await_commit_o = (budget_q.count != '0);
  assign in_window_o = in_window;

  // Interrupts wait while a rollback budget is in use, so the commit that gives the budget back
  // is the program's own and a stuck unit still climbs the ladder. Without a valid checkpoint no
  // commit may come to clear the count, and a rollback-class error resets the core anyway.
  assign irq_hold_o = await_commit_o && ckpt_valid_i;

  // From the cycle a rollback-class error is taken until the rollback ends, a commit must not
  // switch checkpointing, because the rollback still needs the checkpoint it was decided on
  assign rollback_pending_o = is_rollback || (state_q == ESC_ROLLBACK);

  // Device loads wait at their gate from a rollback-class error until the ladder runs again,
  // after the rollback or after the release of the core reset it escalated to. An
  // ERR_ROLLBACK_FAIL leaves the ladder running for the two cycles it takes to come back as a
  // reset-class event, so its valid bit and that event hold the gate too.
  assign device_hold_o       = is_rollback || is_reset || is_safe || control_q.fail_valid ||
                               (state_q != ESC_RUN);

  // Only the fact of a commit matters here, not its tag
  logic unused_bits;
  assign unused_bits = ^commit_i.tag;

  `DOR_ASSERT(SafeHoldsReset, safe_mode_o |-> core_reset_req_o)
  `DOR_ASSERT(SafeIsSticky, safe_mode_o && !safe_release_i |=> safe_mode_o)
  `DOR_ASSERT(RollbackIsPulse, rollback_req_o |=> !rollback_req_o)
  `DOR_ASSERT(RollbackNeedsCheckpoint, rollback_req |-> ckpt_valid_i)
  `DOR_ASSERT(BudgetBounded, budget_q.count <= BudgetW'(RollbackBudget))
  `DOR_ASSERT(RollbackWithinBudget, rollback_req |-> budget_q.count < BudgetW'(RollbackBudget))
  `DOR_ASSERT(PendingOnlyInRollback, budget_q.pending |-> state_q == ESC_ROLLBACK)
  `DOR_ASSERT(PendingHasBudget, budget_q.pending |-> !budget_spent)
  `DOR_ASSERT(
      RollbackBounded,
      state_q == ESC_ROLLBACK |-> rollback_q <= RollbackW'(RollbackLimit + LoadPhases * PhaseMax))
  `DOR_ASSERT(HoldInRollback, state_q == ESC_ROLLBACK |-> device_hold_o)
  `DOR_ASSERT(DrainBounded, state_q == ESC_DRAIN && drain_expired |=> state_q != ESC_DRAIN)
  `DOR_ASSERT(ResetInDrainIsSafe, state_q == ESC_DRAIN && is_reset |=> safe_mode_o)
  `DOR_ASSERT(DropAtResetRequest, drop_valid |-> core_reset_req_o)
  `DOR_ASSERT(HoldReleases, state_q == ESC_HOLD |-> hold_q <= HoldW'(HoldCycles))
  `DOR_ASSERT_KNOWN(StateKnown, state_q)
  `DOR_COVER(DrainDropped, drop_valid && state_q == ESC_HOLD)
  `DOR_COVER(SafeDropped, drop_valid && state_q == ESC_SAFE)
  `DOR_COVER(RollbackTimedOut, state_q == ESC_ROLLBACK && rollback_timeout)
  `DOR_COVER(PendingRollback, rollback_again)
  `DOR_COVER(BudgetSpent, is_rollback && budget_spent)

endmodule

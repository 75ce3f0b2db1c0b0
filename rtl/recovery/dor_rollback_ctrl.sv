// Rollback sequencer
`include "dor_assert.svh"

// On a rollback request we flush, wait for the outstanding loads and for any checkpoint
// repair, rewind the epoch unit to the checkpoint and restore both cores and the verified
// copy from the epoch checkpoint. A checkpoint that fails its check at the restore sends us
// back to the wait, so the repair can finish and the rewind is repeated with a checked tag.
// A device read past its gate may sit behind four AHB transfers, so the wait for busy loads
// grows by five data phases of the AHB timeout. A lost checkpoint or a wait that runs past its
// limit ends in ERR_CKPT_RESTORE, which the safety manager answers with a core reset. No
// compare watches this sequencer, so every flop of it is triplicated.
module dor_rollback_ctrl
  import dor_pkg::*;
  import dor_recovery_pkg::*;
#(
  parameter int unsigned WaitLimit = 255,
  parameter int unsigned TimeoutW  = 16
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                rollback_req_i,
  input logic                ckpt_valid_i,
  input logic                loads_idle_i,
  input logic [TimeoutW-1:0] ahb_timeout_i,
  input logic                src_bad_i,
  input logic                repairing_i,
  input logic                lost_i,
  input tag_t                ckpt_tag_i,

  output logic       flush_o,
  output logic       restore_valid_o,
  output logic       reload_o,
  output logic       restart_o,
  output rewind_t    rewind_o,
  output logic       settle_o,
  output logic       restoring_o,
  output logic       busy_o,
  output logic       done_o,
  output err_event_t err_restore_o,
  output logic       tmr_mismatch_o
);

  // Data phases a device read past its gate may wait for, its own included
  localparam int unsigned LoadPhases = 5;
  localparam int unsigned PhaseMax = 2 ** TimeoutW;
  localparam int unsigned WaitW = $clog2(WaitLimit + LoadPhases * PhaseMax + 1);

  // Detail of ERR_CKPT_RESTORE when the loads never drained
  localparam word_t DetailTimeout = '1;

  typedef enum logic [2:0] {
    ROLLBACK_IDLE,
    ROLLBACK_WAIT,
    ROLLBACK_CHECK,
    ROLLBACK_SETTLE,
    ROLLBACK_RESTORE,
    ROLLBACK_RESTART,
    ROLLBACK_HOLD
  } rollback_state_e;

  rollback_state_e             state_q;
  rollback_state_e             state_d;
  logic            [WaitW-1:0] wait_q;
  logic            [WaitW-1:0] wait_d;
  logic                        fail;
  word_t                       fail_detail;

  // Longest wait for busy loads. A timeout of 0 is off and counts as its largest value.
  logic            [WaitW-1:0] phase_cycles;
  logic            [WaitW-1:0] load_limit;
  logic                        idle_expired;
  logic                        busy_expired;

  assign phase_cycles = (ahb_timeout_i == '0) ? WaitW'(PhaseMax) : WaitW'(ahb_timeout_i);
  assign load_limit   = WaitW'(WaitLimit) + WaitW'(LoadPhases) * phase_cycles;
  assign idle_expired = loads_idle_i && (wait_q >= WaitW'(WaitLimit));
  assign busy_expired = !loads_idle_i && (wait_q >= load_limit);

  always_comb begin
    state_d = state_q;
    flush_o = 1'b0;
    restore_valid_o = 1'b0;
    reload_o = 1'b0;
    restart_o = 1'b0;
    done_o = 1'b0;
    rewind_o = '0;
    rewind_o.rollback = 1'b1;
    rewind_o.tag = ckpt_tag_i;
    settle_o = 1'b0;
    restoring_o = 1'b0;
    fail = 1'b0;
    fail_detail = DetailTimeout;

    unique case (state_q)
      ROLLBACK_IDLE: begin
        if (rollback_req_i && ckpt_valid_i) begin
          flush_o = 1'b1;
          state_d = ROLLBACK_WAIT;
        end
      end
      // A lost checkpoint skips the repair gate, so the restore fails at once with the tag
      ROLLBACK_WAIT: begin
        if (loads_idle_i && (wait_q > WaitW'(Stagger)) && (!repairing_i || lost_i)) begin
          state_d = ROLLBACK_CHECK;
        end else if (idle_expired || busy_expired) begin
          fail = 1'b1;
          if (loads_idle_i) begin
            fail_detail = RestoreDetailRepair | word_t'(ckpt_tag_i);
          end
          state_d = ROLLBACK_IDLE;
        end
      end
      // Rewind two cycles ahead of the restore: a device load voided by the rewind is
      // answered in the next cycle, and that answer must reach the flushed core before the
      // restore clears its response queue
      ROLLBACK_CHECK: begin
        rewind_o.valid = 1'b1;
        state_d = ROLLBACK_SETTLE;
      end
      ROLLBACK_SETTLE: begin
        settle_o = 1'b1;
        state_d  = ROLLBACK_RESTORE;
      end
      // The wait is entered again with its count at zero, so a repeated rewind gets a whole
      // wait of its own
      ROLLBACK_RESTORE: begin
        if (src_bad_i && lost_i) begin
          fail = 1'b1;
          fail_detail = word_t'(ckpt_tag_i);
          state_d = ROLLBACK_IDLE;
        end else if (src_bad_i) begin
          state_d = ROLLBACK_WAIT;
        end else begin
          restore_valid_o = 1'b1;
          reload_o = 1'b1;
          restoring_o = 1'b1;
          state_d = ROLLBACK_RESTART;
        end
      end
      // The checker takes the restore bus two cycles after the main core, so the checkpoint
      // stays still until the done cycle
      ROLLBACK_RESTART: begin
        restart_o = 1'b1;
        restoring_o = 1'b1;
        state_d = ROLLBACK_HOLD;
      end
      ROLLBACK_HOLD: begin
        done_o = 1'b1;
        restoring_o = 1'b1;
        state_d = ROLLBACK_IDLE;
      end
      default: begin
        state_d = ROLLBACK_IDLE;
      end
    endcase
  end

  always_comb begin
    wait_d = wait_q;
    if (state_q != ROLLBACK_WAIT) begin
      wait_d = '0;
    end else if (wait_q != '1) begin
      wait_d = wait_q + WaitW'(1);
    end
  end

  // Triplicated registers
  logic [$bits(rollback_state_e)-1:0] state_bits;
  logic                               state_mismatch;
  logic                               wait_mismatch;
  logic                               restore_valid_mismatch;

  dor_tmr_reg #(
    .Width     ($bits(rollback_state_e)),
    .ResetValue($bits(rollback_state_e)'(ROLLBACK_IDLE))
  ) u_state (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (state_d),
    .q_o       (state_bits),
    .mismatch_o(state_mismatch)
  );

  assign state_q = rollback_state_e'(state_bits);

  dor_tmr_reg #(
    .Width     (WaitW),
    .ResetValue('0)
  ) u_wait (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (wait_d),
    .q_o       (wait_q),
    .mismatch_o(wait_mismatch)
  );

  // The detail is read only with the valid bit, so it is left single
  logic restore_valid;

  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_restore_valid (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (fail),
    .q_o       (restore_valid),
    .mismatch_o(restore_valid_mismatch)
  );

  word_t restore_detail_q;
  logic  restore_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_detail_q <= '0;
      restore_parity_q <= 1'b0;
    end else begin
      restore_detail_q <= fail_detail;
      restore_parity_q <= err_parity(fail_detail);
    end
  end

  assign err_restore_o.valid = restore_valid;
  assign err_restore_o.detail = restore_detail_q;
  assign err_restore_o.parity = restore_parity_q;

  assign busy_o = state_q != ROLLBACK_IDLE;

  assign tmr_mismatch_o = state_mismatch || wait_mismatch || restore_valid_mismatch;

  `DOR_ASSERT(OnlyWithCheckpoint,
              (state_q == ROLLBACK_IDLE && state_d == ROLLBACK_WAIT) |-> ckpt_valid_i)
  `DOR_ASSERT(WaitBounded,
              (state_q == ROLLBACK_WAIT) |-> (wait_q <= WaitW'(WaitLimit + LoadPhases * PhaseMax)))
  `DOR_ASSERT(
      ExpiredWaitEnds,
      (state_q == ROLLBACK_WAIT) && (idle_expired || busy_expired) |=> (state_q != ROLLBACK_WAIT))
  `DOR_ASSERT(RestartFollowsRestore, restore_valid_o |=> restart_o)
  `DOR_ASSERT(RestoreOnlyClean, restore_valid_o |-> !src_bad_i && !lost_i)
  `DOR_ASSERT(CheckAfterRepair,
              (state_q == ROLLBACK_WAIT && state_d == ROLLBACK_CHECK) |-> !repairing_i || lost_i)
  `DOR_COVER(CoverRewindAgain, state_q == ROLLBACK_RESTORE && state_d == ROLLBACK_WAIT)
  `DOR_COVER(CoverFail, fail)
  `DOR_COVER(CoverLongLoad,
             (state_q == ROLLBACK_WAIT) && !loads_idle_i && (wait_q > WaitW'(WaitLimit)))

endmodule

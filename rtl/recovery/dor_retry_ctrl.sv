// Retry sequencer for residue flags
`include "dor_assert.svh"

// On a flag we flush the main core at once, wait until every older instruction is
// verified and the loads have drained, then reload both cores from the verified copy,
// rewind the epoch unit to the flagged tag and restart. A third flag on the same tag
// before it verifies is reported as a hard fault instead of being retried. A rollback
// clears the count, so the re-executed instruction gets its two retries again. No compare
// watches the sequencer, so its state, tags, counts and the valid bits of its error events
// are triplicated. The PC and detail words are read only with a valid bit and stay single.
module dor_retry_ctrl
  import dor_pkg::*;
  import dor_recovery_pkg::*;
#(
  parameter int unsigned RetryMax  = 2,
  parameter int unsigned WaitLimit = 16
) (
  input logic clk_i,
  input logic rst_ni,

  input tag_event_t flag_i,
  input word_t      flag_pc_i,
  input retire_t    vret_i,
  input logic       loads_idle_i,
  input logic       abort_i,
  input restore_t   restore_i,
  input logic       rollback_i,
  input logic       src_bad_i,

  output logic    flush_o,
  output logic    restore_valid_o,
  output logic    restart_o,
  output rewind_t rewind_o,
  output logic    settle_o,
  output logic    busy_o,
  output logic    count_held_o,

  output err_event_t err_residue_o,
  output err_event_t err_limit_o,
  output err_event_t err_vcopy_o,
  output logic tmr_mismatch_o
);

  localparam int unsigned CountW = $clog2(RetryMax + 2);
  localparam int unsigned WaitW = $clog2(WaitLimit + 1);

  typedef enum logic [2:0] {
    RETRY_IDLE,
    RETRY_WAIT,
    RETRY_CHECK,
    RETRY_SETTLE,
    RETRY_RESTORE,
    RETRY_RESTART,
    RETRY_HOLD
  } retry_state_e;

  // Control state, held in one triplicated register
  typedef struct packed {
    retry_state_e      state;
    tag_t              flag_tag;
    tag_t              last_vtag;
    tag_t              count_tag;
    logic [CountW-1:0] count;
    logic [WaitW-1:0]  wait_count;
    logic              residue_valid;
    logic              limit_valid;
    logic              vcopy_valid;
  } control_t;

  localparam control_t ControlReset = '{
      state: RETRY_IDLE,
      flag_tag: '0,
      last_vtag: '1,
      count_tag: '0,
      count: '0,
      wait_count: '0,
      residue_valid: 1'b0,
      limit_valid: 1'b0,
      vcopy_valid: 1'b0
  };

  control_t control_q;
  control_t control_d;
  logic [$bits(control_t)-1:0] control_bits;

  retry_state_e state_q;
  retry_state_e state_d;
  tag_t flag_tag_q;
  tag_t flag_tag_d;
  word_t flag_pc_q;
  tag_t last_vtag_q;
  tag_t count_tag_q;
  logic [CountW-1:0] count_q;
  logic [WaitW-1:0] wait_q;

  logic new_flag;
  logic same_tag;
  logic at_limit;
  logic older_done;

  assign state_q     = control_q.state;
  assign flag_tag_q  = control_q.flag_tag;
  assign last_vtag_q = control_q.last_vtag;
  assign count_tag_q = control_q.count_tag;
  assign count_q     = control_q.count;
  assign wait_q      = control_q.wait_count;

  assign same_tag    = (count_q != '0) && (flag_i.tag == count_tag_q);
  assign at_limit    = same_tag && (count_q >= CountW'(RetryMax));
  assign new_flag    = flag_i.valid && !abort_i;

  // every older instruction is verified once the verified stream reaches the flagged tag
  assign older_done  = (last_vtag_q + tag_t'(1)) == flag_tag_q;

  always_comb begin
    state_d = state_q;
    flag_tag_d = flag_tag_q;
    flush_o = 1'b0;
    restore_valid_o = 1'b0;
    restart_o = 1'b0;
    rewind_o = '0;
    rewind_o.tag = flag_tag_q;
    settle_o = 1'b0;

    unique case (state_q)
      RETRY_IDLE: begin
        if (new_flag && !at_limit) begin
          flush_o = 1'b1;
          flag_tag_d = flag_i.tag;
          state_d = RETRY_WAIT;
        end
      end
      RETRY_WAIT: begin
        // the checker can still flag an older instruction
        if (wait_q == WaitW'(WaitLimit)) begin
          state_d = RETRY_IDLE;
        end else if (new_flag && tag_older(flag_i.tag, flag_tag_q)) begin
          flag_tag_d = flag_i.tag;
        end else if (older_done && loads_idle_i && (wait_q > WaitW'(Stagger))) begin
          state_d = RETRY_CHECK;
        end
      end
      // Rewind two cycles ahead of the restore: a device load voided by the rewind is
      // answered in the next cycle, and that answer must reach the flushed core before the
      // restore clears its response queue
      RETRY_CHECK: begin
        rewind_o.valid = 1'b1;
        state_d = RETRY_SETTLE;
      end
      RETRY_SETTLE: begin
        settle_o = 1'b1;
        state_d  = RETRY_RESTORE;
      end
      RETRY_RESTORE: begin
        if (src_bad_i) begin
          state_d = RETRY_IDLE;
        end else begin
          restore_valid_o = 1'b1;
          state_d = RETRY_RESTART;
        end
      end
      RETRY_RESTART: begin
        restart_o = 1'b1;
        state_d   = RETRY_HOLD;
      end
      RETRY_HOLD: begin
        state_d = RETRY_IDLE;
      end
      default: begin
        state_d = RETRY_IDLE;
      end
    endcase

    if (abort_i) begin
      state_d = RETRY_IDLE;
      flush_o = 1'b0;
      restore_valid_o = 1'b0;
      restart_o = 1'b0;
      rewind_o.valid = 1'b0;
      settle_o = 1'b0;
    end
  end

  always_comb begin
    control_d = control_q;
    control_d.state = state_d;
    control_d.flag_tag = flag_tag_d;

    if (state_q != RETRY_WAIT) begin
      control_d.wait_count = '0;
    end else if (wait_q != WaitW'(WaitLimit)) begin
      control_d.wait_count = wait_q + WaitW'(1);
    end

    // Verified stream position
    if (restore_i.valid) begin
      control_d.last_vtag = restore_i.tag - tag_t'(1);
    end else if (vret_i.valid) begin
      control_d.last_vtag = vret_i.tag;
    end

    // Flags per instruction
    if (rollback_i) begin
      control_d.count = '0;
    end else if (new_flag) begin
      if (same_tag) begin
        if (!at_limit) begin
          control_d.count = count_q + CountW'(1);
        end
      end else begin
        control_d.count_tag = flag_i.tag;
        control_d.count = CountW'(1);
      end
    end else if (vret_i.valid && (vret_i.tag == count_tag_q)) begin
      control_d.count = '0;
    end

    control_d.residue_valid = flag_i.valid;
    control_d.limit_valid = (new_flag && at_limit && (state_q == RETRY_IDLE)) ||
                            ((state_q == RETRY_WAIT) && (state_d == RETRY_IDLE) && !abort_i);
    control_d.vcopy_valid = (state_q == RETRY_RESTORE) && src_bad_i && !abort_i;
  end

  dor_tmr_reg #(
    .Width     ($bits(control_t)),
    .ResetValue(ControlReset)
  ) u_control (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (control_d),
    .q_o       (control_bits),
    .mismatch_o(tmr_mismatch_o)
  );

  assign control_q = control_t'(control_bits);

  // Details of the error events
  word_t residue_detail_q;
  word_t limit_detail_q;
  word_t vcopy_detail_q;
  logic  residue_parity_q;
  logic  limit_parity_q;
  logic  vcopy_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_pc_q <= '0;
      residue_detail_q <= '0;
      limit_detail_q <= '0;
      vcopy_detail_q <= '0;
      residue_parity_q <= 1'b0;
      limit_parity_q <= 1'b0;
      vcopy_parity_q <= 1'b0;
    end else begin
      if (!rollback_i && new_flag) begin
        flag_pc_q <= flag_pc_i;
      end
      residue_detail_q <= flag_pc_i;
      limit_detail_q   <= new_flag ? flag_pc_i : flag_pc_q;
      vcopy_detail_q   <= VcopyDetailRetry | word_t'(flag_tag_q);
      residue_parity_q <= err_parity(flag_pc_i);
      limit_parity_q   <= err_parity(new_flag ? flag_pc_i : flag_pc_q);
      vcopy_parity_q   <= err_parity(VcopyDetailRetry | word_t'(flag_tag_q));
    end
  end

  assign err_residue_o.valid  = control_q.residue_valid;
  assign err_residue_o.detail = residue_detail_q;
  assign err_limit_o.valid    = control_q.limit_valid;
  assign err_limit_o.detail   = limit_detail_q;
  assign err_vcopy_o.valid    = control_q.vcopy_valid;
  assign err_vcopy_o.detail   = vcopy_detail_q;
  assign err_residue_o.parity = residue_parity_q;
  assign err_limit_o.parity   = limit_parity_q;
  assign err_vcopy_o.parity   = vcopy_parity_q;

  assign busy_o = state_q != RETRY_IDLE;

  // Interrupts wait until the counted instruction is verified, because an interrupt entry
  // retired in its place would take its tag and restart the count
  assign count_held_o = (count_q != '0);

  logic unused;
  assign unused = ^{vret_i.pc, vret_i.npc, vret_i.cls, vret_i.rd, vret_i.rd_we, vret_i.wdata,
                    vret_i.store, vret_i.dev_read, vret_i.serial, vret_i.cause, vret_i.tval,
                    vret_i.irq_id, vret_i.res_err, restore_i.regs, restore_i.csr,
                    restore_i.pc};

  `DOR_ASSERT(RestartFollowsRestore, restore_valid_o |=> restart_o || abort_i)
  `DOR_ASSERT(
      WaitBounded,
      ((state_q == RETRY_WAIT) && (wait_q == WaitW'(WaitLimit))) |=> (state_q != RETRY_WAIT))
  `DOR_ASSERT(NoFlushWhileRestoring, restore_valid_o |-> !flush_o)
  `DOR_ASSERT(RollbackClearsCount, rollback_i |=> (count_q == '0))
  `DOR_COVER(CoverLimit, err_limit_o.valid)

endmodule

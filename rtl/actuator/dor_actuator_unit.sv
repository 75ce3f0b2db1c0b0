// Actuator output unit: limited wheel commands as UART frames, torquer PWM, safe pattern.
//
// Committed stores stage commands and duties, and a write to RELEASE limits
// them all at once and sends one frame per wheel. Check-bit failures on the way
// to the outputs come out one at a time as ERR_ACT_CHECK with the channel
// number as detail. While safe_mode_i is high every inhibit line is asserted and
// every gate is off, in the same cycle.
`include "dor_assert.svh"

module dor_actuator_unit
  import dor_pkg::*;
  import dor_periph_pkg::*;
#(
  parameter  int unsigned NumWheel = 4,
  parameter  int unsigned NumMtq   = 3,
  localparam int unsigned NumMtqW  = (NumMtq == 0) ? 1 : NumMtq
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  reg_req_t                                reg_req_i,
  output reg_rsp_t                                reg_rsp_o,
  input  logic                                    safe_mode_i,
  output logic       [NumWheel-1:0]               wheel_tx_o,
  output logic       [NumWheel-1:0]               wheel_inhibit_o,
  output logic       [ NumMtqW-1:0][NumGates-1:0] mtq_gate_o,
  output err_event_t                              err_o,
  output logic                                    irq_o,
  output logic                                    tmr_mismatch_o
);

  logic release_write;
  logic [NumWheel-1:0] wheel_cmd_write;
  logic [NumMtqW-1:0] mtq_cmd_write;
  logic release_q;
  logic [BaudDivW-1:0] baud_div;
  act_word_t [NumWheel-1:0] wheel_staged;
  act_limit_t [NumWheel-1:0] wheel_limit;
  act_word_t [NumWheel-1:0] wheel_applied;
  act_word_t [NumMtqW-1:0] mtq_staged;
  act_limit_t [NumMtqW-1:0] mtq_limit;
  act_word_t [NumMtqW-1:0] mtq_applied;
  pwm_cfg_t [NumMtqW-1:0] pwm_cfg;
  logic [NumWheel-1:0] wheel_busy;
  logic [NumWheel-1:0] wheel_done;
  logic [NumWheel-1:0][SeqW-1:0] wheel_seq;
  logic [NumWheel-1:0] wheel_tx;
  logic [NumMtqW-1:0][NumGates-1:0] mtq_gate;
  logic [NumActChan-1:0] clamp_magnitude;
  logic [NumActChan-1:0] clamp_slew;
  logic [NumActChan-1:0] check_err;
  logic [NumActChan-1:0] check_applied;
  logic [NumActChan-1:0] check_abandon;

  // Copy mismatches of the triplicated registers
  logic regs_mismatch;
  logic release_mismatch;
  logic [NumWheel-1:0] wheel_limit_mismatch;
  logic [NumWheel-1:0] tx_mismatch;
  logic [NumMtqW-1:0] mtq_limit_mismatch;
  logic [NumMtqW-1:0] pwm_mismatch;
  logic report_mismatch;

  assign tmr_mismatch_o = |{regs_mismatch, release_mismatch, wheel_limit_mismatch, tx_mismatch,
                            mtq_limit_mismatch, pwm_mismatch, report_mismatch};

  dor_actuator_regs #(
    .NumWheel(NumWheel),
    .NumMtq  (NumMtq)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .reg_req_i        (reg_req_i),
    .reg_rsp_o        (reg_rsp_o),
    .release_o        (release_write),
    .wheel_cmd_write_o(wheel_cmd_write),
    .mtq_cmd_write_o  (mtq_cmd_write),
    .baud_div_o       (baud_div),
    .wheel_staged_o   (wheel_staged),
    .wheel_limit_o    (wheel_limit),
    .mtq_staged_o     (mtq_staged),
    .mtq_limit_o      (mtq_limit),
    .pwm_cfg_o        (pwm_cfg),
    .safe_mode_i      (safe_mode_i),
    .wheel_busy_i     (wheel_busy),
    .wheel_seq_i      (wheel_seq),
    .wheel_applied_i  (wheel_applied),
    .mtq_applied_i    (mtq_applied),
    .clamp_magnitude_i(clamp_magnitude),
    .clamp_slew_i     (clamp_slew),
    .check_err_i      (check_err),
    .tmr_mismatch_o   (regs_mismatch)
  );

  // Frames go out the cycle after the limiters took the release. The pulse is triplicated,
  // because an upset here would send every wheel a frame that software never released.
  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_release (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (release_write && !safe_mode_i),
    .q_o       (release_q),
    .mismatch_o(release_mismatch)
  );

  // Wheels
  for (genvar w = 0; w < NumWheel; w++) begin : gen_wheel
    logic limit_err;
    logic tx_err;
    logic tx_abandon;
    logic applied_err;

    dor_act_limit u_limit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .release_i        (release_write),
      .staged_write_i   (wheel_cmd_write[w]),
      .safe_mode_i      (safe_mode_i),
      .staged_i         (wheel_staged[w]),
      .limit_i          (wheel_limit[w]),
      .applied_o        (wheel_applied[w]),
      .clamp_magnitude_o(clamp_magnitude[w]),
      .clamp_slew_o     (clamp_slew[w]),
      .check_err_o      (limit_err),
      .applied_err_o    (applied_err),
      .tmr_mismatch_o   (wheel_limit_mismatch[w])
    );

    // A zeroed applied command goes to the wheel at once
    dor_wheel_tx #(
      .WheelIndex(w)
    ) u_tx (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .send_i        (release_q || applied_err),
      .command_i     (wheel_applied[w]),
      .baud_div_i    (baud_div),
      .safe_mode_i   (safe_mode_i),
      .tx_o          (wheel_tx[w]),
      .busy_o        (wheel_busy[w]),
      .done_o        (wheel_done[w]),
      .check_err_o   (tx_err),
      .abandon_o     (tx_abandon),
      .seq_o         (wheel_seq[w]),
      .tmr_mismatch_o(tx_mismatch[w])
    );

    assign check_err[w]     = limit_err || tx_err;
    assign check_applied[w] = applied_err;
    assign check_abandon[w] = tx_abandon;
  end

  for (genvar c = NumWheel; c < MaxWheel; c++) begin : gen_no_wheel
    assign clamp_magnitude[c] = 1'b0;
    assign clamp_slew[c]      = 1'b0;
    assign check_err[c]       = 1'b0;
    assign check_applied[c]   = 1'b0;
    assign check_abandon[c]   = 1'b0;
  end

  // Torquers
  for (genvar m = 0; m < NumMtq; m++) begin : gen_mtq
    logic limit_err;
    logic pwm_err;
    logic applied_err;

    dor_act_limit u_limit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .release_i        (release_write),
      .staged_write_i   (mtq_cmd_write[m]),
      .safe_mode_i      (safe_mode_i),
      .staged_i         (mtq_staged[m]),
      .limit_i          (mtq_limit[m]),
      .applied_o        (mtq_applied[m]),
      .clamp_magnitude_o(clamp_magnitude[MaxWheel+m]),
      .clamp_slew_o     (clamp_slew[MaxWheel+m]),
      .check_err_o      (limit_err),
      .applied_err_o    (applied_err),
      .tmr_mismatch_o   (mtq_limit_mismatch[m])
    );

    dor_mtq_pwm u_pwm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .duty_i        (mtq_applied[m]),
      .cfg_i         (pwm_cfg[m]),
      .safe_mode_i   (safe_mode_i),
      .gate_o        (mtq_gate[m]),
      .check_err_o   (pwm_err),
      .tmr_mismatch_o(pwm_mismatch[m])
    );

    assign check_err[MaxWheel+m]     = limit_err || pwm_err;
    assign check_applied[MaxWheel+m] = applied_err;
    assign check_abandon[MaxWheel+m] = 1'b0;
  end

  for (genvar c = MaxWheel + NumMtq; c < NumActChan; c++) begin : gen_no_mtq
    assign clamp_magnitude[c] = 1'b0;
    assign clamp_slew[c]      = 1'b0;
    assign check_err[c]       = 1'b0;
    assign check_applied[c]   = 1'b0;
    assign check_abandon[c]   = 1'b0;
  end

  if (NumMtq == 0) begin : gen_mtq_absent
    logic unused_mtq;

    assign unused_mtq         = ^{mtq_staged, mtq_limit, pwm_cfg, mtq_cmd_write};
    assign mtq_applied        = '0;
    assign mtq_gate           = '0;
    assign mtq_limit_mismatch = '0;
    assign pwm_mismatch       = '0;
  end

  // Check errors leave one per cycle, lowest channel first. A zeroed applied value and a
  // resend given up are marked in the detail, so software can tell them from a cut frame.
  // Pending reports, the event valid bit and the frame-done state, triplicated because an
  // upset of any would raise ERR_ACT_CHECK or the interrupt
  typedef struct packed {
    logic [NumActChan-1:0] err_pending;
    logic [NumActChan-1:0] applied_pending;
    logic [NumActChan-1:0] abandon_pending;
    logic                  err_valid;
    logic                  any_busy;
    logic                  irq;
  } report_t;

  report_t                  report_q;
  report_t                  report_d;
  logic    [NumActChan-1:0] abandon_all;
  logic    [NumActChan-1:0] err_all;
  logic    [NumActChan-1:0] applied_all;
  logic    [NumActChan-1:0] err_pick;
  logic    [  ActChanW-1:0] err_chan;

  assign err_all     = report_q.err_pending | check_err;
  assign applied_all = report_q.applied_pending | check_applied;
  assign abandon_all = report_q.abandon_pending | check_abandon;
  assign err_pick    = err_all & (~err_all + 1'b1);

  always_comb begin
    err_chan = '0;
    for (int c = 0; c < NumActChan; c++) begin
      if (err_pick[c]) begin
        err_chan = ActChanW'(c);
      end
    end
  end

  // Frame-done interrupt when the last wheel goes idle
  always_comb begin
    report_d.err_pending     = err_all & ~err_pick;
    report_d.applied_pending = applied_all & ~err_pick;
    report_d.abandon_pending = abandon_all & ~err_pick;
    report_d.err_valid       = |err_all;
    report_d.any_busy        = |wheel_busy;
    report_d.irq             = report_q.any_busy && !(|wheel_busy) && (|wheel_done);
  end

  dor_tmr_reg #(
    .Width     ($bits(report_t)),
    .ResetValue('0)
  ) u_report (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (report_d),
    .q_o       (report_q),
    .mismatch_o(report_mismatch)
  );

  // Event detail, covered by its parity over the only bits that can be set
  word_t detail_q;
  logic  parity_q;
  word_t detail_d;

  always_comb begin
    detail_d                      = word_t'(err_chan);
    detail_d[ActDetailAppliedBit] = |(applied_all & err_pick);
    detail_d[ActDetailAbandonBit] = |(abandon_all & err_pick);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detail_q <= '0;
      parity_q <= 1'b0;
    end else begin
      detail_q <= detail_d;
      parity_q <= ^{err_chan, detail_d[ActDetailAppliedBit], detail_d[ActDetailAbandonBit]};
    end
  end

  // Safe pattern on the pins. Reset forces idle lines and open gates by its level as well, so
  // the pins are safe from the first instant of reset, not from the first clock edge.
  assign wheel_tx_o      = wheel_tx | {NumWheel{!rst_ni}};
  assign wheel_inhibit_o = {NumWheel{safe_mode_i}};
  assign mtq_gate_o      = (safe_mode_i || !rst_ni) ? '0 : mtq_gate;
  assign err_o.valid     = report_q.err_valid;
  assign err_o.detail    = detail_q;
  assign err_o.parity    = parity_q;
  assign irq_o           = report_q.irq;

  `DOR_ASSERT_INIT(WheelsFit_A, NumWheel >= 1 && NumWheel <= MaxWheel)
  `DOR_ASSERT_INIT(TorquersFit_A, NumMtq <= MaxMtq)
  `DOR_ASSERT(InhibitWithSafeMode_A, safe_mode_i |-> &wheel_inhibit_o)
  `DOR_ASSERT(GatesLowInSafeMode_A, safe_mode_i |-> mtq_gate_o == '0)
  `DOR_ASSERT(GatesLowInReset_A, !rst_ni |-> mtq_gate_o == '0, clk_i, 1'b1)
  `DOR_ASSERT(LinesIdleInReset_A, !rst_ni |-> &wheel_tx_o, clk_i, 1'b1)
  `DOR_ASSERT(ErrorPickOneHot_A, $onehot0(err_pick))
  `DOR_ASSERT(ErrorNotLost_A, check_err != '0 |=> err_o.valid)
  `DOR_ASSERT(AppliedIsError_A, (check_applied & ~check_err) == '0)
  `DOR_ASSERT(AbandonIsError_A, (check_abandon & ~check_err) == '0)

endmodule

// H-bridge PWM of one magnetorquer with dead time between the gates of a leg.
//
// The duty is taken at the start of each period. A positive duty drives leg A
// high and leg B low for |duty| cycles and both legs low for the rest of the
// period; a negative duty swaps the legs, and zero leaves every gate off. A gate
// turns on only after both gates of its leg have been off for the dead time.
// A parity error in the held duty turns every gate off until the period ends.
// The held duty, the counters and the gate flops are triplicated, so one upset
// changes no edge.
`include "dor_assert.svh"

module dor_mtq_pwm
  import dor_periph_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  act_word_t                duty_i,
  input  pwm_cfg_t                 cfg_i,
  input  logic                     safe_mode_i,
  output logic      [NumGates-1:0] gate_o,
  output logic                     check_err_o,
  output logic                     tmr_mismatch_o
);

  localparam int unsigned MagW = CmdW + 1;
  localparam int unsigned NumLegs = 2;
  localparam int unsigned LegA = 0;
  localparam int unsigned LegB = 1;

  typedef enum logic [1:0] {
    LEG_OFF,
    LEG_HIGH,
    LEG_LOW
  } leg_drive_e;

  // Copy mismatches of the triplicated registers
  logic period_mismatch;
  logic duty_mismatch;
  logic check_err_mismatch;
  logic [NumLegs-1:0] leg_mismatch;

  assign tmr_mismatch_o = |{period_mismatch, duty_mismatch, check_err_mismatch, leg_mismatch};

  // Period counter and held duty
  typedef struct packed {
    logic [PeriodW-1:0] count;
    logic               fault;
  } period_state_t;

  period_state_t period_q;
  period_state_t period_d;
  logic period_start;
  act_word_t duty_q;
  logic duty_ok;
  logic check_err_q;

  assign period_start = (period_q.count >= cfg_i.period - 1'b1) || (cfg_i.period == '0);
  assign duty_ok      = act_word_ok(duty_q);

  always_comb begin
    period_d = period_q;
    if (period_start) begin
      period_d.count = '0;
      period_d.fault = 1'b0;
    end else begin
      period_d.count = period_q.count + 1'b1;
      if (!duty_ok) begin
        period_d.fault = 1'b1;
      end
    end
  end

  dor_tmr_reg #(
    .Width     ($bits(period_state_t)),
    .ResetValue('0)
  ) u_period (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (period_d),
    .q_o       (period_q),
    .mismatch_o(period_mismatch)
  );

  // A duty that fails its check at the period start is taken as zero. The limiter sets the
  // applied value to zero in the next cycle and reports it. The held duty is triplicated with its
  // check bits, so the duty check only fails for a voted value.
  dor_tmr_reg #(
    .Width     ($bits(act_word_t)),
    .ResetValue(ActZero)
  ) u_duty (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (period_start),
    .d_i       (act_word_ok(duty_i) ? duty_i : ActZero),
    .q_o       (duty_q),
    .mismatch_o(duty_mismatch)
  );

  // Triplicated, because an upset would raise ERR_ACT_CHECK
  dor_tmr_reg #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_check_err (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (!period_start && !duty_ok && !period_q.fault),
    .q_o       (check_err_q),
    .mismatch_o(check_err_mismatch)
  );

  // Leg drive
  logic [MagW-1:0] magnitude;
  logic active;
  logic enable;
  leg_drive_e [NumLegs-1:0] drive;

  assign magnitude = duty_q.value[CmdW-1] ? MagW'(-duty_q.value) : MagW'(duty_q.value);
  assign active = (MagW'(period_q.count) < magnitude);
  assign enable    = !safe_mode_i && !period_q.fault && duty_ok && (duty_q.value != '0)
                     && (cfg_i.period != '0);

  always_comb begin
    drive[LegA] = LEG_OFF;
    drive[LegB] = LEG_OFF;
    if (enable) begin
      drive[LegA] = LEG_LOW;
      drive[LegB] = LEG_LOW;
      if (active && !duty_q.value[CmdW-1]) begin
        drive[LegA] = LEG_HIGH;
      end else if (active) begin
        drive[LegB] = LEG_HIGH;
      end
    end
  end

  // Gates with dead time
  typedef struct packed {
    logic             high_on;
    logic             low_on;
    logic [DeadW-1:0] off_count;
  } leg_state_t;

  logic [NumLegs-1:0] high_on_q;
  logic [NumLegs-1:0] low_on_q;
  logic [NumLegs-1:0] high_on_d;
  logic [NumLegs-1:0] low_on_d;

  for (genvar l = 0; l < NumLegs; l++) begin : gen_leg
    leg_state_t leg_q;
    leg_state_t leg_d;
    logic dead_over;

    assign dead_over = (leg_q.off_count >= cfg_i.dead_time);
    assign high_on_d[l] = (drive[l] == LEG_HIGH) && !low_on_q[l] && (high_on_q[l] || dead_over);
    assign low_on_d[l] = (drive[l] == LEG_LOW) && !high_on_q[l] && (low_on_q[l] || dead_over);

    always_comb begin
      leg_d.high_on   = high_on_d[l];
      leg_d.low_on    = low_on_d[l];
      leg_d.off_count = leg_q.off_count;
      if (high_on_d[l] || low_on_d[l]) begin
        leg_d.off_count = '0;
      end else if (leg_q.off_count != '1) begin
        leg_d.off_count = leg_q.off_count + 1'b1;
      end
    end

    // An upset gate flop would otherwise turn both gates of the leg on for a cycle
    dor_tmr_reg #(
      .Width     ($bits(leg_state_t)),
      .ResetValue('0)
    ) u_leg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (leg_d),
      .q_o       (leg_q),
      .mismatch_o(leg_mismatch[l])
    );

    assign high_on_q[l] = leg_q.high_on;
    assign low_on_q[l]  = leg_q.low_on;

    `DOR_ASSERT(NeverBothGates_A, !(high_on_q[l] && low_on_q[l]))
    `DOR_ASSERT(HighAfterDeadTime_A, high_on_d[l] && !high_on_q[l] |-> !low_on_q[l] && dead_over)
    `DOR_ASSERT(LowAfterDeadTime_A, low_on_d[l] && !low_on_q[l] |-> !high_on_q[l] && dead_over)
  end

  // Safe mode is applied on the outputs as well, in the same cycle
  always_comb begin
    gate_o            = '0;
    gate_o[GateAHigh] = high_on_q[LegA];
    gate_o[GateALow]  = low_on_q[LegA];
    gate_o[GateBHigh] = high_on_q[LegB];
    gate_o[GateBLow]  = low_on_q[LegB];
    if (safe_mode_i) begin
      gate_o = '0;
    end
  end

  assign check_err_o = check_err_q;

  `DOR_ASSERT(SafeGatesLow_A, safe_mode_i |-> gate_o == '0)
  `DOR_ASSERT(FaultGatesOff_A, period_q.fault |-> (high_on_d | low_on_d) == '0)

endmodule

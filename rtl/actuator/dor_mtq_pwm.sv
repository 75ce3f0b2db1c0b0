// H-bridge PWM of one magnetorquer with dead time between the gates of a leg.
//
// The duty is taken at the start of each period. A positive duty drives leg A
// high and leg B low for |duty| cycles and both legs low for the rest of the
// period; a negative duty swaps the legs, and zero leaves every gate off. A gate
// turns on only after both gates of its leg have been off for the dead time.
// A parity error in the held duty turns every gate off until the period ends.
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
  output logic                     check_err_o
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

  // Period counter and held duty
  logic [PeriodW-1:0] count_q;
  logic period_start;
  act_word_t duty_q;
  logic fault_q;
  logic duty_ok;
  logic check_err_q;

  assign period_start = (count_q >= cfg_i.period - 1'b1) || (cfg_i.period == '0);
  assign duty_ok      = act_word_ok(duty_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      duty_q      <= ActZero;
      fault_q     <= 1'b0;
      check_err_q <= 1'b0;
    end else begin
      check_err_q <= 1'b0;
      if (period_start) begin
        count_q <= '0;
        duty_q  <= duty_i;
        fault_q <= 1'b0;
      end else begin
        count_q <= count_q + 1'b1;
        if (!duty_ok && !fault_q) begin
          fault_q     <= 1'b1;
          check_err_q <= 1'b1;
        end
      end
    end
  end

  // Leg drive
  logic [MagW-1:0] magnitude;
  logic active;
  logic enable;
  leg_drive_e [NumLegs-1:0] drive;

  assign magnitude = duty_q.value[CmdW-1] ? MagW'(-duty_q.value) : MagW'(duty_q.value);
  assign active = (MagW'(count_q) < magnitude);
  assign enable    = !safe_mode_i && !fault_q && duty_ok && (duty_q.value != '0)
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
  logic [NumLegs-1:0] high_on_q;
  logic [NumLegs-1:0] low_on_q;
  logic [NumLegs-1:0] high_on_d;
  logic [NumLegs-1:0] low_on_d;
  logic [NumLegs-1:0][DeadW-1:0] off_count_q;

  for (genvar l = 0; l < NumLegs; l++) begin : gen_leg
    logic dead_over;

    assign dead_over = (off_count_q[l] >= cfg_i.dead_time);
    assign high_on_d[l] = (drive[l] == LEG_HIGH) && !low_on_q[l] && (high_on_q[l] || dead_over);
    assign low_on_d[l] = (drive[l] == LEG_LOW) && !high_on_q[l] && (low_on_q[l] || dead_over);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        high_on_q[l]   <= 1'b0;
        low_on_q[l]    <= 1'b0;
        off_count_q[l] <= '0;
      end else begin
        high_on_q[l] <= high_on_d[l];
        low_on_q[l]  <= low_on_d[l];
        if (high_on_d[l] || low_on_d[l]) begin
          off_count_q[l] <= '0;
        end else if (off_count_q[l] != '1) begin
          off_count_q[l] <= off_count_q[l] + 1'b1;
        end
      end
    end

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
  `DOR_ASSERT(FaultGatesOff_A, fault_q |-> (high_on_d | low_on_d) == '0)

endmodule

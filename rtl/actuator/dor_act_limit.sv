// Magnitude and slew limiter of one actuator channel, holding the applied value.
//
// At each release we check the parity of the staged and the applied value, limit
// the step from the applied value to the slew limit and then the result to the
// magnitude limit, and store it with fresh check bits. A check failure stores
// zero instead and reports the error. The applied value is held in three copies
// and checked every cycle after the vote, so only a voted value that fails (two
// copies upset alike, or a logic fault) is set to zero, with applied_err_o telling
// the channel to send the zero on. A staged value that fails its check is
// reported once, and again only after software has written it. Safe mode holds
// the applied value at zero.
`include "dor_assert.svh"

module dor_act_limit
  import dor_periph_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       release_i,
  input  logic       staged_write_i,
  input  logic       safe_mode_i,
  input  act_word_t  staged_i,
  input  act_limit_t limit_i,
  output act_word_t  applied_o,
  output logic       clamp_magnitude_o,
  output logic       clamp_slew_o,
  output logic       check_err_o,
  output logic       applied_err_o,
  output logic       tmr_mismatch_o
);

  localparam int unsigned WideW = CmdW + 2;

  typedef logic signed [WideW-1:0] wide_t;

  act_word_t applied_q;
  wide_t command;
  wide_t previous;
  wide_t slew;
  wide_t magnitude;
  wide_t slew_low;
  wide_t slew_high;
  wide_t slewed;
  wide_t limited;
  logic inputs_ok;
  logic applied_ok;

  assign command   = wide_t'(staged_i.value);
  assign previous  = wide_t'(applied_q.value);
  assign slew      = wide_t'(limit_i.slew);
  assign magnitude = wide_t'(limit_i.magnitude);
  assign slew_low  = previous - slew;
  assign slew_high = previous + slew;

  // Copy mismatches of the triplicated registers
  logic flags_mismatch;
  logic applied_mismatch;

  assign tmr_mismatch_o = flags_mismatch || applied_mismatch;

  // Slew first, so that the magnitude limit always holds
  always_comb begin
    slewed = command;
    if (command < slew_low) begin
      slewed = slew_low;
    end else if (command > slew_high) begin
      slewed = slew_high;
    end
    limited = slewed;
    if (slewed > magnitude) begin
      limited = magnitude;
    end else if (slewed < -magnitude) begin
      limited = -magnitude;
    end
  end

  assign applied_ok = act_word_ok(applied_q);
  assign inputs_ok  = act_word_ok(staged_i) && applied_ok;

  // Flags of the release and the report state
  typedef struct packed {
    logic clamp_magnitude;
    logic clamp_slew;
    logic check_err;
    logic applied_err;
    logic staged_reported;
  } flags_t;

  flags_t flags_q;
  flags_t flags_d;
  logic   check_err_q;
  logic   applied_err_q;

  always_comb begin
    flags_d                 = '0;
    flags_d.staged_reported = flags_q.staged_reported;
    if (!safe_mode_i && release_i) begin
      if (inputs_ok) begin
        flags_d.clamp_magnitude = (limited != slewed);
        flags_d.clamp_slew      = (slewed != command);
      end else begin
        flags_d.check_err       = !applied_ok || !flags_q.staged_reported;
        flags_d.applied_err     = !applied_ok;
        flags_d.staged_reported = !act_word_ok(staged_i);
      end
    end else if (!safe_mode_i && !applied_ok) begin
      flags_d.check_err   = 1'b1;
      flags_d.applied_err = 1'b1;
    end
    if (staged_write_i) begin
      flags_d.staged_reported = 1'b0;
    end
  end

  // The flags are triplicated. An upset of applied_err would send a frame, one of check_err
  // would raise ERR_ACT_CHECK, and the clamp flags are sticky in CLAMP.
  dor_tmr_reg #(
    .Width     ($bits(flags_t)),
    .ResetValue('0)
  ) u_flags (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (1'b1),
    .d_i       (flags_d),
    .q_o       (flags_q),
    .mismatch_o(flags_mismatch)
  );

  assign check_err_q   = flags_q.check_err;
  assign applied_err_q = flags_q.applied_err;

  // Applied value with its check bits, in three copies. The check reads the voted value, so a
  // single upset never zeroes the command.
  logic      applied_write;
  act_word_t applied_d;

  assign applied_write = safe_mode_i || release_i || !applied_ok;
  assign applied_d = (!safe_mode_i && release_i && inputs_ok) ? act_word(CmdW'(limited)) : ActZero;

  dor_tmr_reg #(
    .Width     ($bits(act_word_t)),
    .ResetValue(ActZero)
  ) u_applied (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .en_i      (applied_write),
    .d_i       (applied_d),
    .q_o       (applied_q),
    .mismatch_o(applied_mismatch)
  );

  assign applied_o         = applied_q;
  assign clamp_magnitude_o = flags_q.clamp_magnitude;
  assign clamp_slew_o      = flags_q.clamp_slew;
  assign check_err_o       = check_err_q;
  assign applied_err_o     = applied_err_q;

  `DOR_ASSERT(LimitedWithinMagnitude_A, !check_err_q && $past(release_i) && !$past(safe_mode_i)
                                        |-> wide_t'(applied_q.value) <= $past(magnitude)
                                        && wide_t'(applied_q.value) >= -$past(magnitude))
  `DOR_ASSERT(SafeModeZero_A, $past(safe_mode_i) |-> applied_q == ActZero)
  `DOR_ASSERT(WriteNotRelease_A, !(staged_write_i && release_i))
  `DOR_ASSERT(ErrorOnRelease_A, check_err_q && !applied_err_q |-> $past(release_i))
  `DOR_ASSERT(AppliedErrorIsError_A, applied_err_q |-> check_err_q && applied_q == ActZero)

endmodule

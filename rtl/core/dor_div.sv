// Radix-4 divider with mod-3 residue checking. We divide magnitudes, two quotient bits per
// cycle from three parallel compares against d, 2d and 3d, and set the signs in one fix-up
// cycle. The magnitudes are checked against q d + r = n and the quotient against the sum of
// its digits, and the fix-up gets a residue check of its own. The fix-up predicts that
// residue from a second copy of the operation and the signs, so a wrong form or sign flag
// leaves a mismatch, and the operation code's parity is checked at capture. A cycle counter
// runs beside the state machine, and either one ends the division, flagged unless both agree.
// A flush returns the unit to idle in any cycle.
`include "dor_assert.svh"

module dor_div #(
  parameter int unsigned W = 32
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          start_i,
  input  dor_core_pkg::div_op_e         op_i,
  input  logic                  [W+1:0] a_i,
  input  logic                  [W+1:0] b_i,
  input  logic                          flush_i,
  output logic                          busy_o,
  output logic                          done_o,
  output logic                  [W+1:0] result_o,
  output logic                          err_o
);

  import dor_core_pkg::*;
  import dor_res_pkg::*;

  localparam int unsigned ResW = dor_pkg::ResW;
  localparam int unsigned Steps = W / 2;
  localparam int unsigned CountW = $clog2(Steps);
  localparam int unsigned PartW = W + 2;
  localparam logic [CountW-1:0] LastStep = CountW'(Steps - 1);
  localparam int unsigned Cycles = Steps + 3;
  localparam int unsigned TimerW = $clog2(Cycles + 1);
  localparam logic [W-1:0] MinInt = {1'b1, {(W - 1) {1'b0}}};
  localparam int unsigned Forms = 4;
  // Places in the one-hot form, the funct3 bits of each code
  localparam logic [MulDivFormW-1:0] FormDiv = MulDivFormW'(DIV_DIV);
  localparam logic [MulDivFormW-1:0] FormRem = MulDivFormW'(DIV_REM);
  localparam logic [MulDivFormW-1:0] FormRemu = MulDivFormW'(DIV_REMU);

  typedef enum logic [2:0] {
    DivIdle  = 3'd0,
    DivSetup = 3'd1,
    DivStep  = 3'd2,
    DivFixup = 3'd3,
    DivDone  = 3'd4
  } div_state_e;

  div_state_e state_q;
  div_state_e state_d;
  logic [CountW-1:0] count_q;
  logic capture;
  logic fsm_done;

  // Cycle counter
  logic [TimerW-1:0] timer_q;
  logic timer_start;
  logic timer_end;
  logic sequence_err;

  // Operand capture
  logic [W-1:0] a_value;
  logic [W-1:0] b_value;
  dor_pkg::res_t a_res;
  dor_pkg::res_t b_res;
  logic a_err;
  logic b_err;
  logic op_err;
  logic signed_op;
  logic a_neg;
  logic b_neg;
  logic [W-1:0] a_magnitude;
  logic [W-1:0] b_magnitude;

  logic [W+1:0] dividend_q;
  dor_pkg::res_t dividend_magnitude_res_q;
  dor_pkg::res_t divisor_magnitude_res_q;
  logic want_remainder_q;
  logic quotient_neg_q;
  logic remainder_neg_q;
  logic div_zero_q;
  logic overflow_q;
  logic operand_err_q;
  logic [Forms-1:0] form_q;
  logic b_top_q;

  // Recurrence
  logic [W-1:0] divisor_q;
  logic [W+1:0] divisor3_q;
  logic [W-1:0] work_q;
  logic [W-1:0] remainder_q;
  dor_pkg::res_t digit_sum_q;
  logic [PartW-1:0] partial;
  logic [PartW:0] minus_one;
  logic [PartW:0] minus_two;
  logic [PartW:0] minus_three;
  logic [1:0] digit;
  logic [W-1:0] next_partial;

  // Fix-up
  dor_pkg::res_t quotient_res;
  dor_pkg::res_t remainder_res;
  logic magnitude_err;
  logic range_err;
  logic [W-1:0] fix_magnitude;
  logic fix_negate;
  logic [W-1:0] negated;
  logic negate_carry;
  logic [W-1:0] fix_value;
  dor_pkg::res_t fix_res;
  dor_pkg::res_t fix_res_actual;
  logic [W+1:0] result_q;
  logic err_q;

  // Form, sign and divisor checks
  logic form_onehot;
  logic want_remainder_check;
  logic signed_check;
  logic a_neg_check;
  logic b_neg_check;
  logic zero_check;
  logic overflow_check;
  logic fix_negate_check;
  dor_pkg::res_t check_magnitude_res;
  logic form_err;
  dor_pkg::res_t divisor_res;
  dor_pkg::res_t divisor3_res;
  logic divisor_err;

  assign a_value = a_i[W+1:ResW];
  assign a_res   = a_i[ResW-1:0];
  assign b_value = b_i[W+1:ResW];
  assign b_res   = b_i[ResW-1:0];

  // Control
  assign capture = (state_q == DivIdle) & start_i & ~flush_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DivIdle:  if (start_i) state_d = DivSetup;
      DivSetup: state_d = DivStep;
      DivStep:  if (count_q == LastStep) state_d = DivFixup;
      DivFixup: state_d = DivDone;
      DivDone:  state_d = DivIdle;
      default:  state_d = DivIdle;
    endcase
    if (flush_i || timer_end) begin
      state_d = DivIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DivIdle;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == DivStep) begin
        count_q <= count_q + 1'b1;
      end else begin
        count_q <= '0;
      end
    end
  end

  // The counter starts from its own idle state and is cleared by the state machine's done
  // only, so that no single stuck net stops both
  assign timer_start = start_i & (timer_q == '0);
  assign timer_end   = (timer_q == TimerW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (flush_i || fsm_done) begin
      timer_q <= '0;
    end else if (timer_start) begin
      timer_q <= TimerW'(Cycles);
    end else if (timer_q != '0) begin
      timer_q <= timer_q - 1'b1;
    end
  end

  assign fsm_done     = (state_q == DivDone);
  assign sequence_err = fsm_done ^ timer_end;
  assign busy_o       = (state_q == DivSetup) || (state_q == DivStep) || (state_q == DivFixup);
  assign done_o       = fsm_done | timer_end;

  // Operand checks
  dor_res_check #(
    .W(W)
  ) u_a_check (
    .word_i(a_i),
    .err_o (a_err)
  );

  dor_res_check #(
    .W(W)
  ) u_b_check (
    .word_i(b_i),
    .err_o (b_err)
  );

  assign op_err = ^op_i;

  // For x < 0, |x| = 2^W - x and its residue is 1 - res(x)
  assign signed_op = (op_i == DIV_DIV) || (op_i == DIV_REM);
  assign a_neg = signed_op & a_value[W-1];
  assign b_neg = signed_op & b_value[W-1];
  assign a_magnitude = (a_value ^ {W{a_neg}}) + W'(a_neg);
  assign b_magnitude = (b_value ^ {W{b_neg}}) + W'(b_neg);

  always_ff @(posedge clk_i) begin
    if (capture) begin
      dividend_q               <= a_i;
      dividend_magnitude_res_q <= a_neg ? res_sub(ResOne, a_res) : a_res;
      divisor_magnitude_res_q  <= b_neg ? res_sub(ResOne, b_res) : b_res;
      want_remainder_q         <= (op_i == DIV_REM) || (op_i == DIV_REMU);
      quotient_neg_q           <= a_neg ^ b_neg;
      remainder_neg_q          <= a_neg;
      div_zero_q               <= (b_value == '0);
      overflow_q               <= signed_op & (a_value == MinInt) & (&b_value);
      operand_err_q            <= a_err | b_err | op_err;
      form_q                   <= Forms'(1) << op_i[MulDivFormW-1:0];
      b_top_q                  <= b_value[W-1];
    end
  end

  // Radix-4 step
  assign partial     = {remainder_q, work_q[W-1:W-2]};
  assign minus_one   = {1'b0, partial} - {3'b000, divisor_q};
  assign minus_two   = {1'b0, partial} - {2'b00, divisor_q, 1'b0};
  assign minus_three = {1'b0, partial} - {1'b0, divisor3_q};

  always_comb begin
    if (!minus_three[PartW]) begin
      digit = 2'd3;
      next_partial = minus_three[W-1:0];
    end else if (!minus_two[PartW]) begin
      digit = 2'd2;
      next_partial = minus_two[W-1:0];
    end else if (!minus_one[PartW]) begin
      digit = 2'd1;
      next_partial = minus_one[W-1:0];
    end else begin
      digit = 2'd0;
      next_partial = partial[W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      divisor_q   <= b_magnitude;
      work_q      <= a_magnitude;
      remainder_q <= '0;
      digit_sum_q <= ResZero;
    end else if (state_q == DivSetup) begin
      divisor3_q <= {2'b00, divisor_q} + {1'b0, divisor_q, 1'b0};
    end else if (state_q == DivStep) begin
      work_q      <= {work_q[W-3:0], digit};
      remainder_q <= next_partial;
      digit_sum_q <= res_add(digit_sum_q, res_of_digit(digit));
    end
  end

  // Magnitude checks
  dor_res_div_chk #(
    .W(W)
  ) u_chk (
    .dividend_res_i (dividend_magnitude_res_q),
    .divisor_res_i  (divisor_magnitude_res_q),
    .quotient_i     (work_q),
    .remainder_i    (remainder_q),
    .digit_sum_i    (digit_sum_q),
    .quotient_res_o (quotient_res),
    .remainder_res_o(remainder_res),
    .err_o          (magnitude_err)
  );

  // Sign fix-up, where -x = ~x + 1 has a carry-out only for x = 0
  assign fix_magnitude           = want_remainder_q ? remainder_q : work_q;
  assign fix_negate              = want_remainder_q ? remainder_neg_q : quotient_neg_q;
  assign {negate_carry, negated} = {1'b0, ~fix_magnitude} + {{W{1'b0}}, 1'b1};

  always_comb begin
    if (div_zero_q && !want_remainder_q) begin
      fix_value = '1;
    end else if (div_zero_q) begin
      fix_value = dividend_q[W+1:ResW];
    end else if (overflow_q && !want_remainder_q) begin
      fix_value = dividend_q[W+1:ResW];
    end else if (overflow_q) begin
      fix_value = '0;
    end else if (fix_negate) begin
      fix_value = negated;
    end else begin
      fix_value = fix_magnitude;
    end
  end

  // Second copy of the form and the signs, decoded again from the stored operation, the
  // dividend and the divisor register. The operation is kept one-hot, because a plain or
  // inverted copy of its bits has the same input as want_remainder_q and synthesis merges the
  // two flops.
  assign form_onehot = (form_q != '0) && ((form_q & (form_q - 1'b1)) == '0);
  assign want_remainder_check = form_q[FormRem] | form_q[FormRemu];
  assign signed_check = form_q[FormDiv] | form_q[FormRem];
  assign a_neg_check = signed_check & dividend_q[W+1];
  assign b_neg_check = signed_check & b_top_q;
  assign zero_check = (divisor_q == '0);
  assign overflow_check = b_neg_check & (dividend_q[W+1:ResW] == MinInt) & (divisor_q == W'(1));
  assign fix_negate_check = want_remainder_check ? a_neg_check : (a_neg_check ^ b_neg_check);
  assign check_magnitude_res = want_remainder_check ? remainder_res : quotient_res;

  assign form_err = ~form_onehot | (want_remainder_q != want_remainder_check) |
                    (quotient_neg_q != (a_neg_check ^ b_neg_check)) |
                    (remainder_neg_q != a_neg_check) | (div_zero_q != zero_check) |
                    (overflow_q != overflow_check);

  // Predicted residue of the result, from the second copy
  always_comb begin
    if (zero_check && !want_remainder_check) begin
      fix_res = ResZero;
    end else if (zero_check) begin
      fix_res = dividend_q[ResW-1:0];
    end else if (overflow_check && !want_remainder_check) begin
      fix_res = dividend_q[ResW-1:0];
    end else if (overflow_check) begin
      fix_res = ResZero;
    end else if (fix_negate_check) begin
      fix_res = res_sub(res_sub(ResOne, check_magnitude_res), res_of_bit(negate_carry));
    end else begin
      fix_res = check_magnitude_res;
    end
  end

  dor_res_gen #(
    .W(W)
  ) u_fix_res (
    .value_i  (fix_value),
    .residue_o(fix_res_actual)
  );

  // A digit picked wrongly leaves q and r consistent, so the residues cannot see it, but the
  // remainder then ends out of range
  assign range_err = ~div_zero_q & (remainder_q >= divisor_q);

  // Divisor registers. A stuck upper bit of d can give q = 0 and r = n, which pass both the
  // relation and the range check, so d is checked against the residue predicted at capture
  // and 3d against zero.
  dor_res_gen #(
    .W(W)
  ) u_divisor_res (
    .value_i  (divisor_q),
    .residue_o(divisor_res)
  );

  dor_res_gen #(
    .W(W + 2)
  ) u_divisor3_res (
    .value_i  (divisor3_q),
    .residue_o(divisor3_res)
  );

  assign divisor_err = (divisor_res != divisor_magnitude_res_q) | (divisor3_res != ResZero);

  always_ff @(posedge clk_i) begin
    if (state_q == DivFixup) begin
      result_q <= {fix_value, fix_res};
    end
  end

  // Reset, unlike the data registers, so that a fault that holds those at zero is still seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else if (state_q == DivFixup) begin
      err_q <= operand_err_q | magnitude_err | range_err | (fix_res_actual != fix_res) | form_err |
               divisor_err;
    end
  end

  assign result_o = result_q;
  assign err_o    = done_o & (err_q | sequence_err);

  `DOR_ASSERT_INIT(WidthEven, (W % 2 == 0) && (W >= 4))
  `DOR_ASSERT_KNOWN(StatusKnown, {busy_o, done_o})
  `DOR_ASSERT(StartWhenIdle, start_i && !flush_i |-> state_q == DivIdle)
  `DOR_ASSERT(DoneIsPulse, done_o |=> !done_o)
  `DOR_ASSERT(TimerMatchesState, (state_q == DivIdle) == (timer_q == '0))
  `DOR_ASSERT(DoneKnown, done_o |-> !$isunknown({result_o, err_o}))
  `DOR_ASSERT(FlushToIdle, flush_i |=> !busy_o && !done_o)

endmodule

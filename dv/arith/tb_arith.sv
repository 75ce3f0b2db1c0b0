// Functional units at 32 bits against RISC-V reference results, with planted flips
`timescale 1ns / 1ps

module tb_arith;

  import dor_core_pkg::*;

  localparam int unsigned W = 32;
  localparam int unsigned WordW = W + 2;
  localparam int unsigned ShamtW = $clog2(W);
  localparam int unsigned Vectors = 20000;
  localparam int unsigned DivVectors = 10000;
  localparam int unsigned Watchdog = 2000000;
  localparam logic [W-1:0] MinInt = 32'h8000_0000;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned checks;
  int unsigned flips;
  int unsigned resets;
  string test;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus helpers
  function automatic logic [W-1:0] pick_operand();
    int unsigned kind;
    logic [W-1:0] corners[12];
    corners = '{
      32'h0,
      32'h1,
      32'hFFFF_FFFF,
      MinInt,
      32'h7FFF_FFFF,
      32'h3,
      32'h6,
      32'hFFFF_FFFD,
      32'h5555_5555,
      32'hAAAA_AAAA,
      32'h2,
      32'h0000_FFFF
    };
    kind = $urandom_range(5);
    unique case (kind)
      0: return corners[$urandom_range(11)];
      1: return W'(($urandom() >> 2) * 3);
      2: return W'($urandom_range(63)) - 32;
      default: return W'($urandom());
    endcase
  endfunction

  function automatic logic [WordW-1:0] make_word(logic [W-1:0] value);
    return {value, 2'(value % 3)};
  endfunction

  function automatic logic [WordW-1:0] one_hot_flip(int unsigned width);
    return WordW'(1) << $urandom_range(width - 1);
  endfunction

  function automatic logic word_consistent(logic [WordW-1:0] word);
    return word[1:0] == 2'(word[WordW-1:2] % 3);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endtask

  // Stored-word check for flipped results
  logic [WordW-1:0] check_word;
  logic check_err;

  dor_res_check #(
    .W(W)
  ) u_result_check (
    .word_i(check_word),
    .err_o (check_err)
  );

  task automatic expect_result_flip_caught(logic [WordW-1:0] result, string unit_name);
    check_word = result ^ one_hot_flip(WordW);
    #1;
    flips++;
    if (!check_err) begin
      fail($sformatf("%s: result flip %h not flagged", unit_name, check_word ^ result));
    end
  endtask

  // ALU
  alu_op_e alu_op;
  logic [WordW-1:0] alu_a;
  logic [WordW-1:0] alu_b;
  logic [WordW-1:0] alu_result;
  cmp_t alu_cmp;
  logic alu_err;

  dor_alu #(
    .W(W)
  ) u_alu (
    .op_i    (alu_op),
    .a_i     (alu_a),
    .b_i     (alu_b),
    .result_o(alu_result),
    .cmp_o   (alu_cmp),
    .err_o   (alu_err)
  );

  function automatic logic [W-1:0] alu_model(alu_op_e op, logic [W-1:0] a, logic [W-1:0] b);
    unique case (op)
      ALU_ADD:  return a + b;
      ALU_SUB:  return a - b;
      ALU_XOR:  return a ^ b;
      ALU_OR:   return a | b;
      ALU_AND:  return a & b;
      ALU_SLT:  return W'($signed(a) < $signed(b));
      ALU_SLTU: return W'(a < b);
      default:  return b;
    endcase
  endfunction

  task automatic run_alu();
    alu_op_e ops[8];
    logic [W-1:0] a;
    logic [W-1:0] b;
    logic [W-1:0] expected;
    logic [WordW-1:0] clean_result;
    cmp_t expected_cmp;
    ops = '{ALU_ADD, ALU_SUB, ALU_XOR, ALU_OR, ALU_AND, ALU_SLT, ALU_SLTU, ALU_PASS_B};
    for (int n = 0; n < Vectors; n++) begin
      a = pick_operand();
      b = (n % 7 == 0) ? a : pick_operand();
      foreach (ops[k]) begin
        alu_op = ops[k];
        alu_a  = make_word(a);
        alu_b  = make_word(b);
        #1;
        checks++;
        expected = alu_model(alu_op, a, b);
        if (alu_err || alu_result[WordW-1:2] !== expected || !word_consistent(alu_result)) begin
          fail($sformatf(
               "alu %s a=%h b=%h: got %h err=%b, expected %h",
               alu_op.name(),
               a,
               b,
               alu_result,
               alu_err,
               expected
               ));
        end
        expected_cmp.eq  = (a == b);
        expected_cmp.lt  = ($signed(a) < $signed(b));
        expected_cmp.ltu = (a < b);
        if (alu_cmp !== expected_cmp) begin
          fail($sformatf("alu compare a=%h b=%h: got %b", a, b, alu_cmp));
        end
        clean_result = alu_result;
        expect_result_flip_caught(clean_result, "alu");

        // Operand flips
        if (alu_op != ALU_PASS_B) begin
          alu_a = make_word(a) ^ one_hot_flip(WordW);
          #1;
          flips++;
          if (!alu_err) fail($sformatf("alu %s: flip of a %h not flagged", alu_op.name(), alu_a));
          alu_a = make_word(a);
        end
        alu_b = make_word(b) ^ one_hot_flip(WordW);
        #1;
        flips++;
        if (!alu_err) fail($sformatf("alu %s: flip of b %h not flagged", alu_op.name(), alu_b));
      end
    end
  endtask

  // Shifter
  shift_op_e shift_op;
  logic [WordW-1:0] shift_a;
  logic [ShamtW-1:0] shamt;
  logic [WordW-1:0] shift_result;
  logic shift_err;

  dor_shifter #(
    .W(W)
  ) u_shifter (
    .op_i    (shift_op),
    .a_i     (shift_a),
    .shamt_i (shamt),
    .result_o(shift_result),
    .err_o   (shift_err)
  );

  task automatic run_shift();
    shift_op_e ops[3];
    logic [W-1:0] a;
    logic [W-1:0] expected;
    logic [WordW-1:0] clean_result;
    logic good;
    ops = '{SHIFT_SLL, SHIFT_SRL, SHIFT_SRA};
    for (int n = 0; n < Vectors; n++) begin
      a = pick_operand();
      foreach (ops[k]) begin
        shift_op = ops[k];
        shift_a = make_word(a);
        shamt = ShamtW'(n);
        #1;
        checks++;
        unique case (shift_op)
          SHIFT_SLL: expected = a << shamt;
          SHIFT_SRL: expected = a >> shamt;
          default:   expected = W'($signed(a) >>> shamt);
        endcase
        good = !shift_err && (shift_result[WordW-1:2] === expected);
        if (!good || !word_consistent(shift_result)) begin
          fail($sformatf(
               "shift %s a=%h s=%0d: got %h err=%b, expected %h",
               shift_op.name(),
               a,
               shamt,
               shift_result,
               shift_err,
               expected
               ));
        end
        clean_result = shift_result;
        expect_result_flip_caught(clean_result, "shifter");
        shift_a = make_word(a) ^ one_hot_flip(WordW);
        #1;
        flips++;
        if (!shift_err) fail($sformatf("shift: flip of a %h not flagged", shift_a));

        // Code flip
        shift_a  = make_word(a);
        shift_op = shift_op_e'(ops[k] ^ (3'b001 << $urandom_range(2)));
        #1;
        flips++;
        if (!shift_err) begin
          fail($sformatf("shift %s: code flip to %b not flagged", ops[k].name(), shift_op));
        end
      end
    end
  endtask

  // Address adder
  logic [WordW-1:0] add_a;
  logic [WordW-1:0] add_b;
  logic add_sub;
  logic [WordW-1:0] add_sum;
  logic add_err;

  dor_res_add #(
    .W(W)
  ) u_add (
    .a_i  (add_a),
    .b_i  (add_b),
    .sub_i(add_sub),
    .sum_o(add_sum),
    .err_o(add_err)
  );

  task automatic run_add();
    logic [W-1:0] a;
    logic [W-1:0] b;
    logic [W-1:0] expected;
    logic [WordW-1:0] clean_result;
    for (int n = 0; n < 2 * Vectors; n++) begin
      a = pick_operand();
      b = pick_operand();
      add_sub = n[0];
      add_a = make_word(a);
      add_b = make_word(b);
      #1;
      checks++;
      expected = add_sub ? a - b : a + b;
      if (add_err || add_sum[WordW-1:2] !== expected || !word_consistent(add_sum)) begin
        fail($sformatf("add sub=%b a=%h b=%h: got %h err=%b", add_sub, a, b, add_sum, add_err));
      end
      clean_result = add_sum;
      expect_result_flip_caught(clean_result, "adder");
      add_a = make_word(a) ^ one_hot_flip(WordW);
      #1;
      flips++;
      if (!add_err) fail("add: flip of a not flagged");
      add_a = make_word(a);
      add_b = make_word(b) ^ one_hot_flip(WordW);
      #1;
      flips++;
      if (!add_err) fail("add: flip of b not flagged");
    end
  endtask

  // Multiplier, a clean copy and one fed flipped operands
  logic mul_valid;
  mul_op_e mul_op;
  mul_op_e mul_op_flip;
  mul_op_e mul_ops[4] = '{MUL_MUL, MUL_MULH, MUL_MULHSU, MUL_MULHU};
  logic [WordW-1:0] mul_a;
  logic [WordW-1:0] mul_b;
  logic [WordW-1:0] mul_a_flip;
  logic [WordW-1:0] mul_b_flip;
  logic mul_flush;
  logic mul_hold;
  logic mul_valid_out;
  logic [WordW-1:0] mul_result;
  logic mul_err;
  logic mul_flip_valid_out;
  logic [WordW-1:0] unused_mul_flip_result;
  logic mul_flip_err;

  dor_mul #(
    .W(W)
  ) u_mul (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .valid_i (mul_valid),
    .op_i    (mul_op),
    .a_i     (mul_a),
    .b_i     (mul_b),
    .flush_i (mul_flush),
    .hold_i  (mul_hold),
    .valid_o (mul_valid_out),
    .result_o(mul_result),
    .err_o   (mul_err)
  );

  dor_mul #(
    .W(W)
  ) u_mul_flip (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .valid_i (mul_valid),
    .op_i    (mul_op_flip),
    .a_i     (mul_a_flip),
    .b_i     (mul_b_flip),
    .flush_i (mul_flush),
    .hold_i  (mul_hold),
    .valid_o (mul_flip_valid_out),
    .result_o(unused_mul_flip_result),
    .err_o   (mul_flip_err)
  );

  function automatic logic [W-1:0] mul_model(mul_op_e op, logic [W-1:0] a, logic [W-1:0] b);
    logic signed [2*W:0] a_ext;
    logic signed [2*W:0] b_ext;
    logic signed [2*W:0] product;
    a_ext   = (op == MUL_MULH || op == MUL_MULHSU) ? (2 * W + 1)'($signed(a)) : (2 * W + 1)'(a);
    b_ext   = (op == MUL_MULH) ? (2 * W + 1)'($signed(b)) : (2 * W + 1)'(b);
    product = a_ext * b_ext;
    return (op == MUL_MUL) ? product[W-1:0] : product[2*W-1:W];
  endfunction

  task automatic run_mul();
    logic [W-1:0] a;
    logic [W-1:0] b;
    logic expected_valid;
    logic [W-1:0] expected;
    int unsigned seen;
    expected_valid = 1'b0;
    expected = '0;
    seen = 0;
    mul_valid = 1'b0;
    mul_flush = 1'b0;
    mul_hold = 1'b0;
    for (int n = 0; n < 4 * Vectors; n++) begin
      @(negedge clk);

      // Outputs of the cycle, against the stage model
      if (mul_valid_out !== expected_valid) begin
        fail($sformatf("mul: valid_o %b, expected %b", mul_valid_out, expected_valid));
      end else if (expected_valid) begin
        seen++;
        checks++;
        if (mul_err || mul_result[WordW-1:2] !== expected || !word_consistent(mul_result)) begin
          fail($sformatf("mul: got %h err=%b, expected %h", mul_result, mul_err, expected));
        end
        expect_result_flip_caught(mul_result, "mul");
        flips++;
        if (!mul_flip_valid_out || !mul_flip_err) fail("mul: operand or code flip not flagged");
      end

      // Reset now and then in mid-traffic, with a new operation in the first cycle after it
      if ($urandom_range(199) == 0) begin
        pulse_reset();
        expected_valid = 1'b0;
        if (mul_valid_out || mul_flip_valid_out) fail("mul: valid_o after reset");
      end

      // Next cycle's inputs
      a          = pick_operand();
      b          = pick_operand();
      mul_valid  = ($urandom_range(7) != 0);
      mul_op     = mul_ops[$urandom_range(3)];
      mul_hold   = ($urandom_range(9) == 0);
      mul_flush  = ($urandom_range(29) == 0);
      mul_a      = make_word(a);
      mul_b      = make_word(b);
      mul_a_flip = mul_a;
      mul_b_flip = mul_b;
      mul_op_flip = mul_op;
      unique case ($urandom_range(2))
        0: mul_a_flip = mul_a ^ one_hot_flip(WordW);
        1: mul_b_flip = mul_b ^ one_hot_flip(WordW);
        default: mul_op_flip = mul_op_e'(mul_op ^ (3'b001 << $urandom_range(2)));
      endcase
      @(posedge clk);
      if (mul_flush) begin
        expected_valid = 1'b0;
      end else if (!mul_hold) begin
        expected_valid = mul_valid;
        expected = mul_model(mul_op, a, b);
      end
    end
    mul_valid = 1'b0;
    if (seen < Vectors) fail($sformatf("mul: only %0d results seen", seen));
  endtask

  // One flag of the second stage inverted while the result is out
  logic flipped_flag;

  task automatic run_mul_flags();
    int unsigned which;
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      mul_valid  = 1'b1;
      mul_hold   = 1'b0;
      mul_flush  = 1'b0;
      mul_op     = mul_ops[n%4];
      mul_a      = make_word(pick_operand());
      mul_b      = make_word(pick_operand());
      mul_a_flip = mul_a;
      mul_b_flip = mul_b;
      mul_op_flip = mul_op;
      @(negedge clk);
      mul_valid = 1'b0;
      which = $urandom_range(2);
      unique case (which)
        0: begin
          flipped_flag = !u_mul.high_half_q;
          force u_mul.high_half_q = flipped_flag;
        end
        1: begin
          flipped_flag = !u_mul.a_neg_q;
          force u_mul.a_neg_q = flipped_flag;
        end
        default: begin
          flipped_flag = !u_mul.b_neg_q;
          force u_mul.b_neg_q = flipped_flag;
        end
      endcase
      #1;
      flips++;
      if (!mul_valid_out || !mul_err) begin
        fail($sformatf("mul %s: flag %0d inverted in MEM not flagged", mul_op.name(), which));
      end
      release u_mul.high_half_q;
      release u_mul.a_neg_q;
      release u_mul.b_neg_q;
    end
    @(negedge clk);
  endtask

  // Divider, a clean copy and one fed flipped operands
  logic div_start;
  div_op_e div_op;
  div_op_e div_op_flip;
  div_op_e div_ops[4] = '{DIV_DIV, DIV_DIVU, DIV_REM, DIV_REMU};
  logic [WordW-1:0] div_a;
  logic [WordW-1:0] div_b;
  logic [WordW-1:0] div_a_flip;
  logic [WordW-1:0] div_b_flip;
  logic div_flush;
  logic div_busy;
  logic div_done;
  logic [WordW-1:0] div_result;
  logic div_err;
  logic div_flip_busy;
  logic div_flip_done;
  logic [WordW-1:0] unused_div_flip_result;
  logic div_flip_err;

  dor_div #(
    .W(W)
  ) u_div (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .start_i (div_start),
    .op_i    (div_op),
    .a_i     (div_a),
    .b_i     (div_b),
    .flush_i (div_flush),
    .busy_o  (div_busy),
    .done_o  (div_done),
    .result_o(div_result),
    .err_o   (div_err)
  );

  dor_div #(
    .W(W)
  ) u_div_flip (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .start_i (div_start),
    .op_i    (div_op_flip),
    .a_i     (div_a_flip),
    .b_i     (div_b_flip),
    .flush_i (div_flush),
    .busy_o  (div_flip_busy),
    .done_o  (div_flip_done),
    .result_o(unused_div_flip_result),
    .err_o   (div_flip_err)
  );

  function automatic logic [W-1:0] div_model(div_op_e op, logic [W-1:0] a, logic [W-1:0] b);
    logic overflow;
    overflow = (a == MinInt) && (b == '1);
    unique case (op)
      DIV_DIVU: return (b == '0) ? '1 : a / b;
      DIV_REMU: return (b == '0) ? a : a % b;
      DIV_DIV:  return (b == '0) ? '1 : overflow ? MinInt : W'($signed(a) / $signed(b));
      default:  return (b == '0) ? a : overflow ? '0 : W'($signed(a) % $signed(b));
    endcase
  endfunction

  function automatic logic [W-1:0] pick_divisor();
    int unsigned kind;
    kind = $urandom_range(5);
    unique case (kind)
      0: return '0;
      1: return '1;
      2: return W'($urandom_range(20) * 3);
      3: return W'(($urandom() >> $urandom_range(31)) * 3);
      default: return pick_operand();
    endcase
  endfunction

  // Flips the quotient or remainder register in the fix-up cycle
  logic [W-1:0] flipped_magnitude;

  task automatic flip_magnitude(logic quotient);
    logic [W-1:0] mask;
    mask = W'(1) << $urandom_range(W - 1);
    wait (u_div.state_q == u_div.DivFixup);
    if (quotient) begin
      flipped_magnitude = u_div.work_q ^ mask;
      force u_div.work_q = flipped_magnitude;
    end else begin
      flipped_magnitude = u_div.remainder_q ^ mask;
      force u_div.remainder_q = flipped_magnitude;
    end
    @(posedge clk);
    #1;
    release u_div.work_q;
    release u_div.remainder_q;
  endtask

  // Inverts a form or sign flag, or flips a divisor bit, in the fix-up cycle
  task automatic flip_flag();
    int unsigned which;
    which = $urandom_range(5);
    wait (u_div.state_q == u_div.DivFixup);
    unique case (which)
      0: begin
        flipped_flag = !u_div.want_remainder_q;
        force u_div.want_remainder_q = flipped_flag;
      end
      1: begin
        flipped_flag = !u_div.quotient_neg_q;
        force u_div.quotient_neg_q = flipped_flag;
      end
      2: begin
        flipped_flag = !u_div.remainder_neg_q;
        force u_div.remainder_neg_q = flipped_flag;
      end
      3: begin
        flipped_flag = !u_div.div_zero_q;
        force u_div.div_zero_q = flipped_flag;
      end
      4: begin
        flipped_flag = !u_div.overflow_q;
        force u_div.overflow_q = flipped_flag;
      end
      default: begin
        flipped_magnitude = u_div.divisor_q ^ (W'(1) << $urandom_range(W - 1));
        force u_div.divisor_q = flipped_magnitude;
      end
    endcase
    @(posedge clk);
    #1;
    release u_div.want_remainder_q;
    release u_div.quotient_neg_q;
    release u_div.remainder_neg_q;
    release u_div.div_zero_q;
    release u_div.overflow_q;
    release u_div.divisor_q;
  endtask

  // Holds the step count at zero, so the state machine never leaves the steps and the cycle
  // counter has to end the division
  task automatic hold_count();
    wait (u_div.state_q == u_div.DivStep);
    force u_div.count_q = '0;
    wait (div_done);
    @(posedge clk);
    #1;
    release u_div.count_q;
  endtask

  task automatic run_div();
    logic [W-1:0] a;
    logic [W-1:0] b;
    logic [W-1:0] expected;
    int unsigned kind;
    logic after_reset;
    div_start   = 1'b0;
    div_flush   = 1'b0;
    after_reset = 1'b0;
    for (int n = 0; n < DivVectors; n++) begin
      a = ($urandom_range(9) == 0) ? MinInt : pick_operand();
      b = pick_divisor();
      kind = $urandom_range(9);
      if (!after_reset) @(negedge clk);
      after_reset = 1'b0;
      div_op      = div_ops[n%4];
      div_a       = make_word(a);
      div_b       = make_word(b);
      div_a_flip  = div_a;
      div_b_flip  = div_b;
      div_op_flip = div_op;
      unique case ($urandom_range(2))
        0: div_a_flip = div_a ^ one_hot_flip(WordW);
        1: div_b_flip = div_b ^ one_hot_flip(WordW);
        default: div_op_flip = div_op_e'(div_op ^ (3'b001 << $urandom_range(2)));
      endcase
      div_start = 1'b1;
      @(negedge clk);
      div_start = 1'b0;
      expected  = div_model(div_op, a, b);

      // Reset some in mid-division, the next one starts in the first cycle after it
      if (kind == 3) begin
        repeat ($urandom_range(18)) @(negedge clk);
        pulse_reset();
        if (div_busy || div_done || div_flip_busy || div_flip_done) begin
          fail("div: reset did not return to idle");
        end
        after_reset = 1'b1;
        continue;
      end

      // Abort some in mid-division
      if (kind == 0) begin
        repeat ($urandom_range(18)) @(negedge clk);
        div_flush = 1'b1;
        @(negedge clk);
        div_flush = 1'b0;
        if (div_busy || div_done) fail("div: flush did not return to idle");
        continue;
      end

      if (kind == 1 || kind == 2) begin
        fork
          flip_magnitude(kind == 1);
        join_none
      end
      if (kind == 4) begin
        fork
          flip_flag();
        join_none
      end
      if (kind == 5) begin
        fork
          hold_count();
        join_none
      end
      while (!div_done) @(negedge clk);
      checks++;
      if (kind == 4 || kind == 5) begin
        flips++;
        if (!div_err) begin
          fail($sformatf(
               "div %s a=%h b=%h: %s not flagged",
               div_op.name(),
               a,
               b,
               (kind == 4) ? "flag or divisor flip in the fix-up" : "stuck step count"
               ));
        end
      end else if (kind == 1 || kind == 2) begin
        flips++;
        if (!div_err) begin
          fail($sformatf(
               "div %s a=%h b=%h: %s flip before fix-up not flagged",
               div_op.name(),
               a,
               b,
               (kind == 1) ? "quotient" : "remainder"
               ));
        end
      end else if (div_err || (div_result !== make_word(expected))) begin
        fail($sformatf(
             "div %s a=%h b=%h: got %h err=%b, expected %h",
             div_op.name(),
             a,
             b,
             div_result,
             div_err,
             expected
             ));
      end else begin
        expect_result_flip_caught(div_result, "div");
      end
      flips++;
      if (!div_flip_done || !div_flip_err) begin
        fail($sformatf("div %s a=%h b=%h: operand or code flip not flagged", div_op.name(), a, b));
      end
    end
  endtask

  // Short asynchronous reset between two clock edges
  task automatic pulse_reset();
    resets++;
`ifdef VERILATOR
    // Disable iff is sampled only at clock edges here, so assertions are held off over the
    // pulse and the next edge
    $assertkill;
`endif
    rst_n = 1'b0;
    #2;
    rst_n = 1'b1;
`ifdef VERILATOR
    fork
      begin
        @(posedge clk);
        #1 $asserton;
      end
    join_none
`endif
  endtask

  // Watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    errors = 0;
    checks = 0;
    flips = 0;
    resets = 0;
    mul_valid = 1'b0;
    mul_flush = 1'b0;
    mul_hold = 1'b0;
    div_start = 1'b0;
    div_flush = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    if (test == "alu" || test == "all") run_alu();
    if (test == "shift" || test == "all") run_shift();
    if (test == "add" || test == "all") run_add();
    if (test == "mul" || test == "all") begin
      run_mul();
      run_mul_flags();
    end
    if (test == "div" || test == "all") run_div();

    $display("%0d results checked, %0d planted flips, %0d resets", checks, flips, resets);
    if (checks == 0) fail("nothing was checked");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

// Runs the 8-bit proof harnesses in simulation, so their properties are also checked as SVA
`timescale 1ns / 1ps

module tb_fv;

  import dor_core_pkg::*;

  localparam int unsigned W = 8;
  localparam int unsigned Cycles = 1 << 21;
  localparam int unsigned Watchdog = Cycles + 1000;

  logic clk;
  logic rst_n;
  logic [31:0] cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [W+1:0] flip_word();
    return (W + 2)'(1) << $urandom_range(W + 1);
  endfunction

  function automatic logic [W-1:0] flip_value();
    return W'(1) << $urandom_range(W - 1);
  endfunction

  // Multiples of 3 and -1 often, so the quotient digit sum and overflow are exercised
  function automatic logic [W-1:0] pick_divisor();
    int unsigned kind;
    kind = $urandom_range(7);
    if (kind < 2) return W'($urandom_range(3) * 3);
    if (kind == 2) return '1;
    return W'($urandom());
  endfunction

  // One flip over both operands and the three-bit operation code
  function automatic logic [2*W+6:0] flip_pair_code();
    return (2 * W + 7)'(1) << $urandom_range(2 * W + 6);
  endfunction

  // Exhaustive operand pairs from the cycle count, random flips
  logic [W-1:0] a_value;
  logic [W-1:0] b_value;
  assign a_value = cycle[7:0];
  assign b_value = cycle[15:8];

  alu_op_e alu_op;
  logic [W+1:0] alu_a_flip;
  logic [W+1:0] alu_b_flip;
  logic [W+1:0] alu_result_flip;
  logic [W-1:0] alu_form_flip;
  logic [1:0] alu_form_sel;
  logic [3:0] alu_op_flip;
  alu_op_e alu_ops[8] = '{ALU_ADD, ALU_SUB, ALU_XOR, ALU_OR, ALU_AND, ALU_SLT, ALU_SLTU, ALU_PASS_B};

  shift_op_e shift_op;
  logic [2:0] shift_op_flip;
  shift_op_e shift_ops[3] = '{SHIFT_SLL, SHIFT_SRL, SHIFT_SRA};
  logic [W+1:0] shift_a_flip;
  logic [W+1:0] shift_result_flip;
  logic [W-1:0] shift_part_flip;
  logic shift_part_sel;

  logic add_sub;
  logic [W+1:0] add_a_flip;
  logic [W+1:0] add_b_flip;
  logic [W+1:0] add_result_flip;

  logic mul_valid;
  mul_op_e mul_op;
  logic [2:0] mul_op_flip;
  mul_op_e mul_ops[4] = '{MUL_MUL, MUL_MULH, MUL_MULHSU, MUL_MULHU};
  logic mul_flush;
  logic mul_hold;
  logic [2*W+3:0] mul_operand_flip;
  logic [W+1:0] mul_result_flip;
  logic [W-1:0] mul_half_flip;
  logic mul_half_sel;

  logic div_start;
  div_op_e div_op;
  logic [2:0] div_op_flip;
  div_op_e div_ops[4] = '{DIV_DIV, DIV_DIVU, DIV_REM, DIV_REMU};
  logic [W-1:0] div_a;
  logic [W-1:0] div_b;
  logic div_flush;
  logic [2*W+3:0] div_operand_flip;
  logic [W+1:0] div_result_flip;
  logic [W-1:0] div_part_flip;
  logic div_part_sel;
  logic div_idle;

  assign div_idle = !u_div.busy && !u_div.done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Inputs change away from the sampling edge
  always @(negedge clk) begin
    alu_op <= alu_ops[$urandom_range(7)];
    alu_op_flip <= 4'(1) << $urandom_range(3);
    alu_a_flip <= flip_word();
    alu_b_flip <= flip_word();
    alu_result_flip <= flip_word();
    alu_form_flip <= flip_value();
    alu_form_sel <= 2'($urandom_range(3));

    shift_op <= shift_ops[$urandom_range(2)];
    shift_op_flip <= 3'(1) << $urandom_range(2);
    shift_a_flip <= flip_word();
    shift_result_flip <= flip_word();
    shift_part_flip <= flip_value();
    shift_part_sel <= 1'($urandom_range(1));

    add_sub <= 1'($urandom_range(1));
    add_a_flip <= flip_word();
    add_b_flip <= flip_word();
    add_result_flip <= flip_word();

    mul_valid <= ($urandom_range(7) != 0);
    mul_op <= mul_ops[$urandom_range(3)];
    mul_flush <= ($urandom_range(31) == 0);
    mul_hold <= ($urandom_range(7) == 0);
    {mul_operand_flip, mul_op_flip} <= flip_pair_code();
    mul_result_flip <= flip_word();
    mul_half_flip <= flip_value();
    mul_half_sel <= 1'($urandom_range(1));

    div_start <= div_idle && ($urandom_range(3) != 0);
    div_op <= div_ops[$urandom_range(3)];
    div_a <= ($urandom_range(7) == 0) ? 8'h80 : W'($urandom());
    div_b <= pick_divisor();
    div_flush <= ($urandom_range(63) == 0);
    {div_operand_flip, div_op_flip} <= flip_pair_code();
    div_result_flip <= flip_word();
    div_part_flip <= flip_value();
    div_part_sel <= 1'($urandom_range(1));
  end

  fv_alu #(
    .W(W)
  ) u_alu (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .op_i         (alu_op),
    .a_value_i    (a_value),
    .b_value_i    (b_value),
    .a_flip_i     (alu_a_flip),
    .b_flip_i     (alu_b_flip),
    .result_flip_i(alu_result_flip),
    .form_flip_i  (alu_form_flip),
    .form_sel_i   (alu_form_sel),
    .op_flip_i    (alu_op_flip)
  );

  fv_shift #(
    .W(W)
  ) u_shift (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .op_i         (shift_op),
    .a_value_i    (a_value),
    .shamt_i      (b_value[2:0]),
    .a_flip_i     (shift_a_flip),
    .result_flip_i(shift_result_flip),
    .part_flip_i  (shift_part_flip),
    .part_sel_i   (shift_part_sel),
    .op_flip_i    (shift_op_flip)
  );

  fv_add #(
    .W(W)
  ) u_add (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .sub_i        (add_sub),
    .a_value_i    (a_value),
    .b_value_i    (b_value),
    .a_flip_i     (add_a_flip),
    .b_flip_i     (add_b_flip),
    .result_flip_i(add_result_flip)
  );

  fv_mul #(
    .W(W)
  ) u_mul (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .valid_i       (mul_valid),
    .op_i          (mul_op),
    .a_value_i     (a_value),
    .b_value_i     (b_value),
    .flush_i       (mul_flush),
    .hold_i        (mul_hold),
    .operand_flip_i(mul_operand_flip),
    .op_flip_i     (mul_op_flip),
    .result_flip_i (mul_result_flip),
    .half_flip_i   (mul_half_flip),
    .half_sel_i    (mul_half_sel)
  );

  fv_div #(
    .W(W)
  ) u_div (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .start_i       (div_start),
    .op_i          (div_op),
    .a_value_i     (div_a),
    .b_value_i     (div_b),
    .flush_i       (div_flush),
    .operand_flip_i(div_operand_flip),
    .op_flip_i     (div_op_flip),
    .result_flip_i (div_result_flip),
    .part_flip_i   (div_part_flip),
    .part_sel_i    (div_part_sel)
  );

  // Coverage of the cases that matter
  int unsigned div_done_count;
  int unsigned mul_valid_count;
  always @(posedge clk) begin
    if (rst_n && u_div.done) div_done_count++;
    if (rst_n && u_mul.valid) mul_valid_count++;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    div_done_count = 0;
    mul_valid_count = 0;
    div_start = 1'b0;
    div_flush = 1'b0;
    mul_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    wait (cycle == Cycles - 1);
    @(posedge clk);
    $display("%0d cycles, %0d multiplier results, %0d divider results", Cycles, mul_valid_count,
             div_done_count);
    if (div_done_count < 10000 || mul_valid_count < Cycles / 2) begin
      $error("too few results checked");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

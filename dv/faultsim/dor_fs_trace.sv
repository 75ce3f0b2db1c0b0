// Operand trace of the main core's arithmetic units, for the stuck-at fault simulation
module dor_fs_trace #(
  parameter int unsigned W = 32
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          enable_i,
  input logic                          alu_use_i,
  input dor_core_pkg::alu_op_e         alu_op_i,
  input logic                  [W-1:0] alu_a_i,
  input logic                  [W-1:0] alu_b_i,
  input logic                          mul_load_i,
  input dor_core_pkg::mul_op_e         mul_op_i,
  input logic                  [W-1:0] mul_a_i,
  input logic                  [W-1:0] mul_b_i,
  input logic                          shift_use_i,
  input dor_core_pkg::shift_op_e       shift_op_i,
  input logic                  [W-1:0] shift_a_i,
  input logic          [$clog2(W)-1:0] shift_amount_i,
  input logic                          div_start_i,
  input dor_core_pkg::div_op_e         div_op_i,
  input logic                  [W-1:0] div_a_i,
  input logic                  [W-1:0] div_b_i
);

  int    file;
  string path;
  int    alu_count;
  int    mul_count;
  int    shift_count;
  int    div_count;

  initial begin
    file = 0;
    alu_count = 0;
    mul_count = 0;
    shift_count = 0;
    div_count = 0;
    if (enable_i && $value$plusargs("fs_trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) $error("cannot write the operand trace %s", path);
    end
  end

  // One line per operation that leaves EX
  always @(posedge clk_i) begin
    if (file != 0 && rst_ni) begin
      if (alu_use_i) begin
        $fdisplay(file, "alu %0d %08x %08x", alu_op_i, alu_a_i, alu_b_i);
        alu_count <= alu_count + 1;
      end
      if (mul_load_i) begin
        $fdisplay(file, "mul %0d %08x %08x", mul_op_i, mul_a_i, mul_b_i);
        mul_count <= mul_count + 1;
      end
      if (shift_use_i) begin
        $fdisplay(file, "shift %0d %08x %08x", shift_op_i, shift_a_i, W'(shift_amount_i));
        shift_count <= shift_count + 1;
      end
      if (div_start_i) begin
        $fdisplay(file, "div %0d %08x %08x", div_op_i, div_a_i, div_b_i);
        div_count <= div_count + 1;
      end
    end
  end

  final begin
    if (file != 0) begin
      $fclose(file);
      $display("operand trace: %0d ALU, %0d multiplier, %0d shifter and %0d divider operations in %s",
               alu_count, mul_count, shift_count, div_count, path);
    end
  end

endmodule

// Operand trace hook in every core; only the main core writes
bind dor_core dor_fs_trace #(
  .W(XLEN)
) u_fs_trace (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .enable_i  (!LockstepChecker),
  .alu_use_i (ex_advance && ((ex_q.op.unit == UNIT_ALU) || (ex_q.op.unit == UNIT_BRANCH))),
  .alu_op_i  (ex_q.op.alu_op),
  .alu_a_i   (alu_a.value),
  .alu_b_i   (alu_b.value),
  .mul_load_i(mul_valid),
  .mul_op_i  (ex_q.op.mul_op),
  .mul_a_i   (fwd_a.value),
  .mul_b_i   (fwd_b.value)
);

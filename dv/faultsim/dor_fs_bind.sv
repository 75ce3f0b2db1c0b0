// Operand trace hook in every core; only the main core writes
bind dor_core dor_fs_trace #(
  .W(XLEN)
) u_fs_trace (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .enable_i      (!LockstepChecker),
  .alu_use_i     (ex_advance && ((ex_q.op.unit == UNIT_ALU) || (ex_q.op.unit == UNIT_BRANCH))),
  .alu_op_i      (ex_q.op.alu_op),
  .alu_a_i       (alu_a.value),
  .alu_b_i       (alu_b.value),
  .mul_load_i    (mul_valid),
  .mul_op_i      (ex_q.op.mul_op),
  .mul_a_i       (fwd_a.value),
  .mul_b_i       (fwd_b.value),
  .shift_use_i   (ex_advance && (ex_q.op.unit == UNIT_SHIFT)),
  .shift_op_i    (ex_q.op.shift_op),
  .shift_a_i     (fwd_a.value),
  .shift_amount_i(ex_q.op.opb_imm ? ex_q.op.imm[ShamtW-1:0] : fwd_b.value[ShamtW-1:0]),
  .div_start_i   (div_start),
  .div_op_i      (ex_q.op.div_op),
  .div_a_i       (fwd_a.value),
  .div_b_i       (fwd_b.value)
);

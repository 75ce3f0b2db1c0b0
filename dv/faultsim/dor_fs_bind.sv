// Operand trace hook in every core; only the main core writes
bind dor_core dor_fs_trace #(
  .W(XLEN)
) u_fs_trace (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .enable_i      (!LockstepChecker),
  .alu_use_i     (u_ex.ex_advance &&
                  ((u_ex.ex_q.op.unit == dor_core_pipe_pkg::UNIT_ALU) ||
                   (u_ex.ex_q.op.unit == dor_core_pipe_pkg::UNIT_BRANCH))),
  .alu_op_i      (u_ex.ex_q.op.alu_op),
  .alu_a_i       (u_ex.alu_a.value),
  .alu_b_i       (u_ex.alu_b.value),
  .mul_load_i    (u_ex.mul_valid),
  .mul_op_i      (u_ex.ex_q.op.mul_op),
  .mul_a_i       (u_ex.fwd_a.value),
  .mul_b_i       (u_ex.fwd_b.value),
  .shift_use_i   (u_ex.ex_advance && (u_ex.ex_q.op.unit == dor_core_pipe_pkg::UNIT_SHIFT)),
  .shift_op_i    (u_ex.ex_q.op.shift_op),
  .shift_a_i     (u_ex.fwd_a.value),
  .shift_amount_i(u_ex.ex_q.op.opb_imm ? u_ex.ex_q.op.imm[dor_core_pipe_pkg::ShamtW-1:0] :
                                         u_ex.fwd_b.value[dor_core_pipe_pkg::ShamtW-1:0]),
  .div_start_i   (u_ex.div_start),
  .div_op_i      (u_ex.ex_q.op.div_op),
  .div_a_i       (u_ex.fwd_a.value),
  .div_b_i       (u_ex.fwd_b.value)
);

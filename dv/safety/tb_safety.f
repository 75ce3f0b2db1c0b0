-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_safety_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/common/dor_hamming_enc.sv
rtl/common/dor_hamming_dec.sv
rtl/safety/dor_log_ram.sv
rtl/safety/dor_err_collect.sv
rtl/safety/dor_escalation.sv
rtl/safety/dor_fault_log.sv
rtl/safety/dor_wdog.sv
rtl/safety/dor_deadline_mon.sv
rtl/safety/dor_err_inject.sv
rtl/common/dor_tmr_reg.sv
rtl/bus/dor_reg_rsp.sv
rtl/safety/dor_safety_regs.sv
rtl/safety/dor_safety_unit.sv
dv/safety/dor_reg_bfm.sv
dv/safety/tb_safety.sv

-Irtl/include
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_mem_pkg.sv
rtl/pkg/dor_recovery_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/recovery/dor_checkpoint.sv
rtl/recovery/dor_retry_ctrl.sv
rtl/recovery/dor_rollback_ctrl.sv
rtl/recovery/dor_recovery_unit.sv
dv/recovery/tb_recovery.sv

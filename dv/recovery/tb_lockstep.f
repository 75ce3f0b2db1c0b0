-Irtl/include
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_mem_pkg.sv
rtl/pkg/dor_recovery_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/recovery/dor_lockstep.sv
dv/recovery/tb_lockstep.sv

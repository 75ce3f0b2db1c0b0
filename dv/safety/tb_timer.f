-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_safety_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/bus/dor_reg_rsp.sv
rtl/bus/dor_cycle_timer.sv
dv/safety/dor_reg_bfm.sv
dv/safety/tb_timer.sv

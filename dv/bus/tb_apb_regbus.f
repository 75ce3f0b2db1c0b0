-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/bus/dor_regbus.sv
rtl/bus/dor_apb_sub.sv
dv/bus/tb_apb_regbus.sv

-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/bus/dor_ahb_mgr.sv
dv/bus/tb_ahb_mgr.sv

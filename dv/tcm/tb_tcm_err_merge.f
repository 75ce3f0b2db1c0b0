-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/mem/dor_tcm_err_merge.sv
dv/tcm/tb_tcm_err_merge.sv

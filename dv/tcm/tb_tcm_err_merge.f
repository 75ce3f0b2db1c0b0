-Irtl/include
rtl/pkg/dor_pkg.sv
rtl/mem/dor_tcm_err_merge.sv
dv/tcm/tb_tcm_err_merge.sv

-Irtl/include
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_core_pkg.sv
rtl/pkg/dor_res_pkg.sv
rtl/pkg/dor_core_pipe_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/core/dor_res_gen.sv
rtl/core/dor_res_check.sv
rtl/core/dor_res_addsub.sv
rtl/core/dor_res_add.sv
rtl/core/dor_res_logic_chk.sv
rtl/core/dor_res_shift_chk.sv
rtl/core/dor_res_mul_chk.sv
rtl/core/dor_res_div_chk.sv
rtl/core/dor_alu.sv
rtl/core/dor_shifter.sv
rtl/core/dor_mul.sv
rtl/core/dor_div.sv
rtl/core/dor_rvc_expand.sv
rtl/core/dor_decode.sv
rtl/core/dor_regfile.sv
rtl/core/dor_pmp.sv
rtl/core/dor_csr.sv
rtl/core/dor_lsu.sv
rtl/core/dor_fetch.sv
rtl/core/dor_core_ex.sv
rtl/core/dor_core_wb.sv
rtl/core/dor_core.sv

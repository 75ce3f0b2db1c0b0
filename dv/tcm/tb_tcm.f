-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/pkg/dor_mem_pkg.sv
rtl/mem/dor_secded_enc.sv
rtl/mem/dor_secded_dec.sv
rtl/mem/dor_sram_model.sv
rtl/mem/dor_sram_wrap.sv
rtl/mem/dor_scrubber.sv
rtl/mem/dor_tcm_arb.sv
rtl/mem/dor_tcm.sv
dv/tcm/tb_tcm.sv

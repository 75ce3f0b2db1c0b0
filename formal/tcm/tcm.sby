[options]
mode bmc
depth 18
timeout 3600

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -I. --top fv_tcm dor_pkg.sv dor_mem_pkg.sv dor_tmr_reg.sv fv_codec_pkg.sv fv_secded_enc.sv fv_secded_dec.sv fv_sram_wrap.sv dor_scrubber.sv dor_tcm_arb.sv dor_tcm.sv fv_tcm.sv
prep -top fv_tcm
async2sync

[files]
../../rtl/include/dor_assert.svh
../../rtl/pkg/dor_pkg.sv
../../rtl/pkg/dor_mem_pkg.sv
../../rtl/common/dor_tmr_reg.sv
../../rtl/mem/dor_scrubber.sv
../../rtl/mem/dor_tcm_arb.sv
../../rtl/mem/dor_tcm.sv
fv_codec_pkg.sv
fv_secded_enc.sv
fv_secded_dec.sv
fv_sram_wrap.sv
fv_tcm.sv

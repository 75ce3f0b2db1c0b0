[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I. --top fv_codec dor_pkg.sv dor_mem_pkg.sv fv_codec_pkg.sv dor_secded_enc.sv dor_secded_dec.sv fv_codec.sv
prep -top fv_codec

[files]
../../rtl/include/dor_assert.svh
../../rtl/pkg/dor_pkg.sv
../../rtl/pkg/dor_mem_pkg.sv
../../rtl/mem/dor_secded_enc.sv
../../rtl/mem/dor_secded_dec.sv
fv_codec_pkg.sv
fv_codec.sv

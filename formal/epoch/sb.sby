[options]
mode prove
depth 4
timeout 1800

[engines]
smtbmc bitwuzla

[script]
exec -- sed -f reduce.sed dor_pkg.sv > dor_pkg_reduced.sv
read_slang -D SYNTHESIS -D FORMAL -I. --top fv_sb dor_pkg_reduced.sv dor_mem_pkg.sv dor_epoch_pkg.sv dor_tmr_reg.sv dor_secded_enc.sv dor_secded_dec.sv dor_store_buffer.sv fv_core_model.sv fv_sb_check.sv fv_sb.sv
prep -top fv_sb
async2sync

[files]
reduce.sed
fv_epoch_prop.svh
../../rtl/include/dor_assert.svh
../../rtl/pkg/dor_pkg.sv
../../rtl/pkg/dor_mem_pkg.sv
../../rtl/pkg/dor_epoch_pkg.sv
../../rtl/common/dor_tmr_reg.sv
../../rtl/mem/dor_secded_enc.sv
../../rtl/mem/dor_secded_dec.sv
../../rtl/epoch/dor_store_buffer.sv
fv_core_model.sv
fv_sb_check.sv
fv_sb.sv

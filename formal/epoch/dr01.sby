[options]
mode bmc
depth 24
timeout 1800

[engines]
smtbmc bitwuzla

[script]
exec -- sed -f reduce.sed dor_pkg.sv > dor_pkg_reduced.sv
read_slang -D SYNTHESIS -D FORMAL -I. --top fv_dr01 dor_pkg_reduced.sv dor_mem_pkg.sv dor_epoch_pkg.sv dor_tmr_reg.sv dor_secded_enc.sv dor_secded_dec.sv dor_epoch_ctrl.sv dor_store_buffer.sv dor_io_log.sv dor_router_match.sv dor_router_issue.sv dor_data_router.sv dor_epoch_unit.sv fv_dr01_check.sv fv_dr01.sv
prep -top fv_dr01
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
../../rtl/epoch/dor_epoch_ctrl.sv
../../rtl/epoch/dor_store_buffer.sv
../../rtl/epoch/dor_io_log.sv
../../rtl/epoch/dor_router_match.sv
../../rtl/epoch/dor_router_issue.sv
../../rtl/epoch/dor_data_router.sv
../../rtl/epoch/dor_epoch_unit.sv
fv_dr01_check.sv
fv_dr01.sv

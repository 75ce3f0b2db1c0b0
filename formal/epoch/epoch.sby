[tasks]
ctrl
log

[options]
mode bmc
depth 16
timeout 1800

[engines]
smtbmc bitwuzla

[script]
exec -- sed -f reduce.sed dor_pkg.sv > dor_pkg_reduced.sv
read_slang -D SYNTHESIS -D FORMAL -I. --top fv_epoch dor_pkg_reduced.sv dor_mem_pkg.sv dor_epoch_pkg.sv dor_tmr_reg.sv dor_secded_enc.sv dor_secded_dec.sv dor_epoch_ctrl.sv dor_io_log.sv fv_core_model.sv fv_ctrl_check.sv fv_log_check.sv fv_epoch.sv
prep -top fv_epoch
async2sync
# the controller and the log properties are proved as separate tasks, each with the 19
# copy-agreement assertions of the controller's and the log's triplicated registers and the
# harness's check that the tag-order event stays quiet
flatten
ctrl: chformal -assert -remove fv_epoch/u_log_check.*
ctrl: select -assert-count 29 t:$assert
log: chformal -assert -remove fv_epoch/u_ctrl_check.*
log: select -assert-count 26 t:$assert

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
../../rtl/epoch/dor_io_log.sv
fv_core_model.sv
fv_ctrl_check.sv
fv_log_check.sv
fv_epoch.sv

-Irtl/include
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_mem_pkg.sv
rtl/pkg/dor_epoch_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/mem/dor_secded_enc.sv
rtl/mem/dor_secded_dec.sv
rtl/epoch/dor_epoch_ctrl.sv
rtl/epoch/dor_store_buffer.sv
rtl/epoch/dor_io_log.sv
rtl/epoch/dor_router_match.sv
rtl/epoch/dor_router_issue.sv
rtl/epoch/dor_data_router.sv
rtl/epoch/dor_epoch_unit.sv
dv/epoch/tb_epoch_unit.sv
-Iformal/epoch
formal/epoch/fv_sb_check.sv
formal/epoch/fv_log_check.sv
formal/epoch/fv_ctrl_check.sv
formal/epoch/fv_dr01_check.sv
dv/epoch/tb_epoch_bind.sv

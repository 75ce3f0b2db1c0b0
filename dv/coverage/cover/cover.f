dv/coverage/cover/dor_cov_collect.sv
dv/coverage/cover/dor_cov_escalation.sv
dv/coverage/cover/dor_cov_checkpoint.sv
dv/coverage/cover/dor_cov_epoch_ctrl.sv
dv/coverage/cover/dor_cov_store_buffer.sv
dv/coverage/cover/dor_cov_io_log.sv
dv/coverage/cover/dor_cov_top.sv
dv/coverage/cover/dor_cov_bind.sv

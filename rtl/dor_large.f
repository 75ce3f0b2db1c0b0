-Irtl/include
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_core_pkg.sv
rtl/pkg/dor_res_pkg.sv
rtl/pkg/dor_core_pipe_pkg.sv
rtl/pkg/dor_mem_pkg.sv
rtl/pkg/dor_epoch_pkg.sv
rtl/pkg/dor_safety_pkg.sv
rtl/pkg/dor_periph_pkg.sv
rtl/pkg/dor_recovery_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/common/dor_tmr_report.sv
rtl/common/dor_hamming_enc.sv
rtl/common/dor_hamming_dec.sv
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
rtl/mem/dor_sram_model.sv
rtl/mem/dor_scrubber.sv
rtl/mem/dor_secded_dec.sv
rtl/mem/dor_secded_enc.sv
rtl/mem/dor_sram_wrap.sv
rtl/mem/dor_tcm_arb.sv
rtl/mem/dor_tcm.sv
rtl/mem/dor_tcm_err_merge.sv
rtl/actuator/dor_act_limit.sv
rtl/actuator/dor_actuator_regs.sv
rtl/actuator/dor_actuator_unit.sv
rtl/actuator/dor_mtq_pwm.sv
rtl/actuator/dor_wheel_tx.sv
rtl/bus/dor_ahb_mgr.sv
rtl/bus/dor_apb_sub.sv
rtl/bus/dor_cycle_timer.sv
rtl/bus/dor_regbus.sv
rtl/bus/dor_rst_gen.sv
rtl/bus/dor_sync.sv
rtl/bus/dor_sync_tmr.sv
rtl/bus/dor_rst_vote.sv
rtl/bus/dor_reg_rsp.sv
rtl/bus/dor_sys_regs.sv
rtl/bus/dor_vic.sv
rtl/epoch/dor_router_match.sv
rtl/epoch/dor_router_issue.sv
rtl/epoch/dor_data_router.sv
rtl/epoch/dor_epoch_ctrl.sv
rtl/epoch/dor_epoch_unit.sv
rtl/epoch/dor_io_log.sv
rtl/epoch/dor_store_buffer.sv
rtl/safety/dor_deadline_mon.sv
rtl/safety/dor_err_collect.sv
rtl/safety/dor_err_inject.sv
rtl/safety/dor_escalation.sv
rtl/safety/dor_fault_log.sv
rtl/safety/dor_log_ram.sv
rtl/safety/dor_safety_regs.sv
rtl/safety/dor_safety_unit.sv
rtl/safety/dor_wdog.sv
rtl/sensor/dor_crc16.sv
rtl/sensor/dor_gyro_vote.sv
rtl/sensor/dor_sensor_chan.sv
rtl/sensor/dor_sensor_regs.sv
rtl/sensor/dor_sensor_unit.sv
rtl/sensor/dor_spi_mgr.sv
rtl/sensor/dor_tracker_frame.sv
rtl/sensor/dor_uart_rx.sv
rtl/recovery/dor_lockstep.sv
rtl/recovery/dor_checkpoint.sv
rtl/recovery/dor_retry_ctrl.sv
rtl/recovery/dor_rollback_ctrl.sv
rtl/recovery/dor_recovery_unit.sv
rtl/top/dor_periph.sv
rtl/top/dor_dcls_top.sv

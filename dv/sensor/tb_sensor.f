-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_mem_pkg.sv
rtl/pkg/dor_periph_pkg.sv
rtl/bus/dor_sync.sv
rtl/bus/dor_sync_tmr.sv
rtl/mem/dor_secded_enc.sv
rtl/mem/dor_secded_dec.sv
rtl/sensor/dor_crc16.sv
rtl/sensor/dor_spi_mgr.sv
rtl/sensor/dor_uart_rx.sv
rtl/sensor/dor_tracker_frame.sv
rtl/sensor/dor_sensor_chan.sv
rtl/sensor/dor_gyro_vote.sv
rtl/common/dor_tmr_reg.sv
rtl/bus/dor_reg_rsp.sv
rtl/sensor/dor_sensor_regs.sv
rtl/sensor/dor_sensor_unit.sv
dv/sensor/tb_sensor.sv

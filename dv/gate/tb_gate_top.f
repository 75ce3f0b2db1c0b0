-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
dv/tb/dor_tb_pkg.sv
dv/tb/dor_apb_host.sv
dv/tb/dor_ahb_sub.sv
dv/tb/dor_spi_sensor.sv
dv/tb/dor_uart_tracker.sv
dv/tb/dor_wheel_model.sv
dv/tb/dor_mtq_model.sv
dv/gate/tb_gate_top.sv

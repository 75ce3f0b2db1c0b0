-Irtl/include
-Idv/tb
dv/ref/dor_iss_pkg.sv
dv/tb/dor_tb_pkg.sv
dv/tb/dor_tlm_pkg.sv
dv/tb/dor_apb_host.sv
dv/tb/dor_ahb_sub.sv
dv/tb/dor_spi_sensor.sv
dv/tb/dor_uart_tracker.sv
dv/tb/dor_wheel_model.sv
dv/tb/dor_mtq_model.sv
dv/tb/dor_plant.sv
dv/tb/dor_scoreboard.sv
dv/tb/tb_dcls_top.sv
dv/ref/dor_iss.c
dv/ref/dor_iss_dpi.c

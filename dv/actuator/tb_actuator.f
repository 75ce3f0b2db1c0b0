-Irtl/include
-Idv/tb
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_periph_pkg.sv
rtl/common/dor_tmr_reg.sv
rtl/sensor/dor_crc16.sv
rtl/actuator/dor_act_limit.sv
rtl/actuator/dor_wheel_tx.sv
rtl/actuator/dor_mtq_pwm.sv
rtl/bus/dor_reg_rsp.sv
rtl/actuator/dor_actuator_regs.sv
rtl/actuator/dor_actuator_unit.sv
dv/actuator/tb_actuator.sv

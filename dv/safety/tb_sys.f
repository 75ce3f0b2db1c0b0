-Irtl/include
rtl/pkg/dor_pkg.sv
rtl/pkg/dor_build_pkg.sv
rtl/pkg/dor_safety_pkg.sv
rtl/bus/dor_sync.sv
rtl/bus/dor_sync_tmr.sv
rtl/bus/dor_rst_vote.sv
rtl/bus/dor_rst_gen.sv
rtl/common/dor_tmr_reg.sv
rtl/bus/dor_reg_rsp.sv
rtl/bus/dor_sys_regs.sv
dv/safety/dor_reg_bfm.sv
dv/safety/tb_sys.sv

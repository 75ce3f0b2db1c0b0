# Upsets of the registers that drive HWDATA and PRDATA: one copy of the write data in the data
# phase of a write and one copy of the read data in the last cycle of a host read of SYS.ID,
# during the short control law. The streams are compared with the same fault-free runs as the
# epoch upset tests, and in the large build the torquer gate pulses as well.
PINUP_ARGS = $(call HARDEP_ARGS,$(1)) $(if $(filter large,$(1)),+pwm_in=$(HARDEP_GOLDEN_large)/golden_pwm.txt)
PINUP_FLIP_ahb_wdata_upset := +uc2_flip0=40:ahb_manager:u_hwdata.copy_b_q:13
PINUP_FLIP_apb_rdata_upset := +uc2_flip0=100:apb:u_rdata.copy_c_q:22

$(foreach b,$(TOP_BUILDS),$(foreach t,ahb_wdata_upset apb_rdata_upset,\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call PINUP_ARGS,$(b)) $(PINUP_FLIP_$(t))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))

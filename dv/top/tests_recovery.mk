# Recovery cases: the retry count across a rollback, and flagged instructions that also fault
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,retry_count,$(b),retry_count,retry_count,+max_cycles=300000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,flag_fault,$(b),flag_fault,flag_fault,+max_cycles=300000)))

# The same store upset held by the checker
TESTS += top_flag_fault_checker_large
test-top_flag_fault_checker_large: $(SW_DIR)/flag_fault/flag_fault.hex
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=flag_fault +flip_target=1 +max_cycles=300000,$(TOP_DIR)/flag_fault_checker_large)

# A load base upset out of every region, and into AHB memory
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,flag_fault_load,$(b),flag_fault,flag_fault,+flip_load +max_cycles=300000)))
TESTS += top_flag_fault_ahb_large
test-top_flag_fault_ahb_large: $(SW_DIR)/flag_fault/flag_fault.hex
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=flag_fault +flip_load +flip_bit=30 +max_cycles=300000,$(TOP_DIR)/flag_fault_ahb_large)
TESTS += top_flag_fault_load_checker_large
test-top_flag_fault_load_checker_large: $(SW_DIR)/flag_fault/flag_fault.hex
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=flag_fault +flip_load +flip_target=1 +max_cycles=300000,$(TOP_DIR)/flag_fault_load_checker_large)

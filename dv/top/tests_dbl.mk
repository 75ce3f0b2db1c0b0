# Two upsets of the use-case-2 campaign in one ladder window on the large build, against the
# fault-free wheel and AHB streams of the campaign
DBL_GOLDEN := $(BUILD_DIR)/top/uc2_large
DBL_ARGS := +stream_in=$(DBL_GOLDEN)/golden_wheel.txt +ahb_in=$(DBL_GOLDEN)/golden_ahb.txt +max_cycles=300000
DBL_TESTS := double_upset_reset double_upset_late

# A rebooted program counts its steps from zero, so its last frames come after the end of the
# campaign's fault-free run. A fault-free run of the same control law over more steps gives
# them. Parallel tests may both want it, so each run writes its own copy and moves it in.
DBL_LONG_DIR := $(BUILD_DIR)/top/dbl_long_large
DBL_LONG_PROGRAM := $(SW_DIR)/control_extended/control_extended.hex
DBL_LONG_TMP := $(DBL_LONG_DIR)/golden.$(shell echo $$PPID)
$(DBL_LONG_DIR)/golden_wheel.txt: $(DBL_LONG_PROGRAM) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=uc2 +flips=0 +stream_out=$(DBL_LONG_TMP)/wheel.txt +max_cycles=400000,$(DBL_LONG_TMP))
	@if [ "$(COV_STEP)" != plan ]; then mv $(DBL_LONG_TMP)/wheel.txt $@; fi
	@rm -rf $(DBL_LONG_TMP)

# A checker x26 upset rolled back at the next step, then a main-core minstret upset before the
# first commit after that rollback or after it, a second rollback either way
$(eval $(call top_test,double_upset_reset,large,control_short,double_upset_reset,$(DBL_ARGS) +stream_long=$(DBL_LONG_DIR)/golden_wheel.txt))
$(eval $(call top_test,double_upset_late,large,control_short,double_upset_late,$(DBL_ARGS)))

$(foreach test,$(DBL_TESTS),$(eval test-top_$(test)_large: $(DBL_GOLDEN)/golden_wheel.txt))
test-top_double_upset_reset_large: $(DBL_LONG_DIR)/golden_wheel.txt

# Upsets of the registers between the verified commit and the pins during the short control law,
# against the fault-free wheel and AHB streams of the same build. Every path of the large build
# is also in the small one, whose registers are forced by name.
PATH_TESTS := path_router path_match path_log_ptr path_log_entry path_ostage path_ahb path_dtcm \
  path_regbus

$(foreach b,$(TOP_BUILDS),$(foreach t,$(PATH_TESTS),\
  $(eval $(call top_test,$(t),$(b),control_short,$(t),$(call HARDEP_ARGS,$(b))))\
  $(eval test-top_$(t)_$(b): $(HARDEP_GOLDEN_$(b))/golden_wheel.txt)))

# One copy of the word address of a released AHB store waiting behind a slow target, in the
# store bursts of sb_burst. A run of the same program that plants nothing writes the streams to
# compare with.
PATH_SB_META_DIR  := $(BUILD_DIR)/top/path_sb_meta
PATH_SB_META_HEX  := $(SW_DIR)/sb_burst/sb_burst.hex
PATH_SB_META_WAIT := +ahb_wait_min=4 +ahb_wait_max=12
PATH_SB_META_TMP  := $(PATH_SB_META_DIR)/golden.$(shell echo $$PPID)
$(PATH_SB_META_DIR)/golden_wheel.txt: $(PATH_SB_META_HEX) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*.f dv/tb/* dv/ref/*)
	$(call sim_run,dv/top/tb_large.f,tb_dcls_top,1,+prog=$< +test=path_sb_meta +hardep_dry $(PATH_SB_META_WAIT) +stream_out=$(PATH_SB_META_TMP)/wheel.txt +ahb_out=$(PATH_SB_META_TMP)/ahb.txt +max_cycles=400000,$(PATH_SB_META_TMP))
	@if [ "$(COV_STEP)" != plan ]; then \
	  mv $(PATH_SB_META_TMP)/ahb.txt $(PATH_SB_META_DIR)/golden_ahb.txt && mv $(PATH_SB_META_TMP)/wheel.txt $@; \
	fi
	@rm -rf $(PATH_SB_META_TMP)

$(eval $(call top_test,path_sb_meta,large,sb_burst,path_sb_meta,+stream_in=$(PATH_SB_META_DIR)/golden_wheel.txt +ahb_in=$(PATH_SB_META_DIR)/golden_ahb.txt +max_cycles=400000 $(PATH_SB_META_WAIT)))
test-top_path_sb_meta_large: $(PATH_SB_META_DIR)/golden_wheel.txt

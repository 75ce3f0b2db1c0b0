# Use case 3 through its longest path: the stuck adder bit met by the 128th instruction of an
# epoch, twelve released AHB stores at 200 wait states each holding the drain, two rollbacks
# before the core reset and two after it. The test reads the region's addresses from the image.
UC3_WORST_REGION := $(SW_DIR)/uc3_worst/region.txt

# Both builds may ask for the file at once, so each writes a copy of its own and moves it in
$(UC3_WORST_REGION): $(SW_DIR)/uc3_worst/uc3_worst.hex
	$(RV_PREFIX)nm $(SW_DIR)/uc3_worst/uc3_worst.elf | \
	  awk '$$3 == "worst_region" { lo = $$1 } $$3 == "worst_add" { add = $$1 } \
	       END { if (lo == "" || add == "") exit 1; print lo, add }' > $@.$$$$ && mv $@.$$$$ $@

# UC3_DRAIN_BOUND=N has the host program DRAIN_BOUND to N, to measure the path against it. The
# suite leaves it at its reset value.
UC3_DRAIN_BOUND ?=

$(foreach b,$(TOP_BUILDS),\
  $(eval $(call top_test,uc3_worst,$(b),uc3_worst,uc3_worst,+worst_region=$(UC3_WORST_REGION) +ahb_wait_min=200 +ahb_wait_max=200 +max_cycles=100000 $(if $(UC3_DRAIN_BOUND),+drain_bound=$(UC3_DRAIN_BOUND))))\
  $(eval test-top_uc3_worst_$(b): $(UC3_WORST_REGION)))

# The same path with an AHB load behind every execution of the stuck add (review row R10-2),
# after the twelve stores and alone on the bus. Both programs name the region as uc3_worst does.
define uc3_load_test
$(SW_DIR)/$(1)/region.txt: $(SW_DIR)/$(1)/$(1).hex
	$(RV_PREFIX)nm $(SW_DIR)/$(1)/$(1).elf | \
	  awk '$$$$3 == "worst_region" { lo = $$$$1 } $$$$3 == "worst_add" { add = $$$$1 } \
	       END { if (lo == "" || add == "") exit 1; print lo, add }' > $$@.$$$$$$$$ && mv $$@.$$$$$$$$ $$@

$(foreach b,$(TOP_BUILDS),\
  $(eval $(call top_test,$(1),$(b),$(1),$(1),+worst_region=$(SW_DIR)/$(1)/region.txt +ahb_wait_min=200 +ahb_wait_max=200 +max_cycles=100000 $(if $(UC3_DRAIN_BOUND),+drain_bound=$(UC3_DRAIN_BOUND))))\
  $(eval test-top_$(1)_$(b): $(SW_DIR)/$(1)/region.txt))
endef
$(foreach p,uc3_ahb_load uc3_ahb_load_alone,$(eval $(call uc3_load_test,$(p))))

# Released AHB stores dropped by a forced core reset: twelve stores at 200 wait states, the
# reset forced once the first is on the bus, and the ERR_STORE_DROP detail against the stores
# that the AHB record never shows
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,store_drop,$(b),store_drop,store_drop,+ahb_wait_min=200 +ahb_wait_max=200 +max_cycles=100000)))

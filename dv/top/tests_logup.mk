# Single and double flips of the fault log's codewords in the collector's holding registers and
# write stage and in the stored entries, with ERR_INJECT events from the host while the core idles
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,log_upset,$(b),idle,log_upset,+max_cycles=100000)))

# A rollback over a slow AHB device read: on the bus at 600 wait states with a timeout of 1,000,
# the same at 300 wait states, and queued behind eight released stores at 200 wait states each
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,slow_read,$(b),slow_read,slow_read,+slow_target=3 +slow_delay=100 +max_cycles=60000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,slow_read_late,$(b),slow_read,slow_read,+slow_target=7 +slow_delay=200 +max_cycles=60000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,slow_read_300,$(b),slow_read,slow_read,+slow_target=3 +slow_delay=100 +slow_wait=300 +max_cycles=60000)))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,slow_read_queued,$(b),slow_read_queued,slow_read_queued,+slow_target=3 +slow_delay=40 +slow_wait=200 +ahb_wait_min=200 +ahb_wait_max=200 +max_cycles=150000)))

# A device that answers only after 3,000 cycles, past the AHB timeout of 100 and the ladder's
# rollback time-out: every read times out, and the event comes 50 cycles into the second
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,slow_read_timeout,$(b),slow_read_timeout,slow_read_timeout,+slow_target=2 +slow_delay=50 +slow_timeout=100 +slow_wait=3000 +max_cycles=60000)))

# Reserved VIC sources, and request mismatches that a failed address check explains: address
# flips on device reads, on AHB memory loads behind long wait states and at random
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,vic_reserved,$(b),vic_reserved,vic_reserved,+max_cycles=100000)))

# The checker's flip on a device read exists only in the large build
$(eval $(call top_test,addr_fifo_checker,large,addr_fifo,addr_fifo,+addr_target=1 +addr_bit=12 +max_cycles=100000))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,addr_fifo_main,$(b),addr_fifo,addr_fifo,+addr_target=0 +addr_bit=12 +max_cycles=100000)))

# Loads answered after 120 wait states, longer than the lockstep's 64-cycle hold
ADDRCHK_SLOW := +ahb_wait_min=120 +ahb_wait_max=120
$(eval $(call top_test,addr_wait_checker,large,addr_wait,addr_wait,+addr_target=1 +addr_bit=8 $(ADDRCHK_SLOW) +max_cycles=100000))
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,addr_wait_main,$(b),addr_wait,addr_wait,+addr_target=0 +addr_bit=8 $(ADDRCHK_SLOW) +max_cycles=100000)))

# Random loads and stores, 20 to 79 wait states on every transfer, flips every 300 to 600 cycles
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,addr_random,$(b),addr_random,addr_random,+addr_seed=7 +ahb_wait_min=20 +ahb_wait_max=79 +max_cycles=150000)))

# Use case 3 with the safety interrupt on for every source: the program's handler kicks the
# watchdog and reads the fault log, and the ladder must still be climbed to safe mode
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,uc3_irq,$(b),uc3_irq,uc3_irq,+max_cycles=100000)))

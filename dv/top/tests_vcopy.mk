# A verified-copy upset that meets an epoch commit: a commit falls due before the walker's visit
# (held), or between the walker's report and the rollback (walk), or a hold over an interrupt
# entry (irq)
$(foreach t,vcopy_held vcopy_walk vcopy_irq,$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,$(t),$(b),corner_mix,$(t),+max_cycles=400000))))

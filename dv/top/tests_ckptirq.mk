# Checkpointing switched off by a commit that falls inside a rollback or in the ladder's cycle of
# the error, and the control tick after it (review row R10-1)
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,ckpt_off_rollback_irq,$(b),ckpt_off_irq,ckpt_off_irq,+max_cycles=120000)))

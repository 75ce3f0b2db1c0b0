# Corner cases of recovery on both builds, where the case exists in the build

CORNER_BOTH := rb_flip rb_meet rb_second vcopy_retry vcopy_commit ckpt_restore replay_read irq_reexec div dr11_ckpt dr11_vcopy sb_full tcm_race tcm_scrub_race
CORNER_LARGE := dr04_last dr11_csr

corner_program = $(if $(filter dr04_last,$(1)),epoch_edge,$(if $(filter sb_full,$(1)),sb_burst,$(if $(filter tcm_race,$(1)),tcm_race,$(if $(filter tcm_scrub_race,$(1)),tcm_scrub,corner_mix))))

# Device reads wait on the AHB long enough for a rollback to meet one in its data phase
corner_args = +max_cycles=400000 $(if $(filter replay_read irq_reexec,$(1)),+ahb_wait_min=12 +ahb_wait_max=24,$(if $(filter sb_full,$(1)),+ahb_wait_min=4 +ahb_wait_max=12,))

$(foreach t,$(CORNER_BOTH),$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,$(t),$(b),$(call corner_program,$(t)),$(t),$(call corner_args,$(t))))))
$(foreach t,$(CORNER_LARGE),$(eval $(call top_test,$(t),large,$(call corner_program,$(t)),$(t),$(call corner_args,$(t)))))

# Checkpoint upsets inside a rollback: the rewind repeated after the check cycle, and a second
# rollback after the restore cycle
$(foreach b,$(TOP_BUILDS),$(eval $(call top_test,ckpt_rewind,$(b),corner_mix,ckpt_rewind,+max_cycles=400000)))

# Late commit: a residue flag two to five instructions past an epoch end holds its commit, and a
# rollback follows the first commit after the retry. Only the large build has the checker lag.
$(eval $(call top_test,late_commit,large,late_commit,late_commit,+max_cycles=600000))

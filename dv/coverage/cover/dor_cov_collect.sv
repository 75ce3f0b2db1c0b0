// Cover points of the error sources, bound into the error collection
module dor_cov_collect
  import dor_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input err_event_t [NumErrSrc-1:0] err_i
);

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  SrcResidue_C: cover property (err_i[ERR_RESIDUE].valid);
  SrcRetryLimit_C: cover property (err_i[ERR_RETRY_LIMIT].valid);
  SrcLockstep_C: cover property (err_i[ERR_LOCKSTEP].valid);
  SrcVcopyParity_C: cover property (err_i[ERR_VCOPY_PARITY].valid);
  SrcCkptWalk_C: cover property (err_i[ERR_CKPT_WALK].valid);
  SrcCkptRestore_C: cover property (err_i[ERR_CKPT_RESTORE].valid);
  SrcItcmUeFetch_C: cover property (err_i[ERR_ITCM_UE_FETCH].valid);
  SrcDtcmUeLoad_C: cover property (err_i[ERR_DTCM_UE_LOAD].valid);
  SrcTcmCe_C: cover property (err_i[ERR_TCM_CE].valid);
  SrcScrubUe_C: cover property (err_i[ERR_SCRUB_UE].valid);
  SrcReplayDiv_C: cover property (err_i[ERR_REPLAY_DIV].valid);
  SrcLogParity_C: cover property (err_i[ERR_LOG_PARITY].valid);
  SrcSbUncommit_C: cover property (err_i[ERR_SB_UNCOMMIT].valid);
  SrcSbCommit_C: cover property (err_i[ERR_SB_COMMIT].valid);
  SrcWdog_C: cover property (err_i[ERR_WDOG].valid);
  SrcDeadline_C: cover property (err_i[ERR_DEADLINE].valid);
  SrcAhbStore_C: cover property (err_i[ERR_AHB_STORE].valid);
  SrcAhbTimeout_C: cover property (err_i[ERR_AHB_TIMEOUT].valid);
  SrcStoreDrop_C: cover property (err_i[ERR_STORE_DROP].valid);
  SrcActCheck_C: cover property (err_i[ERR_ACT_CHECK].valid);
  SrcRollbackFail_C: cover property (err_i[ERR_ROLLBACK_FAIL].valid);
  SrcInject_C: cover property (err_i[ERR_INJECT].valid);
  SrcTmrStuck_C: cover property (err_i[ERR_TMR_STUCK].valid);

endmodule

// Cover points of the escalation ladder, bound into it
module dor_cov_escalation
  import dor_pkg::*;
  import dor_safety_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input esc_state_e   state_q,
  input esc_state_e   state_d,
  input class_event_t class_event_i,
  input logic         fail_valid,
  input logic         drop_valid
);

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Ladder steps
  LadderRollback_C: cover property (state_q == ESC_RUN && state_d == ESC_ROLLBACK);
  LadderRollbackDone_C: cover property (state_q == ESC_ROLLBACK && state_d == ESC_RUN && !fail_valid);
  LadderRollbackFail_C: cover property (fail_valid);
  LadderDrain_C: cover property (state_q != ESC_DRAIN && state_d == ESC_DRAIN);
  LadderDrainDrop_C: cover property (drop_valid);
  LadderHold_C: cover property (state_q == ESC_DRAIN && state_d == ESC_HOLD);
  LadderRelease_C: cover property (state_q == ESC_HOLD && state_d == ESC_RUN);
  LadderSafe_C: cover property (state_q != ESC_SAFE && state_d == ESC_SAFE);
  LadderSafeRelease_C: cover property (state_q == ESC_SAFE && state_d == ESC_RUN);

  // A new error while the restore of a rollback is under way
  UpsetInRollback_C: cover property (state_q == ESC_ROLLBACK && class_event_i.valid);

endmodule

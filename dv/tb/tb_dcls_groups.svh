// Scenario groups of tb_dcls_top kept in files of their own. Each group's tasks act only on
// the test names it owns; the run task sets handled for those.

`include "tb_scn_escapes.svh"
`include "tb_scn_recovery.svh"
`include "tb_scn_sensors.svh"
`include "tb_scn_loop.svh"
`include "tb_scn_hygiene.svh"
`include "tb_scn_retrycount.svh"
`include "tb_scn_latecommit.svh"
`include "tb_scn_replay.svh"
`include "tb_scn_vcopy.svh"
`include "tb_scn_wheeltx.svh"
`include "tb_scn_sleep.svh"
`include "tb_scn_hardep.svh"
`include "tb_scn_hardrec.svh"
`include "tb_scn_dbl.svh"
`include "tb_scn_tagguard.svh"
`include "tb_scn_halt.svh"
`include "tb_scn_latecopy.svh"
`include "tb_scn_settings.svh"
`include "tb_scn_budget.svh"
`include "tb_scn_path.svh"
`include "tb_scn_ahbrecord.svh"
`include "tb_scn_ahbload.svh"
`include "tb_scn_uc3worst.svh"
`include "tb_scn_uc3irq.svh"
`include "tb_scn_storedrop.svh"
`include "tb_scn_safeupset.svh"
`include "tb_scn_sensup.svh"
`include "tb_scn_uartup.svh"
`include "tb_scn_actup.svh"
`include "tb_scn_busup.svh"
`include "tb_scn_evup.svh"
`include "tb_scn_tmr.svh"
`include "tb_scn_ckptirq.svh"
`include "tb_scn_logup.svh"
`include "tb_scn_pinup.svh"
`include "tb_scn_addrchk.svh"
`include "tb_scn_slowread.svh"
`include "tb_scn_mtq.svh"

  task automatic configure_groups();
    escapes_configure();
    recovery_configure();
    sensors_configure();
    loop_configure();
    hygiene_configure();
    retrycount_configure();
    latecommit_configure();
    replay_configure();
    vcopy_configure();
    wheeltx_configure();
    hardep_configure();
    hardrec_configure();
    dbl_configure();
    tagguard_configure();
    halt_configure();
    latecopy_configure();
    settings_configure();
    budget_configure();
    path_configure();
    ahbload_configure();
    uc3worst_configure();
    uc3irq_configure();
    storedrop_configure();
    safeupset_configure();
    sensup_configure();
    uartup_configure();
    actup_configure();
    busup_configure();
    evup_configure();
    tmr_configure();
    ckptirq_configure();
    logup_configure();
    pinup_configure();
    addrchk_configure();
    slowread_configure();
    mtq_configure();
  endtask

  task automatic run_groups(output bit handled);
    handled = 1'b0;
    if (!handled) escapes_run(handled);
    if (!handled) recovery_run(handled);
    if (!handled) sensors_run(handled);
    if (!handled) loop_run(handled);
    if (!handled) hygiene_run(handled);
    if (!handled) retrycount_run(handled);
    if (!handled) latecommit_run(handled);
    if (!handled) replay_run(handled);
    if (!handled) vcopy_run(handled);
    if (!handled) wheeltx_run(handled);
    if (!handled) sleep_run(handled);
    if (!handled) hardep_run(handled);
    if (!handled) hardrec_run(handled);
    if (!handled) dbl_run(handled);
    if (!handled) tagguard_run(handled);
    if (!handled) halt_run(handled);
    if (!handled) latecopy_run(handled);
    if (!handled) settings_run(handled);
    if (!handled) budget_run(handled);
    if (!handled) path_run(handled);
    if (!handled) ahbload_run(handled);
    if (!handled) uc3worst_run(handled);
    if (!handled) uc3irq_run(handled);
    if (!handled) storedrop_run(handled);
    if (!handled) safeupset_run(handled);
    if (!handled) sensup_run(handled);
    if (!handled) uartup_run(handled);
    if (!handled) actup_run(handled);
    if (!handled) busup_run(handled);
    if (!handled) evup_run(handled);
    if (!handled) tmr_run(handled);
    if (!handled) ckptirq_run(handled);
    if (!handled) logup_run(handled);
    if (!handled) pinup_run(handled);
    if (!handled) addrchk_run(handled);
    if (!handled) slowread_run(handled);
    if (!handled) mtq_run(handled);
  endtask

  task automatic finish_groups();
    escapes_finish();
    recovery_finish();
    sensors_finish();
    loop_finish();
    hygiene_finish();
    retrycount_finish();
    latecommit_finish();
    replay_finish();
    vcopy_finish();
    wheeltx_finish();
    sleep_finish();
    hardep_finish();
    hardrec_finish();
    dbl_finish();
    tagguard_finish();
    halt_finish();
    latecopy_finish();
    settings_finish();
    budget_finish();
    path_finish();
    ahbload_finish();
    uc3worst_finish();
    uc3irq_finish();
    storedrop_finish();
    safeupset_finish();
    sensup_finish();
    uartup_finish();
    actup_finish();
    busup_finish();
    evup_finish();
    tmr_finish();
    ckptirq_finish();
    logup_finish();
    pinup_finish();
    addrchk_finish();
    slowread_finish();
    mtq_finish();
  endtask

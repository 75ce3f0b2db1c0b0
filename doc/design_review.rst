Design review
=============

The architecture was reviewed before design work began by reviewers who had no part in it and
worked from the requirements and the plan alone. Each finding below is a concrete failing case
worked through the plan. The fix is now part of the architecture, and the last column names the
test or run that covers it. A second review of the plan (entries SR-1 to SR-6) followed once the
unit interfaces were fixed. Entries RC-1 and RC-2 were found after the recovery RTL was
built, by the use-case-1 campaign and by comparison with the protocol model. Entries ES-1 to
ES-6 are escapes of the use-case-2 fault campaign on the built design, each replayed by a
directed test. LC-1 was found by reading the checkpoint and epoch controller RTL, and then seen
as the checkpoint assertion ``CommitAligned`` in use-case-2 runs. VC-1 and VC-2 were found by
directed top-level tests of the verified copy, and the second case of VC-2 by the review of a
first fix that held the commit only while the copy failed its parity. VC-3 was found by the
protocol model once it held commits over a bad copy, and VC-4 while its fix was reviewed. ES-7 is
the two-upset case of the use-case-2 campaign that led to the rollback budget. WT-1 to WT-3 are upsets of the
wheel transmitter found by the campaign over the flops outside the cores, and EH-1 to EH-6 are
upsets of the epoch unit's control flops found by the same campaign. EH-7 to EH-10 are upsets
of the registers between the verified commit and the pins, found by reading the RTL of the data
router, the replay log, the AHB manager and the TCMs, and shown by directed tests on the design
before their fix. RH-1 to RH-8 are
upsets of the control registers of the recovery unit, the lockstep comparator and the VIC. RH-1
to RH-3 and the false events of RH-5 come from the same campaign (*Fault report*, section "Flops
outside the cores"), and the other cases were found by reading the RTL of those units afterwards.
FL-1 is an upset of the fault log's write index from the same campaign. TG-1
is an upset of the main core's tag register from the same campaign, and the uses of core tags
it led to were found by reading the epoch unit's RTL. TG-2 is the same kind of upset in the small
build, found by the use-case-6 campaign and replayed alone. WR-1 to WR-3 were found by reasoning
about the RTL and then shown by directed tests. WT-4 and WT-5 are upsets of the actuator's
settings and applied commands, found by reading its RTL after WT-1 to WT-3. WT-6 is the escape
of that campaign's seeds 67 and 71 on fc25151, and WT-7 was found afterwards by a directed
upset of each of the wheel transmitter's register groups. RB-1 to RB-12 come
from one review of the plan for the rollback budget, the interrupt entry hold, the second rise,
the store wait behind a slow target, the resend of cut wheel frames, the protection of registers
that software writes and the parity of error details. RB-3 and RB-4 are answered by the store
design that was built in place of the reviewed one (WR-3). SN-1 to SN-5 are upsets of the timer
and the sensor unit. SN-1, SN-2 and SN-5 are escapes of the campaign over the flops outside the
cores, SN-3 was listed by that campaign as a single register, and SN-4 was found by reading the
sensor unit's RTL afterwards. BU-1 to BU-5 are the last single flops of the reset generator, the
interrupt synchronizers, the APB subordinate, the register fabric and the error injector, found in
the listing of the flops outside the cores that are neither triplicated nor covered by check bits.
Each was shown by a directed test on the design before its fix. R9-1, R9-2 and R9-5 come from one
review of the plan for these and the other last single flops. EV-1 to EV-4 are upsets of the error
event registers and status flags of the epoch unit, the TCMs and the recovery unit. EV-1 is an
escape of the campaign over the flops outside the cores, and the others were found by reading the
RTL of the same units afterwards. R9-4 comes from a review of the plan for the last single flops
outside the cores. R9A-4 is the AHB manager's withdrawn address phase at a core reset, found by
reading the manager against AHB-Lite, and R9A-1 to R9A-3 come from the review of the plan for its
fix. R9U-1 to R9U-6 come from the review of a plan to let a core reset go without waiting for
the drain, which was withdrawn after its draft missed use case 3, and have the status withdrawn. R10-1 to
R10-8 come from the review of the plan for the interrupt mask during recovery, the coded fault log
and the reports of triplicated copies. R10-9 and R10-10 were found by the directed test written
for R10-1, on the design before their fix. R10-11 to R10-15 come from the review of the rule
that fixes R10-2, before its RTL was written. R10-16 stood in the README's known issues as
unprotected state and was shown by directed tests on the design before its fix. R11-1 to R11-3
come from the review of the plan that bounds a rollback's wait by a device read's own answer or
timeout, before its RTL was written. R11-4 is the rollback that a request mismatch explained by
an address check cost behind a gated device read or a slow AHB read, and R11-5 and R11-6 come
from the review of the plan for its fix.

The status column says whether the covering test exists and passes on the current design
(``passes``), exists and fails (``fails``, listed in the known issues of the README), or is not
written yet (``planned``).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 16 6

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-01
     - A device store is followed by a device load in the same open epoch. The load waits for
       the store, the store waits for the epoch to commit, and nothing closes the epoch, so the
       watchdog resets the core and the same code hangs again until safe mode.
     - Critical
     - Any instruction that has to wait for an epoch commit (a device load behind a buffered
       device store, fence, fence.i) closes the open epoch at the last retired instruction.
     - Epoch unit tests ``epoch_dr01_on`` and ``epoch_dr01_off``, the bounded DR-01 progress proof (``make formal``), top-level ``top_poll_*`` and ``top_poll_ckpt_off_*``.
     - passes
   * - DR-02
     - With checkpointing disabled, an interrupt entry writes mepc and mstatus, and a residue
       flip in the handler causes a retry that reloads CSRs from a stale epoch checkpoint. Both
       cores then return to a stale mepc. Switching checkpointing back on mid-run had the same
       hazard for rollback.
     - Critical
     - The verified copy holds the CSRs, written at each verified serializing instruction, and
       retry reloads from it. The enable bit takes effect at an epoch commit, the first commit
       after enabling writes the whole checkpoint, and until then a rollback-class error
       escalates to a core reset.
     - Top-level ``top_irq_retry_ckpt_off_*`` and ``top_ckpt_switch_large``.
     - passes
   * - DR-03
     - A telemetry device holds HREADY low during a released store. The store buffer fills, a
       watchdog expiry requests a core reset, and the reset waits forever for the drain, so safe
       mode is never reached and the wheels keep their last command.
     - Critical
     - The AHB manager reports a data-phase timeout as an error. A core reset waits a bounded
       time for the drain, then drops and logs what remains. A reset-class error while a reset
       is pending goes to safe mode, which needs no drain.
     - AHB manager test ``ahb_timeout``, ``safety_ladder_drain``, top-level ``top_hready_*`` (fault log and safe-mode entry time checked).
     - passes
   * - DR-04
     - An upset in the checker core's multiplier. The main core retires the instruction
       unflagged, the checker retires it flagged, and the comparator treats the difference as a
       mismatch and rolls back. The thrown-away retire also counted towards the epoch, which
       then never committed.
     - Critical
     - Retire bundles carry tags. A flagged bundle from either core starts a retry and is never
       a mismatch, and compares stop from the flagged tag until both cores restart. The retry
       rewinds the epoch controller, store buffer and log to the flagged tag.
     - Lockstep unit test ``lockstep`` (flagged bundles from either core), top-level ``top_checker_flips_large`` (flips in checker results, no rollback) and ``top_dr04_last_large`` (checker flip on the 128th instruction of an epoch).
     - passes
   * - DR-05
     - The VIC cleared an edge interrupt's pending bit when the core entered the handler, before
       the entry was verified. A retry or rollback of the entry lost the control tick.
     - Serious
     - The pending bit is cleared by the verified retire bundle of the interrupt entry.
     - VIC test ``vic_ack``, top-level ``top_irq_upset_*``.
     - passes
   * - DR-06
     - Fault-free ``srai`` of a negative value and signed division (-7 / 2) failed the residue
       relations as first written, so correct code was flagged and escalated to safe mode.
     - Critical
     - Arithmetic right shifts add the residue of the sign fill. The divider checks magnitudes
       before the sign fix-up and checks the fix-up separately. The formal proof also shows that
       fault-free operation is never flagged.
     - Residue proofs at 8 bits in both directions (``make formal``), ``arith_*`` random signed operand tests.
     - passes
   * - DR-07
     - A correctable DTCM word is read by the scrubber or a load, a released store to the same
       word drains, and then the correction rewrite puts the old corrected value back over it.
       The store is lost without a trace.
     - Critical
     - Rewrites and read-modify-writes hold the word from read to write, and a correction
       rewrite is dropped if another write to the word was granted in between. That write
       replaced the whole word, and the error is still counted as ``ERR_TCM_CE``.
     - TCM tests ``tcm_race`` and ``tcm_ce_race`` (the count when a whole-word drain is granted
       in the cycle after the read), the DR-07 assertions in ``dor_tcm``, the bounded check in
       ``formal/tcm`` (depth 18), and top-level ``top_tcm_race_<build>`` (whole-word and
       byte drains granted between a demand read's correction and its rewrite) and
       ``top_tcm_scrub_race_<build>`` (drains offered between a scrub read and its rewrite).
     - passes
   * - DR-08
     - A store patches the ITCM, then fence.i and a jump to the patched code. fence.i waited
       only for verification, so the old instruction was fetched while the store was still
       queued behind slow AHB stores.
     - Serious
     - fence and fence.i wait until every older store has drained, and close the epoch as in
       DR-01.
     - Top-level ``top_itcm_patch_*``.
     - passes
   * - DR-09
     - A wheel frame at 1 Mbaud is seven characters, about 4,500 cycles, so no frame-based safe
       pattern could reach a wheel within the 2,000-cycle deadline.
     - Critical
     - Each wheel has an inhibit output asserted in the cycle safe mode is entered. The frame
       in flight is aborted at once and zero-torque frames follow. Gate outputs go low.
     - Actuator test ``act_safe``, top-level ``top_safe_frame_*`` and ``top_uc3_*``.
     - passes
   * - DR-10
     - The residue checks missed a quotient flip when the divisor is a multiple of 3, a flipped
       multiplier operand when the other operand is a multiple of 3, and a flipped shift amount.
       About 4 % of use-case-1 flips would have escaped.
     - Critical
     - Every register operand's residue is checked on every read. The divider sums its
       quotient's residue from the radix-4 digits and compares it with the final quotient.
     - Residue proofs at 8 bits with register, result and quotient flips (``make formal``), ``arith_div`` with divisors that are multiples of 3, use-case-1 runs ``top_uc1_*`` and ``make campaign-uc1`` on a control law that divides by 3.
     - passes (campaign: 99.80 % large, 100 % small)
   * - DR-11
     - A flip in mstatus.MIE or mtvec of the core that feeds the checkpoint was copied into the
       checkpoint at the next commit. A later rollback loaded it into both cores, which then
       agreed on the wrong state.
     - Serious
     - At every checkpoint capture the CSR states of both cores are compared, and a difference
       is a lockstep mismatch.
     - Lockstep unit test ``lockstep`` (CSR difference at a commit), top-level ``top_dr11_csr_large`` (mstatus.MIE and mtvec of either core flipped mid-epoch), ``top_dr11_ckpt_<build>`` (every CSR word of the epoch checkpoint) and ``top_dr11_vcopy_<build>`` (CSR words of the verified copy).
     - passes
   * - SR-1
     - A flipped mtvec in the main core reaches the epoch checkpoint, because the registered CSR
       compare reports the mismatch one cycle after the capture it should have prevented. The
       rollback then loads the flipped value into both cores.
     - Serious
     - The commit, the checkpoint capture and the store release wait for the CSR compare of
       that instant. A mismatch leaves the previous checkpoint intact.
     - Lockstep unit test ``lockstep`` (a CSR difference keeps ``csr_ok`` low, so no commit follows), epoch-control proof (a commit needs ``csr_ok``).
     - passes
   * - SR-2
     - A bit of a released wheel command flips in the actuator unit's registers after the limit
       check. The CRC is computed over the flipped value, so the wheel accepts a wrong torque.
     - Critical
     - Commands and duties carry check bits from the register write through limiting to the
       serializer and the PWM. A check failure aborts the frame or turns the torquer's gates
       off, and is reported.
     - Actuator tests ``act_check`` and ``act_small_check``.
     - passes
   * - SR-3
     - A rollback while a device read waits on AHB wait states. The read's value returns to a
       flushed pipeline, the re-executed load finds no log entry and reads the device again, so
       one FIFO word is lost.
     - Serious
     - Recovery waits until no load is outstanding, and the replay log records a device read
       when its response arrives, so the re-executed load takes the logged value.
     - Epoch unit tests ``epoch_case3_rollback`` and ``epoch_case3_retry``.
     - passes
   * - SR-4
     - The address of a released store-buffer entry flips. A load of that address misses the
       entry and both cores agree on the stale word. A rollback cannot help, because the
       checkpoint is already later than the store.
     - Serious
     - Parity of every valid entry was checked on each load lookup and at drain. The entry meta
       is now triplicated (EH-5), so a single upset of the address is outvoted before any lookup
       reads it.
     - Epoch unit tests ``epoch_sb_meta_copy`` and ``epoch_sb_meta_released``.
     - passes
   * - SR-5
     - A flipped base register in the checker core makes its load request differ. The request
       mismatch is registered before the residue flag arrives with the retire bundle, so the
       lockstep rolls back where a retry would do, far more often than use case 1 allows.
     - Serious
     - A request mismatch is held, with device reads and commits blocked, until the retire
       bundle of the instruction that made the request arrives. A flagged bundle means retry.
       Otherwise the mismatch is raised.
     - Lockstep unit test ``lockstep`` (request mismatch followed by a flagged and by an unflagged retire).
     - passes
   * - SR-6
     - In the small build, an upset in the address adder turns a status read into a read of a
       device FIFO before the residue check of the load has run. The FIFO pops and the later
       retry diverges from the log.
     - Serious
     - A device read is issued only when its address and operand residue checks have passed
       and every older instruction is verified.
     - Epoch unit random tests, which present requests with a failed address check, and the assertion ``DeviceReadGated_A``.
     - passes
   * - RC-1
     - A register-file flip in the base register of a store moves its address out of every
       region (use case 1, large build, seed 183). The operand check flags the store, which
       also faults, and its trap waited in WB until every older instruction was verified. The
       flag reached the comparator a cycle after the other core's unflagged retire of the same
       instruction, so the lockstep saw a mismatch and rolled back.
     - Serious
     - A flagged instruction takes its trap as soon as it reaches WB, without waiting for
       verification. The retry undoes the trap.
     - Top-level ``top_flag_fault_large``, ``top_flag_fault_small`` and ``top_flag_fault_checker_large``, the use-case-1 campaign.
     - passes
   * - RC-2
     - An instruction flagged three times reaches the retry limit and the safety manager rolls
       back. Its flag count survived the rollback, so its first flag after the rollback was a
       hard fault at once, and with no commit since the rollback the ladder reset the core.
     - Serious
     - The restore of a rollback clears the retry count, as the cycle-level protocol model
       does.
     - Recovery unit test ``recovery``, top-level ``top_retry_count_large`` and ``top_retry_count_small``.
     - passes
   * - ES-1
     - The main core's fetch address is upset (campaign seed 49). The checker receives the
       words of the wrong address through the delay line, so both cores retire the same wrong
       instructions. The fetch mismatch was held 64 cycles without a tag, and the wrong
       instructions were verified and committed meanwhile. No wheel frame went wrong before
       the run stopped, but the committed state differed from the reference model.
     - Critical
     - A held fetch mismatch takes the older next issue tag of the two cores, and an unflagged
       retire at or after it is a mismatch, as for a held data request.
     - Top-level ``top_fetch_hold_addr_large``.
     - passes
   * - ES-2
     - A pending-fetch flag of the main core is upset (campaign seed 95), so the main core
       takes a word into its buffer that it never fetched. As in ES-1 both cores retire the
       same wrong instructions, including a trap, and they were verified and committed.
     - Critical
     - As ES-1.
     - Top-level ``top_fetch_hold_pend_large``.
     - passes
   * - ES-3
     - Campaign seed 36. An upset of the main core's ``flag_seen_q`` while it sleeps after the
       control step makes it refuse device loads. Nothing shows until the next tick, about
       5,400 cycles later, when the first device read mismatches and a rollback follows. The
       next campaign upset (the checker's ``halted_q``) comes before the first commit after
       that rollback, so the ladder resets the core complex. The reboot loses the control step
       in progress and restarts the control loop. The wheels then receive the frames of later
       control steps with their correct values, so the wrong command is a frame of another
       control step, not a corrupted frame. The upset named in the campaign report
       (``after_serial_q``) is not needed.
     - Critical
     - Each core exports a signature of its control state, which the lockstep compares every
       cycle and holds like a fetch mismatch for as long as it differs, so an upset in the idle
       wait is found within 66 cycles and rolled back in its own control step. Reviewed before
       it was built.
     - Top-level ``top_idle_upset_halt_large``, and ``top_idle_serial_upset_large``,
       ``top_idle_signature_upset_large`` (upsets that heal at once cost no rollback) and
       ``top_idle_count_upset_large`` (an upset of the fetch count is caught).
     - passes
   * - ES-4
     - Campaign seed 72. As ES-3, with the same idle upset and a second upset of the checker's
       fetch address. The upset named in the campaign report (the checker's fetch
       ``head_q``) is not needed. The wheels receive frames of later control steps.
     - Critical
     - As ES-3.
     - Top-level ``top_idle_upset_fetch_large``.
     - passes
   * - ES-5
     - Campaign seed 145. As ES-3, with an idle upset of the checker's response count (the
       next load takes a stale response) and a second upset of the main core's tag counter.
       The upset named in the campaign report (the main core's ``halted_q``) is not needed.
       The wheels receive frames of later control steps.
     - Critical
     - As ES-3.
     - Top-level ``top_idle_upset_tag_large``.
     - passes
   * - ES-6
     - Campaign seed 250. The checker's ``pmpaddr[7]`` is upset one cycle after the verified
       interrupt entry of control step 2, so ``csr_ok`` falls before the entry's epoch commits,
       and ``ERR_LOCKSTEP`` leads to a rollback to the epoch before the entry. The VIC had
       cleared the sensor-set source at the entry's verification, so the restored wait loop
       sleeps until the next tick. The entry is neither taken twice nor skipped half-way, and
       the timer and the replay log play no part. The program then runs every later step on the
       next tick's samples, so each wheel command comes one step late.
     - Critical
     - An interrupt entry is final only at the release that covers it. The VIC keeps the
       sources acknowledged since the last release, and a rollback makes them pending again.
       Reviewed before it was built, together with VC-3.
     - Top-level ``top_replay_pmpaddr_large``, VIC unit test ``vic_rollback``.
     - passes
   * - LC-1
     - An epoch closes at tag L, and the main core flags L + 2 before the checker has verified
       L. ``csr_ok`` is low from the flag until the restart, so the commit of L is held while
       L + 1 is still verified. After the restart the commit named L but the checkpoint took the
       verified copy as of L + 1, with stores and log entries released only up to L. A rollback
       to it squashed the store of L + 1, whose effect the restored registers already held, and
       replayed the log one entry early.
     - Critical
     - A commit that the verified stream has overtaken is taken at the newest verified tag. It
       releases the stores up to that tag, frees the verified log entries, and cuts the epochs
       behind it at that tag.
     - Top-level ``top_late_commit_large``, epoch unit tests ``epoch_late_commit``,
       ``epoch_mix``, ``epoch_stress`` and ``epoch_replay_verified``, the epoch controller
       properties of the bounded epoch proof.
     - passes
   * - HG-1
     - Campaign replay. An upset of a residue bit of the checker's x25, which holds a device
       address, is found at the next load from it. The checker's request carries ``addr_ok``
       low and is never matched, so the main core's device read waits in the data router for
       a match. The checker waits for the main core's response, which its inputs repeat two
       cycles later, so neither core retires the flagged load and no error is raised. Both
       cores stop.
     - Critical
     - ``addr_ok`` is compared like the other request fields. A difference is held as a
       request mismatch, and since R11-4 it becomes a flag of the load's tag once every older
       instruction is verified, so the pair retries.
     - Top-level ``top_addr_fifo_checker_large``, ``top_replay_x25_bit0_large``, ``top_replay_x25_bit1_large`` and
       ``top_uc6_reg_hang_large`` (checker x24 upset in the closed loop).
     - passes
   * - VC-1
     - An upset of the verified copy lands just after the walker has passed the entry, and an
       epoch commit falls due before the walker comes round again (one round is 50 cycles,
       commits come every 100 to 200). The commit copies the bad entry into the epoch
       checkpoint, the rollback that the walker's report then starts fails its restore check,
       and the core complex is reset, which loses a control step.
     - Serious
     - The whole verified copy is checked every cycle, and a commit that falls due while it
       fails is held. The refusal is final until the rollback reloads the copy, and
       ``ERR_VCOPY_PARITY`` is raised in the next cycle, so the ladder rolls back at once. The
       report follows the hold flag, so an upset of the flag itself is rolled back too instead
       of holding every commit until the watchdog.
     - Top-level ``top_vcopy_commit_<build>`` and ``top_vcopy_held_<build>`` (with a rollback to
       the first commit after the recovery, and an upset of the hold flag), recovery unit test
       ``recovery``, epoch unit tests
       ``epoch_mix`` and ``epoch_stress``, ``CtrlCommitVerified_P`` of the bounded epoch proof.
     - passes
   * - VC-2
     - The walker reports a verified-copy upset, and an epoch falls due in the few cycles before
       the rollback's rewind (two in the small build, where the verified stream trails the
       retire by one cycle). The commit took the bad copy, and the rollback ended in a core
       reset (``top_dr11_vcopy_small``). A hold that ended as soon as the program wrote the bad
       register again would instead commit a copy younger than its epoch. A rollback to it then
       squashes a verified store that the restored registers already reflect, so a wheel command
       is lost.
     - Critical
     - As VC-1. The walker's report and a failed retry check also set the flag, so a commit is
       never taken between a report and the reload. One upset gives exactly one
       ``ERR_VCOPY_PARITY``, so a rollback under way never sees a second rollback-class event.
     - Top-level ``top_vcopy_walk_<build>`` (in the large build the program writes the
       register again during the hold) and ``top_dr11_vcopy_<build>``, recovery unit test
       ``recovery``.
     - passes
   * - VC-3
     - An interrupt entry is serializing, so its epoch ends at the entry and normally commits two
       cycles after the checker verifies it. The VIC clears an edge source's pending bit when
       the entry is verified. If the commit of that epoch is held by a bad verified copy (or
       the hold flag is upset), the rollback undoes an entry that the VIC has already
       acknowledged, and the interrupt is never taken again. If the handler has read a device
       meanwhile, the logged read is left in the replay log, and the first device load after
       the rollback takes it. A rollback-class event in the two cycles between verification and
       commit does the same.
     - Serious
     - As ES-6 for the lost interrupt. The VIC still clears the source at the verified entry,
       keeps it as unconfirmed until the next release of the epoch unit, and pends it again at
       a rollback. The epoch unit keeps a triplicated flag from a verified interrupt entry to
       the next release (or the rollback that undoes the entry), and while it is set the data
       router lets no device load past its gate. A handler's first read therefore waits about
       two cycles and is never logged in a stretch that a rollback can undo, and the interface
       no longer restricts handlers.
     - Top-level ``top_vcopy_irq_<build>`` (hold flag upset as the main core retires the entry,
       handler without a device read), VIC unit test ``vic_rollback``, epoch unit test
       ``epoch_irq_hold``, the protocol model ``dcls_msg`` with the handler's device read
       (``make model``).
     - passes
   * - VC-4
     - The VIC pends an undone entry again at the rollback (VC-3). A second rise of the same edge
       source between the entry's verification and that rollback merges with the re-pended
       entry, so the handler runs once for two rises. For the sensor-set source the program
       then works on one sample set for two steps.
     - Serious
     - Each edge source has an again bit. A rise while an entry of the source is outstanding
       (from its acknowledge to the release that confirms it, and from a rollback that undoes it
       to its next acknowledge) sets it, and it moves into pending at the release that confirms
       the entry. The second entry thus waits until the first can no longer be undone. The
       VIC's enable, type and priority registers are triplicated as well.
     - VIC unit tests ``vic_second_edge`` and ``vic_config_upset``.
     - passes
   * - ES-7
     - Campaign seeds 148 and 263. A checker x26 upset stays latent until the next control step
       reads x26 and is rolled back there (rewind at cycle 40,227). A main-core ``minstret``
       upset 44 cycles later is found before the first commit after that rollback. The ladder
       allowed one rollback per commit, so it raised ``ERR_ROLLBACK_FAIL`` and reset the core
       complex, and the reboot lost the control step under way (wheel 0 missed 6,200).
     - Critical
     - The ladder allows two rollbacks to one checkpoint. A rollback-class error during a
       rollback is kept pending and starts the next rollback when the current one is done, and
       the third rollback-class error before a commit raises ``ERR_ROLLBACK_FAIL``. The count
       and the pending flag are triplicated.
     - Top-level ``top_replay_minstret_rollback_large`` and ``top_double_upset_reset_large``
       (two rollbacks, streams equal to the fault-free run), ``top_double_upset_late_large``,
       safety unit tests ``safety_ladder_rollback`` and ``safety_ladder_budget``, both protocol
       models.
     - passes
   * - RB-1
     - The entry flag of VC-3 is cleared by the commit of the epoch that ends at the entry.
       With checkpointing off there are no epochs, and when checkpointing is switched on at the
       entry no epoch ends there, so the handler's first read would wait for good and the
       watchdog (if enabled) would reset the core, again and again.
     - Serious
     - The flag is set only while the epoch checkpoint is valid, and every release of the epoch
       unit clears it, as do a rollback and reset. Without a valid checkpoint a rollback-class
       error is a core reset, so no rollback can undo the entry. With one, the entry was counted
       into an epoch, and as a serializing retire it closes that epoch at once, so a commit or a
       rollback always follows and the held read needs no epoch close of its own.
     - Epoch unit test ``epoch_irq_hold`` (checkpointing switched off and on during the run).
     - passes
   * - RB-2
     - A second rise in the cycle of the entry's acknowledge set the pending bit (a set wins),
       so a rollback one cycle later merged the two. A rise in the cycle of the confirming
       release would have set the again bit after the release had moved it, where it waits for
       an entry that never comes. A ``PEND_SET`` after the acknowledge merges with the
       re-pended entry in the same way.
     - Serious
     - A rise in the acknowledge cycle (also one that a rollback refuses) sets the again bit,
       a rise in the cycle of the confirming release pends the source directly, and a rollback
       that re-pends a source already pending sets the again bit. A ``PEND_SET`` bit of an edge
       source is a request like a rise, so one after the acknowledge waits in the again bit for
       the release that confirms the first entry.
     - VIC unit tests ``vic_second_edge`` (rises in the acknowledge, rollback and release cycles,
       between the rollback and the re-taken entry, over two rollbacks, ``PEND_SET``) and
       ``vic_pend_set_again``, the protocol model ``dcls_msg`` with a second rise of its
       interrupt source.
     - passes
   * - RB-5
     - The pending rollback was not defined where events meet. A rollback-class error in the
       cycle of ``rollback_done_i`` could be lost, a pending flag left by a failed rollback
       could survive the core reset and add a rollback later, and an error in the cycle of the
       commit that restores the budget had no stated outcome.
     - Serious
     - An error in the cycle of ``rollback_done_i`` counts as one during the rollback and starts
       the next rollback at once. The flag lives only in the rollback state: the completion
       consumes it, and ``ERR_CKPT_RESTORE`` or any reset-class error, the 2,048-cycle bound
       and safe mode drop it. Count and flag are cleared when the core complex is released. A
       commit in the cycle the ladder takes a rollback-class error does not count, so the
       decision rests on registered state only. Either order is bounded, and this one is the
       cautious choice. The transaction-level model, which sees each error one cycle before the
       ladder does, predicts the same outcome.
     - Safety unit tests ``safety_ladder_budget`` and ``safety_ladder_rollback``, both protocol
       models, the transaction-level model.
     - passes
   * - RB-8
     - Use case 3 gains a rollback before the core reset, and with a valid checkpoint after the
       reboot two more rollbacks before safe mode. When the stuck unit is met late in a long
       epoch and released AHB stores hold the drain, the worst case comes to about 2,500 cycles
       from the first flag to the safe pattern, over the 2,000 required.
     - Minor
     - The terms of the bound and the measured figures are given in *Safety manager*, section
       "Escalation ladder". A core reset that does not wait for the drain was drafted and
       withdrawn (R9U-1): the rebooted program's stores queue behind the old AHB stores, and the
       path stays at 2,371 to 2,396 cycles. ``DRAIN_BOUND`` now resets to 256 cycles in place of
       1,024. More committed stores can be dropped and counted in ``ERR_STORE_DROP``, and
       software that prefers to keep them can raise the bound, up to 537 cycles within the
       2,000-cycle bound on this path.
     - Top-level ``top_uc3_large`` and ``top_uc3_small``, and for the longest path
       ``top_uc3_worst_large`` and ``top_uc3_worst_small``.
     - ``top_uc3_large`` and ``top_uc3_small`` pass. ``top_uc3_worst_large`` and
       ``top_uc3_worst_small`` failed at 2,481 and 2,487 cycles with ``DRAIN_BOUND`` at 1,024
       and pass at 1,713 and 1,719 with its reset value of 256.
   * - RB-9
     - The again bit had no defined end outside the entry's life: after ``PEND_CLR``, a disable,
       a change of type or a core reset that loses the entry it would give a stale interrupt at
       the next confirmed entry of the source.
     - Minor
     - ``PEND_CLR`` and a change to level clear the again bit. A disabled source keeps it, as it
       keeps its pending bit. A core reset keeps the unconfirmed set, so the first release after
       the reboot moves the again bit into pending.
     - VIC unit test ``vic_second_edge``.
     - passes
   * - WT-1
     - One bit of a wheel transmitter's shift register is upset during a frame. A data bit
       gives the wheel a frame with a bad CRC, and a start or stop bit a framing error, so the
       wheel drops the frame and its command is lost with no error in the block. The campaign
       compared the wheel's commands by position and read the next frame (-2,805) as a wrong
       command in place of the lost one (170). No upset gave a frame with a good CRC and a
       wrong command.
     - Serious
     - The shift register carries a parity bit that is tested every cycle. A failure cuts the
       frame, holds the line idle for 32 bit times and raises ``ERR_ACT_CHECK``. The
       transmitter then sends the frame again from the applied command, whose check bits are
       tested at the start, under the cut frame's sequence number, so the wheel gets the
       command without help from the program.
     - Top-level ``top_wheeltx_shift_stop_<build>``, ``top_wheeltx_shift_data_<build>`` and
       ``top_wheeltx_shift_start_<build>`` (every wheel accepts exactly the committed commands
       under consecutive numbers), actuator tests ``act_upset``, ``act_resend`` and their small
       builds.
     - passes
   * - WT-2
     - The transmitter's CRC register is upset during a frame. The frame goes out with a wrong
       CRC, the wheel rejects it, and the command is lost with no error in the block. An upset
       of the frame state (counters, state, gap) loses a frame in the same way.
     - Serious
     - As WT-1, with one parity bit for the CRC register and one for the frame state.
     - Top-level ``top_wheeltx_crc_<build>`` and ``top_wheeltx_bit_count_<build>``, actuator
       tests ``act_upset`` and ``act_small_upset``.
     - passes
   * - WT-3
     - The transmitter's pending flag is set by an upset. The wheel receives the applied command
       a second time, and the next release waits behind that frame, so later commands arrive
       late. With the inverted copy that came first, an upset that cleared a flag set by a
       release dropped that frame, so its command was lost.
     - Serious
     - The pending flag and the new resend, frame-in-flight and resent flags are held in one
       triplicated register. One upset copy is outvoted at once, so no frame is added or
       dropped and no error is raised.
     - Top-level ``top_wheeltx_pending_<build>`` (one copy of the flag set after a frame, no
       event), actuator tests ``act_upset`` and ``act_small_upset`` (each copy of each flag).
     - passes
   * - WT-4
     - An actuator setting that software writes once is upset, for example ``BAUD_DIV`` losing
       bit 6 (64 cycles a bit become 8). Every later frame of every wheel goes out at the wrong
       rate and is dropped, with no error in the block, until software writes the register
       again, which the control-law programs never do. An upset of a limit or of a PWM period
       or dead time changes commands and gate timing in the same silent way.
     - Serious
     - ``BAUD_DIV``, the limits, the PWM settings, ``CHECK_ERR``, the release pulse, the PWM
       period counter and the gate and dead-time flops are triplicated registers.
     - Top-level ``top_wheeltx_baud_copy_<build>`` and ``top_wheeltx_limit_copy_<build>``
       (the wheel stream equals the fault-free one), actuator tests ``act_tmr`` and
       ``act_small_tmr``.
     - passes
   * - WT-5
     - The applied command of a wheel is upset between releases. Every frame of that wheel is
       then refused at its start until the next release, so the wheel keeps an old command with
       no frame at all. The torquer's held duty is refused each period in the same way.
     - Serious
     - The applied value is tested every cycle. A failure sets it to zero, sends the wheel a
       zero frame at once and raises ``ERR_ACT_CHECK`` with detail bit 8. A frame start or a
       PWM period never takes a value that fails its check. Since WT-6 the applied value is
       held in three copies, so the check and its zeroing answer only a voted value that
       fails (two copies upset alike, or a logic fault), and a single upset changes nothing.
     - Actuator tests ``act_check`` and ``act_small_check`` (two copies of a wheel's and a
       torquer's value), ``act_resend`` (during the gap before a resend).
     - passes
   * - WT-6
     - Bit 6 of wheel 0's applied command is upset between releases (seed 67 of the campaign on
       fc25151, and bit 10 of wheel 2 in seed 71). By WT-5 the value fails its check and is
       zeroed, so the wheel gets a zero frame and keeps a zero command until the next release
       (wheel 0 frame 4 sends 0 for 6,200). A staged command upset between its write and the
       release is zeroed at the release in the same way, and a held torquer duty for a period.
     - Serious
     - The applied value of every wheel and torquer limiter, the staged commands in the
       register block and the held duty of each torquer are triplicated registers, each copy
       with its two check bits. Every check reads the voted value, so a single upset is
       outvoted before any check sees it. The zeroing of WT-5 stays for a voted value that
       fails.
     - Top-level ``top_applied_upset_<build>`` and ``top_staged_upset_<build>`` (failed on both
       builds before the fix), actuator tests ``act_tmr`` and ``act_small_tmr``.
     - passes
   * - WT-7
     - One of the wheel transmitter's single registers is upset in the last character of a
       frame (the byte counter, the state or the shift register). The check cuts the frame, the
       next release comes during the 32-bit-time gap and, as designed, replaces the resend, so
       the cut frame's command never reaches the wheel (wheel 0 loses frame 1, 1,935, in the
       small build). An upset of the sequence number cuts nothing but renumbers every later
       frame of the wheel, and one of the safe-frame flag in mid-frame fires
       ``SafeFrameIsZero_A``. Every other group raises ``ERR_ACT_CHECK``, which costs a rollback
       when software has raised its class.
     - Serious
     - All of the transmitter's registers (frame state and counters, safe-frame flag, shift
       register, CRC, frame command, both sequence numbers, 93 bits a wheel) are one
       triplicated register, each copy with its parity bits. A single upset is outvoted before
       the line or a check sees it. The checks, the cut and the resend stay for a voted value
       that fails.
     - Top-level ``top_wheeltx_count_upset_<build>`` and ``top_wheeltx_data_upset_<build>``
       (failed on both builds before the fix), actuator tests ``act_tmr`` and
       ``act_small_tmr``.
     - passes
   * - RB-6
     - The proposal's list of software-written registers to triplicate leaves out registers of
       SYS, TIMER and SAFETY that decide on recovery. For example an upset of
       ``CKPT_CTRL.ENABLE`` turns every later rollback-class error into a core reset.
     - Serious
     - The rule is applied register by register in each block's chapter, which gives the
       protection of every register. Every setting of the actuator unit, the sensor unit, the
       safety manager, SYS (``RUN``, ``CKPT_CTRL``, the watermark, both scrub periods,
       ``AHB_TIMEOUT``) and the timer (enable and period) is triplicated.
     - Actuator tests ``act_tmr`` and ``act_small_tmr``, unit tests ``sens_upset``,
       ``safety_upset``, ``sys_upset`` and ``timer_upset``, top-level
       ``top_settings_upset_<build>`` (one register of each block upset mid-run).
     - passes
   * - RB-7
     - The proposal raises ``ERR_ACT_CHECK`` "until software writes it again". Raised as a level,
       a bad staged command gives one event per cycle, which overwrites the 64-entry fault log
       within about 128 cycles and pushes other sources into ``LOG_LOST``.
     - Serious
     - One event per detected corruption. A bad staged command is reported at the first release
       that finds it and again only after software has written ``CMD``. A zeroed applied value
       is reported once, and ``CHECK_ERR`` stays set until software clears it.
     - Actuator tests ``act_check`` and ``act_small_check`` (two bad staged commands, four
       releases, two events).
     - passes
   * - RB-10
     - The proposed resend is not bounded and its state is not protected. A resend that keeps
       the cut frame's own sequence copy fails again when that copy caused the cut, and a stuck
       flop loops the same way, with an event every frame. An upset of the resend flag while
       idle sends a frame nobody asked for. A cut in the second half of the last stop bit comes
       after the wheel has taken the frame, so the resend repeats it.
     - Minor
     - The resend takes its number from the counter minus one with a fresh parity bit. A resent
       frame that is cut again is not sent a third time, and raises its event with detail bit
       9. The resend flag sits with the pending flag in the triplicated queue register rather
       than in the parity group, so an upset can neither start nor drop a frame. The repeat
       after a late cut is kept, and the actuator chapter states that a wheel must take a
       repeated number as the same command.
     - Actuator tests ``act_resend`` and ``act_small_resend`` (resend cut again), ``act_upset``
       (frame sequence copy upset, queue flag copies). The late cut is not tested.
     - passes
   * - RB-11
     - Majority voting hides a copy that has failed for good. A later upset of a second copy of
       the same bit changes the voted value with no event, for example a magnitude limit of 950
       that becomes 17,334.
     - Minor
     - ``dor_tmr_reg`` reports copies that disagree (``mismatch_o``). The reports of each of
       ten units are ORed, registered at the unit's boundary and again in SYS. A report of one
       cycle is a corrected upset and is counted in ``SYS.TMR_CORRECTIONS``. A unit that
       reports in two of three consecutive cycles has a copy that does not take the voted value
       or a write. It sets the unit's bit in ``SYS.TMR_STUCK`` and raises the new log-class
       source ``ERR_TMR_STUCK`` with the newly marked units as detail, once until software
       clears the bit (*System blocks*, "Copy mismatch reports").
     - SYS unit test ``sys_tmr``; ``sys_upset`` checks the block's own report.
     - passes
   * - RB-12
     - The proposed detail-bad flag of a fault-log entry is bit 31 of word 0, which is the top
       bit of the sequence number. A flagged entry would read as one 32,768 entries later, and
       the log would be ordered wrongly across a wrap.
     - Minor
     - The flag is bit 15 of word 0, which read as zero before. The sequence number keeps bits
       31:16.
     - Safety unit tests ``safety_detail_parity`` (exact word 0 of good and flagged entries)
       and ``safety_detail_upset``. Top-level tests that read the fault log compare the flag
       with the reference model, which predicts it clear.
     - passes
   * - RH-1
     - One bit of the rollback sequencer's state is upset while it is idle, for example to the
       restore state. The cores are reloaded from the checkpoint without a rewind of the epoch
       unit, so the verified stream repeats older instructions and device reads, or the program
       stops. No error event is raised.
     - Critical
     - The state and the wait count sit in a triplicated register (``dor_tmr_reg``). Each copy
       loads the majority of the three, so one upset copy is outvoted at once and rewritten at
       the next edge.
     - Top-level ``top_hardrec_rollback_state_<build>`` (upset at rest) and
       ``top_hardrec_rollback_busy_large`` (upset in the wait of a rollback), recovery unit test
       ``recovery``.
     - passes
   * - RH-2
     - The valid bit of the rollback sequencer's ``ERR_CKPT_RESTORE`` is upset. A restore
       failure that never happened is reported, and the safety manager resets the core complex.
     - Serious
     - The valid bit is triplicated. The detail word is read only with it and stays single.
     - Top-level ``top_hardrec_rollback_valid_<build>``, recovery unit test ``recovery``.
     - passes
   * - RH-3
     - The next PC of the comparator's verified retire register is upset. The register lies
       after the compare, so the verified copy takes the wrong PC with no event, and the next
       retry or rollback from that copy restarts at the wrong place.
     - Critical
     - The verified retire is too wide to triplicate, so it carries a parity bit that is tested
       as it leaves. A bad bundle is withheld and raises ``ERR_LOCKSTEP``, and the rollback
       undoes it before a commit can take it. While the comparator is halted the register holds
       no retire, and a bad parity only withholds.
     - Top-level ``top_hardrec_vret_npc_large``, lockstep unit test ``lockstep``.
     - passes
   * - RH-4
     - The comparator's registers after the compare are upset: the halt and quiet bits, the
       CSR-equal and settle count, the suppression after a flag, or the match and flag events.
       A set halt or quiet bit stops the compares until a restart that never comes, and a set
       suppression leaves every later retire unverified, so the epoch never closes. A flag or
       match event is taken by the epoch unit and the retry without a check, and a wrong flag
       tag sends the retry to the wrong instruction.
     - Serious
     - These registers sit in one triplicated register, in both builds.
     - Top-level ``top_hardrec_lockstep_control_<build>``, lockstep unit tests ``lockstep`` and
       ``lockstep_small``.
     - passes
   * - RH-5
     - The retry sequencer's state, tags or counts are upset, or the valid bit of one of its
       error events (``ERR_RESIDUE``, ``ERR_RETRY_LIMIT``, ``ERR_VCOPY_PARITY``). The campaign
       saw false error events with no rewind, and a state or tag upset restarts the core at the
       wrong tag.
     - Serious
     - The state, the tags, the counts and the three valid bits sit in one triplicated register.
       The flagged PC and the detail words stay single.
     - Top-level ``top_hardrec_retry_valid_<build>`` and ``top_hardrec_retry_busy_<build>``
       (upset in the wait of a retry), recovery unit test ``recovery``.
     - passes
   * - RH-6
     - The checkpoint's registered source check or the walker's report valid bit is upset. A
       good restore is refused, so a rollback ends in ``ERR_CKPT_RESTORE`` and a core reset, or a
       checkpoint error that never happened is reported.
     - Serious
     - Both bits are triplicated, and so are the lost-checkpoint flag and the verified copy's
       ``minstret`` (``u_ckpt_lost``, ``u_vcopy_count``). The walker index, the repair pick, the
       detail word and the flags of a bad verified copy stay single: an index upset skips or
       repeats one entry of the walk, a pick upset decodes a clean entry, and the copy's flags
       already report their own upsets and end in a rollback.
     - Top-level ``top_hardrec_ckpt_valid_<build>``, recovery unit test ``recovery``.
     - passes
   * - RH-7
     - A bit of the VIC's pending, unconfirmed or presented-interrupt state is upset. Both cores
       take the same request, so no compare sees it. A pending upset takes an interrupt that
       never came, and an unconfirmed upset followed by a rollback before the next release adds
       or drops a control step.
     - Serious
     - The source history, pending and unconfirmed sets and the presented request sit in one
       triplicated register. The enables, types and priorities stay single (see the VIC section
       of *System blocks*).
     - Top-level ``top_hardrec_vic_pending_<build>`` and ``top_hardrec_vic_rollback_large``
       (upset during a rollback), VIC unit test ``vic_upset``.
     - passes
   * - RH-8
     - In the small build the verified retire register is upset. No compare follows the core, so
       the verified copy takes the wrong bundle unchecked.
     - Critical
     - As RH-3, but the bad bundle is flagged at its own tag and retried, as for a residue
       error, because the small build has no mismatch. The flag needs the tag, so the valid bit
       and tag of the retire are triplicated there and the parity covers the rest.
     - Top-level ``top_hardrec_vret_npc_small``, lockstep unit test ``lockstep_small``.
     - passes
   * - EH-1
     - The epoch controller's count of retired but unverified instructions
       (``outstanding_q``) is upset. It decides ``all_verified_o`` and the epoch length, and with
       no error in the block the program stops after 4 to 7 of its 12 control steps (13 flips in
       the campaign).
     - Serious
     - Every control register of the epoch controller (eleven registers, 107 bits) is
       triplicated with majority feedback in ``dor_tmr_reg``.
     - Top-level ``top_hardep_outstanding_*`` and ``top_hardep_ctrl_all_*``, epoch test
       ``epoch_upset_ctrl``.
     - passes
   * - EH-2
     - The first tag of the open epoch (``open_first_q``) is upset. Retires count into the open
       epoch only from that tag on, so the epoch stops growing, never closes, and the program
       stops with no error.
     - Serious
     - As EH-1.
     - Top-level ``top_hardep_open_first_*`` and ``top_hardep_ctrl_all_*``, epoch test
       ``epoch_upset_ctrl``.
     - passes
   * - EH-3
     - The store buffer's head pointer (``head_q``) is upset. A wheel command is lost and the
       following frames come one step late (wheel 0 frame 4 sends 6,810 for 6,200), or the
       program stops, with no error in the block.
     - Serious
     - The store buffer's flags, pointers, last committed tag, output-stage valid bit and lookup
       registers are triplicated.
     - Top-level ``top_hardep_sb_head_*``, ``top_hardep_sb_flags_*`` and
       ``top_hardep_sb_lookup_*``, epoch test ``epoch_upset_sb``.
     - passes
   * - EH-4
     - The valid bit of a store-buffer error event (``bad_q``, ``err_commit_o``) is upset. A
       single flip reports an ``ERR_SB_COMMIT`` that never happened and the core is reset.
     - Serious
     - The bad flags and the valid bits of both error events are triplicated. The event's
       address word stays single.
     - Top-level ``top_hardep_sb_err_valid_*``, ``top_hardep_sb_flags_*`` and
       ``top_hardep_sb_lookup_*``, epoch test ``epoch_upset_sb``.
     - passes
   * - EH-5
     - The tag of a store-buffer entry (``meta_q``) is upset. Address parity covers it, but the
       retire, squash and release decisions compared the tag without testing it. An unreleased
       store whose top tag bit flips after the last load of a step is never released, and the
       program stops with no error. A parity check in every cycle would settle later than the
       tag it guards, and an upset in a released entry would still end in ``ERR_SB_COMMIT`` and
       a core reset.
     - Serious
     - The meta of every entry (address, strobes, size, target, device flag and tag) sits in a
       triplicated register of its own, and every decision reads the vote. The meta parity and
       the neighbour rules for a bad tag are removed. An upset of one copy changes no decision,
       even in its own cycle, and raises no event.
     - Top-level ``top_hardep_sb_tag_*`` and ``top_path_sb_meta_large``, epoch tests
       ``epoch_sb_meta_copy``, ``epoch_sb_meta_released``, ``epoch_sb_tag_release`` and
       ``epoch_upset_sb``.
     - passes
   * - R8-6
     - A forward checked by a second decode one cycle later (a proposed fix for the forward's
       decode race) would mark an entry bad when a data bit flips late in that cycle, because a
       weight-3 column can settle as a double. One upset would then raise ``ERR_SB_COMMIT`` for
       a released entry and reset the core.
     - Serious
     - The second decode was not built. The four selected words are captured raw, with their
       check bits, into a triplicated forward stage and decoded after its vote, so a late flip
       is caught as old or new in each copy and stays correctable. The forward never marks an
       entry bad.
     - Epoch tests ``epoch_sb_forward_data`` and ``epoch_upset_sb``.
     - passes
   * - R8-7
     - The same check would compare the entry with a second capture of the forwarded bytes, not
       with the bytes the router delivers. A late flip caught by the router's slot and missed by
       the second capture would give both cores a wrong load value with no error.
     - Serious
     - No compare is made. The router's slot takes the decoded bytes of the voted forward stage,
       which are the bytes the core gets.
     - Epoch test ``epoch_sb_forward_data``.
     - passes
   * - R8-8
     - The same check would read its entry one cycle after the forward. With a full buffer the
       head can drain in the lookup cycle and a new store take its place before the check, which
       then differs with no upset and raises ``ERR_SB_UNCOMMIT``. With checkpointing off that
       ends in ``ERR_ROLLBACK_FAIL`` and a core reset.
     - Serious
     - No check reads the entry after the forward. The forward stage captures the words in the
       cycle after the lookup, while the slot still holds the drained store.
     - No directed test. Epoch tests ``epoch_stress`` and ``epoch_sbfull_lag`` check every
       forwarded load against the reference model.
     - passes
   * - R8-10
     - Triplicating the meta and adding the forward stage costs cells and flops, a forwarded
       load is answered one cycle later, and a check of the forward could add a long path into
       the core's WB stage, where the top's latest paths end.
     - Minor
     - The forward stage ends at the router's slot register, so no new path reaches the core.
       By the layout estimate of synthesis the epoch unit (large build, 42,785 cells, 9,133
       flops) meets 64 MHz with 0.11 ns to spare, the large top with 0.23 ns and the small top
       with 0.36 ns. In both tops the latest path now runs from the output stage through its
       decoder and the register fabric into the VIC, and the paths into the main core's WB
       stage keep 0.33 ns (large) and 0.47 ns (small). A forwarded load takes one more
       cycle, and the checkpointing overhead is 103.24 % (large) and 102.23 % (small) against
       the 104 % target.
     - Top-level ``top_overhead_large`` and ``top_overhead_small``, synthesis of
       ``dor_epoch_unit``.
     - passes
   * - EH-6
     - The read pointer of the data router's AHB queue (``u_issue.ahb_rd_q``) is upset. The
       responses are matched to the wrong transfers, a committed AHB store never reaches the
       bus, and the program stops before its mailbox write.
     - Serious
     - The AHB queue's pointers and entries and the issue stage's hold and pending flags are
       triplicated.
     - Top-level ``top_hardep_ahb_rd_*``, ``top_hardep_issue_queue_*`` and
       ``top_hardep_issue_hold_*``, epoch test ``epoch_upset_issue``.
     - passes
   * - EH-7
     - A register of the data router is upset: a load slot (with a completed device read waiting
       for delivery), a slot valid bit, the allocation or head pointer, the forwarding lookup, or
       an entry or pointer of the match queue. The program stops or a load takes the wrong word,
       with no error in the block (``top_path_router_large`` stopped at the first upset,
       ``top_path_match_large`` also failed, on the design before the fix).
     - Serious
     - Every register of the data router and its match queue is triplicated.
     - Top-level ``top_path_router_*`` and ``top_path_match_*``, epoch test
       ``epoch_upset_router``.
     - passes
   * - EH-8
     - A pointer of the replay log is upset, so a device read is replayed from the wrong entry,
       replayed twice or freed early, with no error (``top_path_log_ptr_large`` failed on the
       design before the fix). An entry carried one parity bit, so an upset in an entry that was
       later replayed raised ``ERR_LOG_PARITY`` and reset the core, although the value was
       needed only because the device must not be read again.
     - Serious
     - The four pointers are triplicated, and each entry carries SECDED check bits per field,
       corrected at every read. ``ERR_LOG_PARITY`` is now raised only for an uncorrectable
       field, which takes two upsets in one word.
     - Top-level ``top_path_log_ptr_*`` and ``top_path_log_entry_*``, epoch tests
       ``epoch_upset_router`` and ``epoch_upset_log``.
     - passes
   * - EH-9
     - The store buffer's output stage is upset while a released store waits for its port. The
       store leaves with a wrong address, strobe or data bit, past the check bits of its entry
       (``top_path_ostage_large`` failed on the design before the fix, with a wrong value seen by
       a later load).
     - Serious
     - The output stage is triplicated. It holds the entry's raw word with its check bits, and
       the decoder sits after the vote, so a data bit that flips late in the cycle the stage
       loads reaches it as a correctable word. An uncorrectable word is not offered to a port,
       marks the head bad and raises ``ERR_SB_COMMIT``.
     - Top-level ``top_path_ostage_<build>``, epoch tests ``epoch_sb_ostage_data`` and
       ``epoch_sb_commit_err``.
     - passes
   * - EH-10
     - A register of the AHB manager ahead of its last stage (skid buffer, address phase,
       response), of the register fabric's response route, or of a TCM stage holding a sub-word
       store for its merge is upset. A store or device read changes with no error, and a TCM
       write-back encodes the flipped byte into a good codeword. On the design before the fix,
       ``ahb_upset`` saw the address phase change under a wait state and a wrong address on the
       bus, ``tcm_upset`` read back wrong bytes, and ``apb_upset`` handed responses to the
       wrong requester.
     - Serious
     - The AHB manager's registers are triplicated except the write data of the data phase,
       which drives ``HWDATA`` (triplicated later, R10-16), and the event address. The fabric's route and both TCM stages
       are triplicated.
     - Bus tests ``ahb_upset`` and ``apb_upset``, TCM test ``tcm_upset``, top-level
       ``top_path_ahb_*``, ``top_path_regbus_*`` and ``top_path_dtcm_*``.
     - passes
   * - TG-1
     - The main core's tag register is upset, so every later instruction carries a tag moved by
       the flipped bit until the rewind, and the epoch unit takes these tags before the lockstep
       has compared them. The controller counted and closed epochs by the core's retire tag, so
       after an upset of the top bit an epoch closed at a tag that looked older than everything
       verified, committed at once and gave the log a wrong mark (``MarkOneYounger_A``). The
       store buffer released every entry whose tag was at or before a commit, so a store with a
       moved tag could be released by the commit of older instructions and drain before the
       rollback, which repeats a device write or changes memory under re-executed loads.
     - Critical
     - The controller numbers the retires itself (the last retired tag plus one, from its
       triplicated register) for the epoch count, the close tag and the store buffer's retire
       match. A store retires only at the oldest unretired entry whose tag equals that number,
       and only retired entries are released, so an entry with a moved tag waits unreleased for
       the lockstep's ``ERR_LOCKSTEP`` and the rollback. Device loads already wait for their
       request compare, which covers the tag, so the log only holds compared tags.
     - Top-level ``top_replay_tag_large`` and ``top_tagguard_*_large`` (stores with moved tags,
       among them three that wait in the buffer through a commit, device reads with moved tags
       and a device read in flight), epoch unit tests.
     - passes
   * - TG-2
     - In the small build no compare stands between the main core and ``vret``, so after an
       upset of bit 6 of the core's tag register the verified stream itself carries tags 64
       ahead. The epoch controller took them, committed late at a tag that was never the end
       of an epoch and failed ``VerifiedInOrder_A``. For about 10,000 cycles it tracked epochs,
       releases and log entries from the wrong tags, until the watchdog reset the core.
     - Serious
     - The controller checks that every verified retire carries the next tag. A bundle out of
       order raises ``ERR_LOCKSTEP`` (detail 0x31 in the top byte, then the expected and the
       received tag) and is dropped with every later one until the rewind, with no commit,
       release or log free meanwhile. The ladder's rollback restores the PC and the tag, or
       without a checkpoint the core is reset. Each legal break in the tag sequence comes with
       a rewind, which sets the next tag.
     - Top-level ``top_core_tag_upset_small`` (one rollback, no watchdog expiry, 0.000000
       degree) and ``top_core_tag_upset_large`` (the comparator reports first), epoch unit test
       ``epoch_tag_order``, the ``ctrl`` task of the epoch proof (no event on the harness's
       legal streams), ``top_hardep_ctrl_order_small`` and ``epoch_upset_ctrl`` for upsets of
       the two new registers.
     - passes
   * - WR-1
     - A core's halt flag is upset between the flush and the restart of a retry or rollback. The
       core fetches and issues while the lockstep compares nothing, and the restore does not void
       the instructions already in EX, MEM or WB, which then retire with stale tags or write the
       restored register file. In the large build a main-core upset in a retry gave a second
       retry and a rollback, in a rollback ``ERR_ROLLBACK_FAIL`` and a core reset with a wrong
       wheel command, and a checker upset gave an extra rollback. In the small build the program
       went on with a wrong register (151 reference-model differences) and no event.
     - Serious
     - The halt flag is a triplicated register (``dor_tmr_reg``) in both cores.
     - Top-level ``top_halt_main_<build>``, ``top_halt_checker_large``,
       ``top_halt_main_rollback_large`` and ``top_halt_checker_rollback_large`` (one copy
       cleared in the second cycle of the halt; no event, no reset, streams and reference model
       as without the upset).
     - passes
   * - WR-2
     - An upset of a verified-copy flop late in a commit cycle, after the whole-copy check has
       settled, reaches the epoch checkpoint with the commit, because the path through the check
       to the commit is longer than the data path. Both copies then hold it, the rollback that
       the walker's report starts fails its restore check, and the core complex is reset, which
       loses a control step.
     - Serious
     - Every entry of both copies carries SECDED check bits, which are encoded only from data
       arriving from outside the copies and copied otherwise, so the upset reaches the
       checkpoint as a correctable error. A repair stage with a registered pick and one
       corrector writes it back two cycles later. The verified copy ends in one rollback, or
       heals when the program writes the register first (*Lockstep comparator and recovery*,
       "Normal operation" and "A bad verified copy and the commit").
     - Top-level ``top_latecopy_<build>`` and ``top_latecopy_check_<build>`` (a data bit or a
       check bit of x2 planted in both copies after a commit edge), the ``recovery`` unit test.
     - passes
   * - R8-1
     - A checkpoint upset late in SETTLE, or in the RESTORE cycle, passes the registered restore
       check and reaches the main core, and the checker through the held bus. The reloaded
       verified copy is odd, but only a ready commit, the walker or the retry's check would
       report it, and the first verified retire writes the entry again. Both cores then run
       from a wrong PC, or with a wrong tag, which stalls the epoch controller until the
       watchdog. A late CHECK upset of the tag that the rewind used is missed the same way. The
       retry has the same hole on the verified copy.
     - Serious
     - The whole-copy check of the verified copy is sampled in the cycle after a reload and in
       the cycle after the checker's load in a retry, and a failure sets the bad flag, which is
       reported when the rollback ends, so a second rollback follows. The checkpoint repair is
       held until the rollback's done cycle. The registered source check is sticky over CHECK
       and SETTLE.
     - ``recovery`` (upsets in the restore cycle and in the two after it, for a rollback and for
       a retry), top-level ``top_ckpt_rewind_<build>`` (PC and tag bits in the restore cycle,
       ``ERR_VCOPY_PARITY`` 0x0008_001F and a second rollback).
     - passes
   * - R8-2
     - A repair hold-off that starts at the restore cycle deadlocks after a RESTORE whose check
       fails. The repair never runs, WAIT runs out and ``ERR_CKPT_RESTORE`` resets the core
       complex after one upset in CHECK or SETTLE.
     - Serious
     - The hold-off starts only at a restore that goes out and ends at ``rollback_done_o``. A
       RESTORE whose check fails holds nothing and returns to WAIT, whose limit counter starts
       again from zero.
     - ``recovery`` (upsets in CHECK and SETTLE, two rewinds and one restore), top-level
       ``top_ckpt_rewind_<build>`` (tag bit in CHECK).
     - passes
   * - R8-3
     - A checkpoint that defers the count step of ``minstret`` with a flag restores the count one
       too high after a commit without a count step, or on a retry that shares the restore bus.
     - Serious
     - No flag and no restore incrementer. The verified copy keeps ``minstret`` in a triplicated
       register, so the count step between the copies cannot carry a late upset, and the
       checkpoint's count words are encoded from the voted count (+ 1 at a commit with a count
       step).
     - ``recovery`` (``minstret`` checked at every restore, after a late commit, a serializing
       commit, a count-step commit and a retry across a carry).
     - passes
   * - R8-4
     - The walker decodes in the cycle of a possible upset. A single late checkpoint upset can
       leave a partial, even syndrome at the edge, which would mark the checkpoint lost, close
       the epoch and refuse restores until the next commit.
     - Moderate
     - A nonzero even syndrome holds the walker on the entry for one more decode, and the
       checkpoint is lost only if that decode agrees.
     - ``recovery`` (two bits flipped for one cycle under the walker: no loss, no event).
     - passes
   * - R8-5
     - A stuck checkpoint flop makes the repair write and report every cycle, which floods the
       fault log, and an odd syndrome that names no bit, or a second upset between pick and
       write, leaves WAIT to run out with the wrong detail.
     - Moderate
     - An entry is repaired once per checkpoint and reported once. Odd again after its repair,
       or an even or unnamed syndrome at the repair, marks the checkpoint lost, and WAIT does not
       wait for a repair of a lost checkpoint, so RESTORE fails at once with the tag.
     - ``recovery`` (stuck bit: one correction, then lost, and the rollback fails at once with
       the tag).
     - passes
   * - R8-9
     - After the WR-2 fix the first event of the late upset is the corrected ``ERR_CKPT_WALK``.
       The rollback waits for the walker or a ready commit, and it does not come at all if the
       program writes the register first, so latency figures and ``top_latecopy_<build>`` that
       count from the rollback, or require one, are wrong.
     - Minor
     - Latency is counted from the first event (at most about 288 cycles, against the 400-cycle
       bound). ``top_latecopy_<build>`` accepts a rollback after the walker's report or none when
       the register was written first, and requires streams equal to the fault-free run and no
       core reset. The use-case-2 flip check accepts a corrected ``ERR_CKPT_WALK`` without a
       rewind.
     - Top-level ``top_latecopy_<build>``, ``top_latecopy_check_<build>``.
     - passes
   * - WR-3
     - A released store waits behind a slow AHB target, which is legal below the AHB timeout,
       while the program commits more than 512 instructions past it. The drain compares the
       store's tag with the last committed tag modulo the tag space, finds it early, blocks it
       and raises ``ERR_SB_COMMIT``, and the safety manager resets the core complex. The
       store-buffer proof assumed that this never happened.
     - Serious
     - Each store-buffer entry keeps a triplicated commit-check flag, set in the first cycle its
       intact tag is at or before the last committed tag, and the drain takes the flag or the
       compare. The proposed alternative, an epoch controller that refuses to close an epoch
       while the oldest released store is more than 256 tags behind, was not built (RB-3,
       RB-4). The proof's assumption is now the property ``SbEntryCommitted_P``.
     - Epoch unit tests ``epoch_sb_wait_on`` and ``epoch_sb_wait_off`` (releases up to 1,273 tags
       past the last store), ``epoch_upset_sb``, the complete store-buffer proof.
     - passes
   * - RB-3
     - Review of the refused close. With checkpointing off there are no closes to refuse, and the
       committed tag follows every verified instruction. Stores behind a 200-wait-state target
       reach the drain check about 600 cycles after their release while the program verifies
       550 instructions, so the false ``ERR_SB_COMMIT`` and the core reset remain.
     - Serious
     - The commit-check flag of WR-3 works the same with checkpointing off, where each verified
       store sets it one cycle after its own release.
     - Epoch unit test ``epoch_sb_wait_off``.
     - passes
   * - RB-4
     - Review of the refused close. The AHB timeout does not bound the stall. After a timeout
       the manager keeps its ready low until the hung data phase ends, and an AHB timeout of 0
       disables it. A target that holds HREADY low for good leaves the next released store
       waiting, and once the next close is more than 256 tags past it every close is refused,
       so the core stalls with no escalating event.
     - Serious
     - No close waits for the drain in the built design, so nothing new can stall the core. A
       target that never answers fills the store buffer and ends as in DR-03 (watchdog, bounded
       drain wait, dropped stores, core reset). The ``ERR_SB_COMMIT`` that the tag wrap gave
       after 512 instructions is gone, so that case now relies on the watchdog, as DR-03 does.
     - Top-level ``top_hready_<build>`` (unchanged), epoch unit tests ``epoch_sb_wait_on`` and
       ``epoch_sb_wait_off``.
     - passes
   * - SN-1
     - The timer's phase counter is upset (bits 18 and 20 in the campaign). The tick comes at
       once or thousands of cycles late, the program samples the sensors at another time and
       computes another command (4,920 for 4,840), and one wheel frame can be lost.
     - Serious
     - The phase, the period count, the tick, both halves of the cycle counter and the
       response stage of every register block are triplicated. ``PHASE`` never leaves the
       period, so the ticks keep their spacing.
     - Timer test ``timer_state_upset``, top-level ``top_timer_phase_upset_<build>`` (failed on
       both builds before the fix).
     - passes
   * - SN-2
     - A star-tracker frame is upset after its CRC check, in the working buffer or the good-frame
       buffer (``work_q`` bit 31, ``frame_q`` bit 22 in the campaign), or in the snapshot. The
       program reads a wrong attitude as good, and the wheel command follows (32,767 for
       5,250).
     - Serious
     - Payload and stamp words carry SECDED (39,32) check bits from the cycle each byte arrives,
       computed from the value that enters the CRC, through every buffer to the read, where one
       decoder corrects a single error. A double error drops the frame as a CRC error while it
       is received, and gives an error response at the read. Length, flags, counters and the
       frame interrupt are triplicated.
     - Sensor tests ``sens_frame_upset`` and ``sens_small_frame_upset``, top-level
       ``top_tracker_frame_upset_<build>`` (failed on both builds before the fix).
     - passes
   * - SN-3
     - The SPI manager's copy of the settings for the read in progress is upset. A read can end
       early or sample on the wrong edge, and the sample passes the checks with wrong axes.
     - Serious
     - The fields that a read needs after its start (``NBYTES``, ``CPHA``, ``HALF_PERIOD``) are
       copied into a triplicated register. The transfer state, shift register included, is
       triplicated too, so no upset during a read changes its data.
     - Sensor tests ``sens_sample_upset`` and ``sens_small_sample_upset``, top-level
       ``top_spi_cfg_upset_<build>`` (failed on the large build before the fix, the small build
       was not run before it).
     - passes
   * - SN-4
     - A register between the end of an SPI read and the software read is upset: the checked
       sample, the state of the checks (last good value, repeat count, stale count), the sample
       set, the vote or the snapshot. Software reads a wrong rate, flag or count as good, or a
       gyro leaves the vote.
     - Serious
     - The sample words carry SECDED check bits from the cycle the read ends and are corrected
       before the vote and at the read. A gyro with a double error leaves the vote. The check
       state, flags, counters, sample set, vote and their snapshots are triplicated.
     - Sensor tests ``sens_sample_upset`` and ``sens_small_sample_upset``.
     - passes
   * - SN-5
     - Bit 8 of the star-tracker receiver's bit counter is upset in the middle of a character
       (campaign on fc25151, seed 3). The count is then past the bit time, so the exact compare
       lets it run round the 12-bit counter, about 3,800 cycles, and the receiver loses the
       rest of the frame and the start of the next. The frame is dropped and counted, the
       program keeps the older attitude and computes another command (7,825 for 5,025), and
       ``CountBelowBitTime_A`` fires 3,815 times. An upset of the receiver's state, shift
       register or flags, of a synchronizer flop at a sampling edge, or of the parser's state,
       position, CRC or gap count drops a frame in the same way.
     - Serious
     - Every register of the receiver and the parser is triplicated (state, bit counter, bit
       index, shift register, byte valid, framing and line-idle flags, parser state, position,
       CRC and received CRC byte, gap count, bad-word flag, injection flag and bit index), and
       the line passes three voted synchronizer chains. A bit ends when the count is at or past
       the end of the bit time. The bit index of a pending SPI injection is triplicated too.
       The stamps and payload words keep their SECDED check bits.
     - Top-level ``top_uart_count_upset_<build>`` and ``top_uart_state_upset_<build>`` (failed
       on both builds before the fix), sensor tests ``sens_uart_upset`` and
       ``sens_small_uart_upset``.
     - passes
   * - FL-1
     - Bit 3 of the fault log's write index is upset early in the control law of the large build,
       before any event. ``LOG_INDEX`` runs ahead of ``LOG_FILL``, so the next events are written
       above the fill and the entries below it are never written. Software reads unwritten
       entries (X in simulation) in place of the run's events, and ``FillTracksIndex`` fires in
       every cycle to the end of the run. Nothing else changes, but use case 3 asks for an exact
       log.
     - Serious
     - The log's write index, fill, wraps, lost count and sequence number are triplicated, and so
       are the collector's holding valid bits, its write-stage valid bit and the lost count of
       the cycle, whose upset would drop or add an entry. The entry fields stay single, so an
       upset there changes one entry (*Safety manager*, section "Upsets").
     - Top-level ``top_log_index_upset_large``, safety unit tests ``safety_log_upset`` and
       ``safety_small_log_upset``.
     - passes
   * - BU-1
     - The power-on synchronizer's last stage is upset in normal running. The power-on reset
       drops for a cycle and resets every flop outside the core complex, the safety manager,
       the fault log and ``SYS.RUN`` included, so the program stops for good. An upset of the
       core-complex reset stage resets the cores with no error event.
     - Critical
     - Both synchronizer stages and the core-complex stage are built three times, and each
       reset net takes the 2-of-3 vote of its three last stages through ``dor_rst_vote``
       (R9-2). The release timing is unchanged.
     - Top-level ``top_reset_sync_upset_<build>`` (failed before the fix: whole-block reset,
       program never ended), system test ``sys_rst_gen_upset``.
     - passes
   * - BU-2
     - A flop of an interrupt line's synchronizer is upset. The VIC sees a one-cycle pulse, an
       edge source becomes pending, and the handler runs once more than the fault-free run
       (12 runs for 8 rises in the test, each sending a wheel command).
     - Serious
     - Three two-flop chains per line (``dor_sync_tmr``) and their majority. A line change that
       the chains catch one edge apart is still seen once.
     - Top-level ``top_irq_sync_upset_<build>`` (failed before the fix), system test
       ``sys_sync_upset``.
     - passes
   * - BU-3
     - The APB subordinate's captured transfer is upset between the capture and the grant, which
       a busy TCM can hold off for 21 cycles. A wrong word, or a word at a wrong address, is
       written into the image or a register such as a class or limit. An upset of its state or
       target ends the transfer early or sends it to another target.
     - Serious
     - The captured write flag, address, data and strobes and the state, target and PSLVERR
       flag are triplicated, and the request goes out from the voter (R9-1). The read data
       register, the last stage before ``PRDATA``, stayed single until R10-16.
     - Top-level ``top_apb_capture_upset_<build>`` (all seven flipped transfers failed before
       the fix), bus test ``apb_upset``.
     - passes
   * - BU-4
     - The register fabric's APB wait count is upset to the hold-off limit while an APB write
       and a data-side write meet on one register. The APB goes first and the data side's value
       is left, against the documented order. An upset of the ready flag holds both sides back
       for a cycle.
     - Moderate
     - The ready flag and the wait count are triplicated.
     - Bus test ``apb_order_upset`` (failed before the fix in all 20 rounds), ``apb_upset``.
     - passes
   * - BU-5
     - With injection on, a valid bit of the injector's request register or of its
       ``ERR_INJECT`` register is upset. A flip is planted that software never fired (a
       checkpoint entry in the test, logged as ``ERR_CKPT_WALK``), or a false ``ERR_INJECT``
       is raised, whose class software may have set to rollback or above.
     - Moderate
     - The request register and the event's valid bit are triplicated. The detail keeps its
       parity bit.
     - Top-level ``top_inject_event_upset_<build>`` (failed before the fix), safety test
       ``safety_upset``.
     - passes
   * - R9-1
     - The plan compared the captured APB request with the live bus in the cycle it is issued
       and captured again on a difference. To stop the wrong write the request must fall while
       a TCM still holds it waiting, which breaks the TCM's hold rule (``a_apb_stable``) and
       clears its hold-off count, so the 21-cycle bound becomes 43. The APB pins would reach the
       TCM's ready and the cores' fetch through a 69-bit compare, and a copy failed for good
       would make the subordinate capture again forever, so that ``PREADY`` never rises.
     - Serious
     - No live compare. The captured transfer is triplicated beside the state (BU-3), so the
       request stays registered, is never withdrawn and keeps its timing.
     - Bus tests ``apb_upset`` (one copy of the capture or the state flipped in every cycle of a
       transfer while the TCM models are ready 3 cycles in 4), ``apb_random`` (wait states),
       top-level ``top_apb_capture_upset_<build>``.
     - passes
   * - R9-2
     - The voted resets are combinational logic on asynchronous reset nets. If synthesis maps
       the majority as a multiplexer on one copy, or folds a copy into the term of the other
       two, an upset of that copy can pulse the reset for a gate delay and reset the whole block
       after all. A simulation without gate delays cannot show it.
     - Serious
     - ``dor_rst_vote`` builds the majority as a NAND of three kept pair nets, each the NAND of
       two copies, so with two copies agreeing their pair net holds the output (*System
       blocks*, section "Resets and synchronizers"). Synthesis of the generator alone gives
       three ``nand2`` and a ``nand3`` per vote. ``make synth`` checks both whole-top netlists
       against the elaborated RTL and fails when a voter term or a copy of a triplicated
       register is missing (``syn/check_tmr.py``). A simulation with gate delays of one flipped
       chain is not built.
     - System test ``sys_rst_gen_upset`` (function only); the netlist check of ``make synth``.
     - passes
   * - R9-5
     - The plan triplicated the collector's held class and the class in its write stage because
       the class chooses the response. It does not: the ladder acts on the triplicated class
       event, and these classes only go into the fault log entry, beside the source and
       timestamp, which stay single. An upset there still changes one entry.
     - Minor
     - Kept single, without a vote. The held class and timestamp, the detail and its parity, the
       write stage and the stored entries are SECDED codewords since, corrected when the entry is
       read, and the source in the write stage is triplicated (*Safety manager*, "Fault log").
     - Safety tests ``safety_detail_upset`` and ``safety_log_secded`` (every single flip of
       each codeword reads back as raised).
     - passes
   * - EV-1
     - The valid bit of the replay log's ``err_replay_o`` is upset. ``ERR_REPLAY_DIV`` is raised
       with no replay under way, its class is reset, so the core complex is reset and the wheel
       receives one frame more than in the fault-free run (block campaign on fc25151, seed 10).
       An upset of the valid bit of ``err_parity_o`` raises ``ERR_LOG_PARITY`` in the same way.
     - Serious
     - Both valid bits are triplicated. The details keep their parity bits.
     - Top-level ``top_replay_event_upset_<build>``, epoch test ``epoch_upset_router``.
     - passes
   * - EV-2
     - The clearing flag of a TCM (``init_busy_q``) is upset under a running program. The
       whole array is cleared again, the cores run on zero words, and the wheels get no more
       frames. An upset of the clearing row during the power-on clearing leaves a row with
       random contents.
     - Critical
     - The flag and the row are triplicated.
     - Top-level ``top_tcm_init_upset_<build>``, TCM tests ``tcm_init_upset`` and ``tcm_upset``.
     - passes
   * - EV-3
     - The count of a TCM event queue (``dor_tcm_err_merge``) is upset. A stale detail leaves as
       a new ``ERR_TCM_CE``, ``ERR_SCRUB_UE`` or ``ERR_DTCM_UE_LOAD``, the last with a
       rollback, or a waiting event is dropped. An upset of a TCM's armed injection flag plants
       an error in the next word written.
     - Serious
     - The counts and the armed injection flags are triplicated, and so are the TCM arbiters'
       hold-off counters, whose upset could hold a requester past its bound.
     - Top-level ``top_tcm_event_upset_<build>``, TCM tests ``tcm_err_merge`` and
       ``tcm_upset``.
     - passes
   * - EV-4
     - The checkpoint's bad-copy flag, the comparator's ``ERR_LOCKSTEP`` valid bit, its held
       request or signature difference or its armed comparator fault is upset. A false
       ``ERR_VCOPY_PARITY`` or ``ERR_LOCKSTEP`` costs a rollback, and inside the window after a
       real rollback it would end in ``ERR_ROLLBACK_FAIL`` and a core reset.
     - Moderate
     - These flags and the report flag of the bad copy are triplicated. The comparator's delay
       lines stay single, because an upset there is a real difference of the cores and rolls
       back with no output change.
     - Top-level ``top_recovery_event_upset_<build>``, recovery tests ``recovery`` and
       ``lockstep``.
     - passes
   * - R9-4
     - The scrub position (``word_q``) is upset, for example bit 13 at position 0x0100 of a
       64 KiB TCM. Words 0x0100 to 0x20FF are skipped until the next pass, so a single-bit error
       there waits two passes for its correction, and a second upset of the word in that time
       makes it uncorrectable.
     - Minor
     - The position is triplicated. The interval count stays single, because its upset moves
       the next scrub read by at most one period.
     - TCM test ``tcm_upset``.
     - passes
   * - R9A-4
     - A core reset comes while the AHB manager holds a transfer in its address phase behind a
       data phase that the subordinate stretches. The manager is on the core-complex reset and
       drives HTRANS IDLE, so it withdraws an address phase that AHB-Lite requires to be held
       until HREADY, although the subordinate is not reset and may already have registered it.
       A released store in that address phase or in the skid buffer is lost without
       ``ERR_STORE_DROP``, and so is a device read taken before the reset. The DR-03 run shows
       the withdrawal at both of its core resets.
     - Serious
     - The manager is on the power-on reset, and a core reset only flushes it. An address phase
       is held until HREADY and completes, every store it has taken is written, a read not yet
       on the bus is dropped, nothing is answered, and ``ready_o`` stays low until the bus is
       free (*Buses and register fabric*, "Reset").
     - AHB manager test ``ahb_core_reset``, top-level ``top_reset_ahb_<build>`` and
       ``top_hready_<build>`` with the AHB-Lite checker of the testbench subordinate, all of
       which failed before the fix.
     - passes
   * - R9A-1
     - ``ERR_STORE_DROP`` counts the stores left when DRAIN ends, two edges before the reset
       reaches the store buffer. An epoch commit in the first HOLD cycle releases stores that
       no drain takes before the reset, so they are lost without a count, and a safe-mode entry
       skips DRAIN and logs no drop at all. With the manager flushed rather than reset, a store
       offered in the first HOLD cycle would also be taken, and written after it was counted as
       dropped.
     - Serious
     - The manager refuses requests from the cycle the reset is requested, so a store counted
       as dropped stays in the store buffer and goes with it. The epoch unit releases nothing
       while the reset is requested, and its released count leaves out a store that a TCM or
       the register fabric takes in that cycle, because an offer on a port may not be
       withdrawn. The ladder takes the count in the first cycle of the reset request, after
       DRAIN or on an entry to safe mode, and logs ``ERR_STORE_DROP`` whenever it is not zero
       (*Safety manager*, "Escalation ladder").
     - Safety manager test ``safety_ladder_drop`` (a commit of four stores at the edge that
       ends a complete drain, stores added at the bound, a safe-mode entry with three waiting),
       which failed before the fix, and ``ahb_core_reset``. ``top_hready_<build>`` and
       ``top_uc3_worst_<build>`` now expect the drop at their safe-mode entry, and
       ``top_store_drop_<build>`` checks the count of a core reset against the bus record.
     - passes
   * - R9A-2
     - A data phase times out while a released store waits in the manager's skid buffer, with
       or without a core reset. The store is answered with ``err`` and never issued, so it is
       lost, and the only event is the timeout, which names the hung transfer.
     - Serious
     - A store in the skid buffer at a timeout is issued after the hung transfer, unanswered
       like it. Only a read there is dropped.
     - ``ahb_timeout`` (the skid store written), ``ahb_core_reset`` (a timeout before the
       reset and one inside it).
     - passes
   * - R9A-3
     - A device read taken at the edge where the core reset starts would be issued in the first
       reset cycle, although it was never on the bus and could be dropped legally. The device
       pops a value that nobody reads.
     - Minor
     - Requests are refused from the cycle the reset is requested, and a read in the skid
       buffer is dropped from that cycle, so no read reaches the bus for the first time once
       the reset is known.
     - ``ahb_core_reset`` (a read offered in the cycle of the reset request never reaches the
       bus).
     - passes
   * - R9U-1
     - The core reset no longer waits for the drain, and the store buffer and AHB manager keep
       draining through the reboot. The rebooted program makes five stack stores before the
       region's ``fence``, which queue behind the previous run's twelve slow AHB stores, so the
       fence waits for all of them. The draft measured 2,394 cycles (large) and 2,396 (small),
       and 2,371 with a ``fence`` that never waits, against 2,481 today. A device store behind
       the old AHB stores, or 16 stores at 255 wait states, makes the path longer than today's.
     - Critical
     - The plan was withdrawn. With unbounded wait states below the AHB timeout, keeping every
       committed store in order and 2,000 cycles cannot all hold on this path. Use case 3 stays
       a listed miss (RB-8).
     - The draft's runs of ``top_uc3_worst_<build>``.
     - withdrawn
   * - R9U-2
     - Stores still waiting when HOLD ends at ``DRAIN_BOUND`` would land inside the rebooted
       program: an old watchdog kick early in the reboot window, or an ITCM patch written word by
       word while the rebooted program runs it.
     - Serious
     - Not built, the plan was withdrawn. The current design drops them at the bound and logs
       ``ERR_STORE_DROP``.
     - None.
     - withdrawn
   * - R9U-3
     - A blocked head entry of a store buffer on the power-on reset (hung subordinate,
       uncorrectable entry, or an entry falsely marked released) would block every later run,
       and the keyed release from safe mode could not clear it.
     - Serious
     - Not built, the plan was withdrawn. The current store buffer is on the core-complex reset.
     - None.
     - withdrawn
   * - R9U-4 to R9U-6
     - A device read taken by the AHB manager before the core reset would be issued after it and
       its value lost; no unit test of the epoch unit's core reset was planned; the predicted
       fault log was not exact.
     - Minor to Serious
     - Not built, the plan was withdrawn. In the AHB manager's flush (R9A-3) a read not yet on
       the bus is dropped, and a read already in its address phase completes and its value is
       lost, as AHB-Lite requires.
     - None.
     - withdrawn
   * - R10-1
     - Software clears ``CKPT_CTRL.ENABLE``. A rollback-class error is taken in the cycle of the
       epoch commit that switches checkpointing off, or the commit falls inside the rollback.
       The rollback count stays at one with no commit to come, and the planned interrupt mask
       would hold every interrupt off for good, so the control loop's ``wfi`` never wakes.
     - Serious
     - The mask's budget condition is gated by the checkpoint's valid flag. The directed test
       written for this case then showed R10-9 and R10-10.
     - Top-level ``top_ckpt_off_rollback_irq_<build>`` (the error swept over the cycles around
       the commit, the control tick taken afterwards).
     - passes
   * - R10-2
     - A stuck add is followed by an independent load from AHB memory at 200 wait states. Each
       retry and each rollback waits for the outstanding load before it rewinds, which adds
       about 165 cycles to every one of the four rollback rungs of use case 3. With the load
       alone on the bus the safe pattern came 2,087 (large) and 2,085 (small) cycles after the
       first flag, over the 2,000 allowed. With twelve released stores ahead of it the load never
       reached the bus, and every rollback's wait ran out and ended in ``ERR_CKPT_RESTORE``.
     - Serious
     - Fixed. Recovery no longer waits for AHB memory loads. A rewind gives the core a dummy
       answer and marks the read dead in the AHB order queue, and a dead read's answer is
       dropped. While a dead read is owed, no AHB read is issued and no AHB device load passes
       its gate (*Epoch unit*, "AHB memory loads at a rewind"). Measured on 647bdb9 with
       ``make test-top_uc3_ahb_load_alone_<build>`` and ``test-top_uc3_ahb_load_<build>``:
       1,461 (large) and 1,459 (small) cycles alone on the bus, 1,713 and 1,719 behind the
       stores, on the ladder of rollbacks.
     - Unit test ``epoch_ahb_void``; top-level ``top_uc3_ahb_load_<build>``,
       ``top_uc3_ahb_load_alone_<build>``, ``top_ahb_load_retry_<build>`` and
       ``top_ahb_load_rollback_<build>``.
     - passes
   * - R10-3
     - The collector codes {class, detail, parity} from the source's single detail register. A
       detail bit that flips late in the load cycle can be caught as old in the data and new in
       some check bits, a double error, so one upset makes the entry's class untrusted.
     - Minor
     - The detail and its parity form one codeword and the class and timestamp another. A
       double error in the detail word is reported as detail bad, its earlier meaning.
     - Safety test ``safety_log_secded``, top-level ``top_log_upset_<build>``.
     - passes
   * - R10-4
     - A stuck copy of a bit that toggles every cycle differs from the vote only every other
       cycle, so a rule of two consecutive cycles would never mark it, and ``TMR_CORRECTIONS``
       would climb by half the clock rate.
     - Serious
     - A unit is marked when its report is high in two of any three consecutive cycles, and a
       marked unit adds nothing to ``TMR_CORRECTIONS``. A stuck copy of a one-cycle pulse
       register still shows only as a steady correction rate, which the *System blocks* chapter
       states.
     - SYS test ``sys_tmr``, top-level ``top_tmr_stuck_<build>``.
     - passes
   * - R10-5
     - The planned ``TMR_STUCK`` bits and the valid bit of ``ERR_TMR_STUCK`` were single flops.
       An upset would raise the event, which software may have raised to the reset class, or
       set a bit that hides a later real report.
     - Serious
     - ``TMR_STUCK`` and the event's valid bit are triplicated. ``TMR_CORRECTIONS`` is a plain
       statistics counter, and an upset of it can change it by any amount.
     - SYS test ``sys_tmr``.
     - passes
   * - R10-6
     - Source 22 was added while ``STICKY``, ``PENDING``, ``IRQ_ENABLE``, ``CLASS`` and ``COUNT``
       still covered sources 0 to 21.
     - Minor
     - Every per-source field, register range and header covers 23 sources.
     - Top-level ``top_tmr_stuck_<build>`` (reads ``COUNT`` of source 22).
     - passes
   * - R10-7
     - Two units marked in one cycle would give one event with one unit number.
     - Minor
     - The detail is the vector of units newly marked in that cycle.
     - SYS test ``sys_tmr``.
     - passes
   * - R10-8
     - The interrupt entry itself is flagged by its next-PC check while the mask is up.
     - None
     - None needed. The retry runs the program's instruction under the entry's tag, its
       verification clears the count, and the entry is taken one instruction later.
     - Top-level ``top_uc3_irq_<build>``.
     - passes
   * - R10-9
     - Found by the R10-1 test: checkpointing is switched off by a commit in the ladder's cycle
       of a rollback-class error. The ladder requests the rollback, the recovery unit sees no
       valid checkpoint one cycle later and never starts it, and after 2,048 cycles the ladder
       raises ``ERR_ROLLBACK_FAIL`` and resets the core, with the error never rolled back.
     - Serious
     - A commit switches checkpointing only outside a rollback: from the cycle the ladder takes
       a rollback-class error until the rollback ends, the mode and the checkpoint's valid flag
       stay as they are (*Epoch unit*, "Epochs").
     - Top-level ``top_ckpt_off_rollback_irq_<build>``.
     - passes
   * - R10-10
     - Found by the R10-1 test: the switching commit falls one or two cycles into the rollback.
       With checkpointing off the next instructions release their stores as soon as they are
       verified, and the rewind to that commit's checkpoint runs them again, so an AHB store is
       written twice.
     - Critical
     - The fix of R10-9.
     - Top-level ``top_ckpt_off_rollback_irq_<build>``.
     - passes
   * - R10-11
     - The first draft of the R10-2 rule left the rewind cycle itself open. A voided read whose
       offer is taken in the rewind cycle would be counted as never taken, and its answer would
       go to the next AHB read, each later read getting its predecessor's word in both cores.
       A voided read answered in the rewind cycle and still counted would make the next live
       answer be dropped. Withdrawing the offer also broke the port's rule that an offer stays
       until taken.
     - Serious
     - A dead flag on each entry of the triplicated AHB order queue, set by the rewind on every
       memory read, including one pushed in the rewind cycle. An entry popped in that cycle is
       answered as usual. An offer not taken stays on the port from its own copy of the address
       and is pushed dead when taken.
     - Unit test ``epoch_ahb_void`` (the rewind on every cycle from the offer to after the
       answer).
     - passes
   * - R10-12
     - The draft's count of owed reads was control state that no copy or check protected. One
       upset clearing it while a read is owed gives the case of R10-11.
     - Serious
     - No count. The dead flags sit in the triplicated queue entries, and the held dead offer's
       flag, address and size are triplicated, each joined to the unit's copy report.
     - Unit test ``epoch_upset_issue`` (every dead flag, the held offer and its address).
     - passes
   * - R10-13
     - A rollback whose check fails goes back from RESTORE to WAIT and rewinds again. A count
       assigned from the slots at the second rewind would be zero while a read is still owed,
       and the recovery chapter's argument that a repeated rewind is harmless did not cover it.
     - Minor
     - A rewind only ever sets dead flags, so the second one marks again and clears nothing.
       The *Lockstep comparator and recovery* chapter, section "Rollback", says so.
     - Unit test ``epoch_ahb_void`` (every second case rewinds twice, three cycles apart).
     - passes
   * - R10-14
     - The draft let reads after the restart queue behind owed reads. With a stuck add, every
       retry and rollback left one more read of 200 wait states on the bus, so an AHB load early
       in the re-executed epoch waited about 760 cycles, a device read behind them pushed a
       rollback's wait past 255 cycles into ``ERR_CKPT_RESTORE``, and released stores waited
       longer.
     - Serious
     - While a dead read is owed the router offers no AHB read, and an AHB device load does not
       pass its gate, so it stays voidable and uncounted. Drains still go. At most two reads are
       owed. Dropping a voided read from the manager's skid buffer is not built.
     - Unit test ``epoch_ahb_void`` (no AHB read taken while a dead read is owed), top-level
       ``top_uc3_ahb_load_<build>`` and ``top_uc3_ahb_load_alone_<build>``.
     - passes
   * - R10-15
     - The draft said a dropped answer raises no error event, but a voided read that times out
       still raises ``ERR_AHB_TIMEOUT`` in the AHB manager, so the fault log would hold an entry
       that the rule left out.
     - Minor
     - The router raises nothing for a dropped answer, and the manager's own events stand. The
       *Epoch unit* chapter says so, and the reference model is to predict them.
     - Unit test ``epoch_ahb_void`` (time-out answers of dead reads dropped with no event from
       the unit).
     - passes
   * - R10-16
     - The last stages before two pins were single registers: the AHB manager's write data of
       the data phase (``HWDATA``) and the APB subordinate's read data (``PRDATA``), 32 bits
       each. An upset of the first while a write is in its data phase writes a wrong word on
       the AHB with no error event, which use case 2 forbids. An upset of the second in the
       cycle of ``PREADY`` hands the host a wrong word.
     - Serious
     - Both are triplicated (``dor_tmr_reg``) and drive their pins through the vote, as the
       address phase drives ``HADDR``. Their copy mismatches join the unit's report under
       ``TMR_SYSTEM``. Load conditions, hold rules, ``PRDATA`` timing and the zero after reset
       are unchanged.
     - Top-level ``top_ahb_wdata_upset_<build>`` and ``top_apb_rdata_upset_<build>`` (failed
       before the fix in the large build: a wrong mailbox word and a wrong ``SYS.ID``,
       ``TMR_CORRECTIONS`` at 0), bus tests ``ahb_upset`` and ``apb_upset`` (failed before the
       fix).
     - passes
   * - R11-1
     - The draft closed the device-load gate until ``rollback_done``. A rollback that escalates
       never gives one. With a read held at its gate behind an older device store, a wait that
       runs out, an ``ERR_WDOG`` or a third error sends the ladder to DRAIN. If the hold
       followed the ROLLBACK state alone, the store drains, the read passes its gate and pops
       the device FIFO, and the core reset discards the answer. If the hold outlived the reset,
       the rebooted program's first device read would wait for ever with the watchdog off.
     - Minor
     - The ladder's ``device_hold_o`` is high from a rollback-class error in every state but
       running, and while a reset-class or safe-class error or the valid bit of
       ``ERR_ROLLBACK_FAIL`` is on its way to classification. It falls when the ladder runs
       again, after ``rollback_done`` or at the release of the core reset.
     - Unit test ``safety_ladder_timeout`` (hold through a rollback that times out, the drain
       and the reset, low after the release).
     - passes
   * - R11-2
     - The draft gave the whole first WAIT one limit of 255 + 5 x ``AHB_TIMEOUT`` cycles. A
       rollback with a checkpoint repair pending that never finishes and no device read
       outstanding then waited 1,535 cycles at reset values, and 327,935 with the timeout off,
       where 255 had been enough.
     - Minor
     - WAIT fails with the repair detail once it has lasted 255 cycles with the loads idle, and
       with all ones after 255 + 5 x ``AHB_TIMEOUT`` cycles with the loads busy. The second WAIT
       after a failed check is covered by the same rule.
     - Unit test ``recovery`` (a repair still pending when the loads go idle after 600 cycles
       fails at once; a repair with idle loads fails at 255).
     - passes
   * - R11-3
     - The draft gave about 327,700 cycles as the longest rollback with the timeout off. That is
       the first WAIT's limit. The whole rollback is 5 x 65,536 + 518 = 328,198 cycles.
     - Minor
     - Corrected. *Lockstep comparator and recovery*, section "Rollback", gives the bound as
       5 x T + 518 cycles.
     - Unit test ``recovery`` (the wait's limit with the timeout off).
     - passes
   * - R11-4
     - A request mismatch that one core's failed address check explains waits for the flagged
       retire of its instruction. When the checker's address fails on a FIFO read at
       0x8000_1000, the main core's read waits for a match that never comes and the checker
       never retires the load. When the main core's address fails on an AHB load with 60 or
       more wait states, the flagged retire comes after the bus answers. Either way the hold
       runs out after 64 cycles, and ``ERR_LOCKSTEP`` rolls back what should be a retry. The
       same holds for a fetch or data mismatch whose explaining flag belongs to an older
       instruction behind a slow read.
     - Serious
     - A data mismatch with equal tag, write bit and size and exactly one ``addr_ok`` low is
       raised as a flag of its tag by the comparator itself, once every older instruction is
       verified. The 64 cycles of any held request or signature difference count only while
       every older instruction is verified. A hold withholds the matches of requests at or
       after its tag only.
     - Recovery test ``lockstep`` (explained hold of either core with no flagged retire, the
       same behind 80 cycles without a retire, an unexplained hold behind the same wait).
     - passes
   * - R11-5
     - Under a fetch hold older requests are matched now, so the hold's tag must not be younger
       than the first instruction that a wrong fetch can make. A tag taken from the main core at
       the compare, two cycles after its fetch, would be, and a wrong-path device read would
       pop a FIFO before the rollback.
     - Critical
     - The tag is taken from each core in the cycle of its own fetch (the delayed main core's
       next issue tag and the checker's), which the *Lockstep comparator and recovery* chapter
       now states. An assertion checks that the checker's issue tag stays at or after a held
       fetch tag until a trap lowers it.
     - Recovery test ``lockstep`` (a request of the hold's own tag, the first a wrong fetch
       could make, is not matched, and an older one is).
     - passes
   * - R11-6
     - A flagged retire and the request flag of the same tag can fall in one cycle, as for a
       checker's TCM load with a bad base register. The plan left open which drives ``flag_o``
       and whether the fault log gets one ``ERR_RESIDUE`` or two, with a PC in one and an
       address in the other.
     - Minor
     - The flagged retire wins, and after either flag the suppression hides the other, so one
       ``ERR_RESIDUE`` is logged. The request flag carries the held instruction's PC (the next
       PC of the last verified retire), so the detail is the same whichever comes first.
     - Recovery test ``lockstep`` (both in one cycle, one flag with the load's PC).
     - passes

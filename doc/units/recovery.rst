Lockstep comparator and recovery
================================

The checker core runs the same program as the main core two cycles later. The
lockstep comparator (``dor_lockstep``) feeds the checker every fabric input of the main
core through a two-cycle delay line, delays the main core's outputs by the same two
cycles and compares them with the checker's in one registered stage. What comes out is
the verified retire stream, which is the only source of checkpoint state, together with
residue flags, request matches and mismatch events. The recovery unit
(``dor_recovery_unit``) holds the two state copies (``dor_checkpoint``) and the two
sequencers that reload the cores from them (``dor_retry_ctrl`` and
``dor_rollback_ctrl``).

The design was model-checked before it was written. The document *Protocol models* has
the findings that shaped it.

Normal operation
----------------

Every cycle the comparator checks the delayed main core against the checker:

* fetch requests (valid and address);
* data requests (valid, write, address, size, strobes, write data and tag);
* retire bundles, every field except the residue flag, valid included;
* the kill event and ``sync_wait``;
* the whole CSR state;
* the signature of each core's control state (``m_sig_i``, ``c_sig_i``).

The signature covers the core state that can hold a wrong value while nothing else shows it,
for instance while the cores sleep in ``wfi`` between control steps. Without it an upset there
is found only when the next tick wakes the cores, thousands of cycles later, and two more upsets
before the first commit after that rollback reset the core complex.

A signature difference is held like a fetch mismatch (see Request mismatch), because a residue
error can make it legitimately, for example a flagged branch whose target differs between the
cores. Unlike a request mismatch it is dropped in the first cycle the signatures agree again,
since many control flops, the signature registers among them, heal within a cycle. It raises
``ERR_LOCKSTEP`` at an unflagged retire at or after its tag, or after 64 consecutive cycles of
difference with no flag. In the second case the detail is 0x3000_0000 plus the low 16 bits of
the main core's fetch address. That address is unmapped, so the fault log tells it from a
request mismatch. During the idle wait no flag comes and nothing retires, so an upset there is
reported 66 cycles after it happens. A held signature difference does not withhold request
matches, because it may heal without a recovery, and a device read whose only match was
withheld would wait for ever.

A retire is verified when both bundles agree, neither is flagged and nothing else
differed in that cycle. It then appears on ``vret_o`` one cycle after the checker
retired it. In the small build there is no checker, and an unflagged retire of the main
core is registered straight onto ``vret_o``.

The checker leaves reset two cycles after the main core (``c_rst_no``), and compares
start in that cycle. Without this every compare of the first two cycles would fail.

A data request is reported on ``match_o`` when both requests agree, both have
``addr_ok`` set, and the instruction before it has retired unflagged in the checker (in
the small build, in the main core). The last condition keeps a younger device read from
leaving before an older flag is known. A device load request is normally held until it
is matched, so the match can repeat while the request waits. The epoch unit must take
the first one and ignore the rest.

The verified copy follows ``vret_o``. Each bundle writes its destination register (value
and residue), the next PC and the next tag. A serializing bundle also copies the CSR
state (from the checker, or from the main core in the small build). Every other bundle
except trap and interrupt entries adds one to ``minstret``. On ``commit_i`` the epoch
checkpoint takes the whole verified copy as of the commit tag. When the commit and the
verified retire of the same tag arrive together, the checkpoint takes the updated value.

Every entry carries even parity: the 31 registers (34 bits each), the PC with its tag,
and the CSR state in 18 words of 32 bits. A walker checks one entry of each copy per
cycle, so it goes round both copies every 50 cycles. The count step of ``minstret``
updates each word's parity by the bits that changed instead of recomputing it, so an upset
that is already in a CSR word keeps its bad parity until the walker reaches it. Only a
serializing bundle, which brings the whole CSR state from the core, writes fresh parity.

The whole verified copy is also checked every cycle, and ``vcopy_ok_o`` tells the epoch unit
whether a commit may take it (see below).

CSR compare and the commit
--------------------------

``csr_ok_o`` is the result of the registered CSR compare. It is held low for two cycles
after a verified serializing retire and from a flag until the checker restarts. The
epoch unit must not commit while it is low. The two cycles let the CSR state after the
serializing instruction reach the compare before the commit captures it, so a CSR upset
never reaches the epoch checkpoint. No younger instruction can be verified in those two
cycles, because younger instructions wait in decode until the serializing one is
verified. A CSR difference raises ``ERR_LOCKSTEP`` in the cycle after it appears.

The hold from a flag is different, because older instructions are still verified during it
(the retry waits for them). A commit that falls due in that window is taken after the restart,
when the verified copy may already be past the epoch end. The epoch unit then commits at the
newest verified tag (*Epoch unit*, "Epochs"), so the checkpoint always takes the
verified copy as of the commit tag and ``CommitAligned`` holds.

A bad verified copy and the commit
----------------------------------

An upset of the verified copy must never reach the epoch checkpoint, because parity cannot
correct it and the commit would overwrite the only good copy. The walker alone is too slow for
this: it visits an entry once in 50 cycles, and commits come every 100 to 200 cycles, so an
upset just behind the walker often meets a commit first. We therefore check the parity of the
whole verified copy combinationally every cycle, and the epoch unit commits only while
``vcopy_ok_o`` is high.

A commit that has been refused for the copy must stay refused until a rollback. If it went ahead
once the program had written the bad register again, it would take a copy younger than its
epoch. The checkpoint therefore keeps a sticky flag, set when

* a commit is ready (``commit_ready_i``) while the whole-copy check fails,
* the walker finds an entry of the verified copy bad, or
* the retry's restore check fails.

The flag holds ``vcopy_ok_o`` low and is cleared only when the rollback reloads the copy, or by
the core-complex reset. ``ERR_VCOPY_PARITY`` is raised in the first cycle the flag is set, so one
cycle after the finding, and not again until the reload. The report follows the flag itself, so
an upset of the flag with a good copy is reported and rolled back like a bad copy instead of
holding the commits until the watchdog. When the retry's restore check finds the copy bad, the
retry's own report stands for the upset. While a rollback is requested or under way nothing is
reported, because its reload repairs the copy anyway and a second rollback-class event would
cost a second rollback. A flag that the rollback leaves set is reported when it ends. One
upset thus gives one ``ERR_VCOPY_PARITY``.

The class of ``ERR_VCOPY_PARITY`` cannot be set below rollback, so the ladder answers within a
few cycles. It either rolls back, and the reload clears the flag, or it refuses the rollback (no
checkpoint, or two rollbacks since the last commit) and resets the core complex. A held commit
therefore never waits for the walker or for the program.

.. list-table:: ``ERR_VCOPY_PARITY`` detail
   :header-rows: 1
   :widths: 30 70

   * - Found by
     - Detail
   * - the walker
     - the entry (0 to 30 for x1 to x31, 31 for the PC, 32 to 49 for the CSR words)
   * - a ready commit
     - 0x0001_0000 plus the lowest bad entry
   * - the retry's restore check
     - 0x0002_0000 plus the flagged tag
   * - none (the flag was found set without a finding)
     - 0x0004_0000

For example, x16 flips just after the walker has passed entry 15, and the epoch that ends 20
cycles later falls due. The commit is held in that cycle and ``ERR_VCOPY_PARITY`` with detail
0x0001_000F follows in the next. The rollback restarts the cores from the older checkpoint and
reloads the verified copy from it, and the held epoch is executed again.

With checkpointing off, the copy does not hold the release of verified instructions. There is
no checkpoint to protect, and the walker's report becomes a core reset because the rollback is
refused.

The check narrows the window in which an upset can reach the checkpoint but does not close
it. An upset of a copy flop late in a commit cycle, after the check has settled, is still
captured, because the path from the copy through the check to the commit is longer than the
path from the copy to the checkpoint's data input. Both copies then hold the upset, and the
rollback that follows the report fails its restore check (``ERR_CKPT_RESTORE``), which ends in
a core reset. The exposure per commit is about the difference of the two paths out of the
15.6 ns cycle. It has not been measured, because the top has not been synthesized with this
path.

The top-level test ``top_latecopy_<build>`` plants the outcome of this race, since the
simulator has no delays: right after a commit edge it flips bit 5 of x2 in both copies. In both
builds the walker reports the copy (``ERR_VCOPY_PARITY``) and the checkpoint
(``ERR_CKPT_WALK``), the rollback fails its restore check and the core complex is reset, which
loses a control step. The test is a known failure. No check of the copy in the commit cycle can
close the window, because any register that takes the copy at the commit edge can take a late
upset with it. Closing it needs a register between the two copies. One way is a staging copy
that follows the verified copy one cycle late, from which the checkpoint is taken two cycles
after the epoch's last verified retire, with the commit gated by the check of the staging copy.
An upset late in a cycle then reaches only one of the two copies that a recovery can use, and
is repaired by a rollback or by the next commit (as for ``ERR_CKPT_WALK``). It costs another
1,722 flops and a later commit, and it changes the epoch unit's commit timing, so it is not
built.

Retry
-----

A retry runs in these steps:

#. A flag from either core, or a request mismatch that resolved as a flag, appears on
   ``flag_o`` with the flagged tag and ``flag_pc_o``. From that tag on, the comparator
   neither verifies nor compares, and the CSR, fetch and control compares stop.
#. The retry sequencer pulses ``flush_o`` in the next cycle and reports ``ERR_RESIDUE``
   (detail: the PC).
#. It waits until the verified stream has reached the tag before the flagged one, the
   loads are idle and the flush has passed the delay line. If the checker flags an older
   tag meanwhile, the retry moves to it. After 16 cycles the wait ends with
   ``ERR_RETRY_LIMIT``.
#. One cycle checks the parity of the whole verified copy, and ``rewind_o`` (``rollback``
   low, ``tag`` the flagged tag) is pulsed in it.
#. One cycle lets the epoch unit answer any device load that the rewind voided. The answer
   must reach the flushed core before the restore clears the core's response queue, or it
   would be taken as the data of the first load after the restart.
#. ``restore_o.valid`` is pulsed, unless the parity check failed, in which case the
   sequencer reports ``ERR_VCOPY_PARITY`` (unless the copy was already reported) and stops and
   the safety manager rolls back. The restore data stays still for three cycles.
#. ``restart_o`` is pulsed in the next cycle. Compares resume with it.

The main core's restore reaches the checker two cycles later through the delay line,
while the data is still held. A third flag on the same tag before that tag is verified
is not retried. The sequencer reports ``ERR_RETRY_LIMIT`` instead. The restore of a rollback
clears the count, so an instruction that reached the limit is retried twice more after the
rollback before it is a hard fault again.

Example: with tags 40 to 45 retired in the main core, the checker flags 42 at cycle
*t*. ``flag_o`` shows 42 at *t* + 1, ``flush_o`` rises at *t* + 2, 41 is already
verified, and the restore goes out at about *t* + 7 with tag 42 and the verified copy as
of 41.

Request mismatch
----------------

A data request mismatch is held until the responsible instruction (the request's tag)
retires. If either core's bundle for it is flagged, the result is a retry and no
mismatch. If it retires unflagged, or 64 cycles pass, ``ERR_LOCKSTEP`` is raised (detail:
the main core's address). While the mismatch is held no request is matched, and the tag
and every younger one stay unverified, so the epoch holding it cannot commit. Older
instructions are verified as usual.

A fetch mismatch has no tag of its own, so it is held with the next issue tag of the two
cores (the older one). Every instruction built from the word of that fetch issues later
and gets this tag or a younger one. The hold then works as for a data request, except that
any flag within 64 cycles settles it. For example, when the main core's fetch address is
upset and it fetches the word at 0x0088 in place of 0x0288, the checker receives the same
wrong word through the delay line, so both cores retire the same wrong instructions. They
match, but the first of them is at or after the held tag and raises ``ERR_LOCKSTEP``
instead of being verified.

A second request mismatch while one is held joins it, and the older tag is kept. A data
mismatch that joins a fetch mismatch is settled only by a flag at or before its tag.

The core must retire an instruction whose request had ``addr_ok`` low, flagged, even
when the request is a device read that will never be matched. Otherwise the wait runs
out and the retry becomes a rollback.

``addr_ok`` is one of the compared request fields. This matters for a device read whose
address operand fails its check in the checker alone. The checker's response is the main
core's response delayed, and the main core's read waits for a match that cannot come, so
the checker never retires the flagged load. The held mismatch then runs out after 64 cycles
and ends in ``ERR_LOCKSTEP`` and a rollback, where the pair would otherwise stop.

Rollback
--------

``rollback_req_i`` starts a rollback only while ``ckpt_valid_i`` is high. Otherwise
nothing happens and the safety manager escalates to a core reset. The sequencer flushes,
waits for ``loads_idle_i`` (up to 255 cycles), checks the parity of the whole epoch
checkpoint while it pulses ``rewind_o`` with ``rollback`` high and the checkpoint's next tag,
waits one cycle as the retry does, then pulses ``restore_o.valid`` with the checkpoint,
reloads the verified copy from it, restarts, and pulses ``rollback_done_o``. A parity error at the check, or a wait that runs
out, raises ``ERR_CKPT_RESTORE`` (detail: the checkpoint tag, or all ones for the wait)
and no restore is issued.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Rollback request during a retry
     - The retry is dropped in that cycle and the rollback runs. Only one restore is
       issued.
   * - Rollback request during a rollback
     - Ignored. The running rollback completes or ends in ``ERR_CKPT_RESTORE``. The safety
       manager never sends one: it keeps a rollback-class error of that time pending and asks
       for the next rollback after ``rollback_done_o``.
   * - Flag during a rollback
     - ``ERR_RESIDUE`` is reported. No retry starts.
   * - Commit and verified retire of the same tag
     - The checkpoint takes the verified copy including that retire.
   * - Injection and a write to the same entry
     - The write happens first and the flip is applied on top.
   * - Verified-copy injection and a commit in the same cycle
     - The commit takes the copy without the flip, as for an upset of the stored copy.
   * - Walker finds the epoch checkpoint bad
     - ``ERR_CKPT_WALK`` and ``ckpt_close_req_o`` until the next commit rewrites the
       copy.
   * - Walker finds the verified copy bad
     - ``ERR_VCOPY_PARITY`` (rollback class), and commits are held. The rollback reloads the
       copy.
   * - Commit ready while the verified copy is bad
     - The commit is held until the reload, and ``ERR_VCOPY_PARITY`` is raised once.
   * - Verified copy found bad while a rollback is requested or under way
     - No report. The commits stay held and the rollback's reload clears the flag.

Upsets of the control registers
-------------------------------

No compare watches the registers after the comparator or the two sequencers, so a single upset
there would be trusted. The small control registers are triplicated (``dor_tmr_reg``): each copy
loads the majority of the three, so an upset copy is outvoted at once and rewritten at the next
edge, and nothing outside the register sees it. The verified retire is too wide for that and
carries a parity bit instead, tested as it leaves the comparator.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Unit
     - Registers
     - Protection
   * - ``dor_lockstep``
     - verified retire ``vret_q``
     - Even parity. A bad bundle is withheld and raises ``ERR_LOCKSTEP``, so the rollback undoes
       it before a commit can take it. While halted the register holds no retire, and a bad
       parity only withholds.
   * - ``dor_lockstep``
     - halt, quiet, CSR-equal, settle count, suppression after a flag, match and flag events
     - Triplicated (``u_control``)
   * - ``dor_lockstep`` without a checker
     - verified retire
     - Valid bit and tag triplicated with the flag, suppression and match (``u_control``), the
       rest under even parity. A bad bundle is withheld and flagged at its own tag, so the retry
       runs it again from the verified copy.
   * - ``dor_retry_ctrl``
     - state, flagged tag, last verified tag, count tag and count, wait count, valid bits of
       ``ERR_RESIDUE``, ``ERR_RETRY_LIMIT`` and ``ERR_VCOPY_PARITY``
     - Triplicated (``u_control``)
   * - ``dor_rollback_ctrl``
     - state, wait count, valid bit of ``ERR_CKPT_RESTORE``
     - Triplicated (``u_state``, ``u_wait``, ``u_restore_valid``)
   * - ``dor_checkpoint``
     - registered source check of the restore, valid bit of ``ERR_CKPT_WALK``
     - Triplicated (``u_src_bad``, ``u_walk_valid``)

The detail words of the error events and the flagged PC are read only with their valid bit and
stay single. So do the comparator's held-mismatch registers, whose upset either meets no
difference (a false hold ends in a mismatch and a rollback) or needs a second fault, the
checkpoint's walker index, whose upset skips or repeats one entry of the walk, and the flags of
a bad verified copy, which report their own upsets and end in a rollback.

Ports
-----

``dor_lockstep`` (parameter ``Lockstep``: 1 large, 0 small):

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Type
     - Meaning
   * - ``m_in_i``
     - core_in_t
     - What the fabric drives into the main core
   * - ``c_in_o``
     - core_in_t
     - The same, two cycles later, for the checker
   * - ``c_rst_no``
     - logic
     - Checker reset, released two cycles after ``rst_ni``
   * - ``m_out_i``, ``c_out_i``
     - core_out_t
     - Outputs of the main core and the checker
   * - ``inj_i``
     - bit_inj_t
     - Flips bit ``bit_index`` of the checker's next compared retire data
   * - ``m_sig_i``, ``c_sig_i``
     - logic [31:0]
     - Control-state signatures of the main core and the checker
   * - ``restore_tag_i``
     - tag_t
     - Tag of the restore bus, read when the restore reaches the checker
   * - ``vret_o``
     - retire_t
     - Verified retire stream
   * - ``match_o``
     - tag_event_t
     - Tag of a matched data request
   * - ``flag_o``, ``flag_pc_o``
     - tag_event_t, word_t
     - Residue flag of either core, with its PC
   * - ``csr_ok_o``
     - logic
     - CSR states agree, the epoch commit may proceed
   * - ``mismatch_o``
     - err_event_t
     - ``ERR_LOCKSTEP``

``dor_recovery_unit``:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Type
     - Meaning
   * - ``vret_i``
     - retire_t
     - Verified retire stream
   * - ``m_csr_i``, ``c_csr_i``
     - csr_state_t
     - CSR state of each core. The checker's is captured in the large build, the main
       core's in the small one.
   * - ``all_verified_i``
     - logic
     - Not used. The retry tracks the verified stream by tag.
   * - ``flag_i``, ``flag_pc_i``
     - tag_event_t, word_t
     - From the lockstep
   * - ``commit_i``
     - tag_event_t
     - Tag of the last instruction the checkpoint takes: the epoch's last tag, or the newest
       verified tag at a late commit
   * - ``commit_ready_i``
     - logic
     - From the epoch unit: a commit would go out but for ``vcopy_ok_o``
   * - ``ckpt_valid_i``, ``loads_idle_i``
     - logic
     - From the epoch unit
   * - ``rollback_req_i``
     - logic
     - From the safety manager
   * - ``inj_i``
     - ckpt_inj_t
     - ``entry`` 0 to 30 for x1 to x31, 31 for the PC, 32 to 49 for the CSR words.
       ``bit_index`` bit 5 set targets the verified copy, clear the epoch checkpoint, and
       bits 4:0 pick the bit.
   * - ``flush_o``, ``restart_o``
     - logic
     - One-cycle pulses to the main core
   * - ``restore_o``
     - restore_t
     - Restore bus. The data is held for two cycles after the valid.
   * - ``rewind_o``
     - rewind_t
     - To the epoch unit, in the restore cycle
   * - ``rollback_done_o``, ``busy_o``
     - logic
     - Status for the safety manager
   * - ``ckpt_close_req_o``
     - logic
     - Asks the epoch unit to close the open epoch
   * - ``vcopy_ok_o``
     - logic
     - The verified copy passes its parity and has not been found bad since the last reload,
       so a commit may take it
   * - ``err_*_o``
     - err_event_t
     - ``ERR_RESIDUE``, ``ERR_RETRY_LIMIT``, ``ERR_VCOPY_PARITY``, ``ERR_CKPT_WALK``,
       ``ERR_CKPT_RESTORE``

The unit has no software-visible registers. Injection comes from the safety manager's
registers.

Timing
------

The restore bus comes straight from the copy registers through one 2:1 multiplexer, so
loading 31 registers of 34 bits and the CSR state takes one cycle. Each copy has its own
whole-copy parity tree (1,722 bits, about six XOR levels per entry and three OR levels). The
restore registers the result of its source in the cycle before the restore. The verified
copy's tree also feeds ``vcopy_ok_o`` without a register, and through the epoch unit it reaches
the commit, the release and the checkpoint's capture select in the same cycle. That path
crosses the top from one unit to the other and back. The comparator's widest path is an
equality over about 900 bits followed by the tag decisions.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``lockstep``
     - Identical cores, planted differences in retire data, retire valid and fetch
       address, a flag in either core, a request mismatch followed by a flagged and by an
       unflagged retire, a CSR difference at a serializing retire, comparator injection, an
       upset of the verified retire's next PC and valid bit (withheld, one mismatch), the same
       upset while halted (no second mismatch), and every bit of one control copy flipped in
       eight cycles (outputs equal to the run without an upset)
   * - ``lockstep_small``
     - The same testbench without a checker: clean run, a main-core flag, an upset of the
       verified retire's next PC (withheld and flagged at its tag), and one control copy
       flipped as above
   * - ``recovery``
     - Retry against a reference register model, the third flag, rollback and a retry
       after it, three flags on one instruction then a rollback and one more flag (retried),
       an upset CSR word of the verified copy that must survive count steps until the walker,
       rollback during a retry, rollback without a checkpoint, walker errors in
       both copies, a checkpoint parity error at the restore, a commit held over a bad
       verified copy (one report, held after the entry is written again, free after the
       reload), one report when the retry or the walker finds the copy first, and every bit of
       one copy of each triplicated register flipped while a rollback or a retry waits, with
       the outputs compared cycle by cycle with the run without an upset

Each runs with ``make test-NAME``, and all three pass.

The top-level tests ``top_hardrec_*`` plant one upset of a protected register during the short
control law, with the testbench's flop list in the large build and a force of the named register
in the small build, and compare the wheel frames, the AHB writes and the verified stream with the
fault-free run and the reference model. An upset of one triplicated copy must raise no error
event, and an upset of the verified retire must end in a rewind. Some of them start a rollback
or a retry first, so that the sequencer is busy when the upset comes.

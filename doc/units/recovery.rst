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
difference with no flag, counted like those of a request mismatch. In the second case the detail is 0x3000_0000 plus the low 16 bits of
the main core's fetch address. That address is unmapped, so the fault log tells it from a
request mismatch. During the idle wait no flag comes and nothing retires, so an upset there is
reported 66 cycles after it happens. A held signature difference does not withhold request
matches, because it may heal without a recovery, and a device read whose only match was
withheld would wait for ever.

A retire is verified when both bundles agree, neither is flagged and nothing else
differed in that cycle. It then appears on ``vret_o`` one cycle after the checker
retired it. The other fields of a bundle count only while its valid bit is set. A cycle in
which neither core retires is never a retire mismatch and verifies nothing, whatever the
other fields hold, so it also starts no hold of ``csr_ok_o``. In the small build there is
no checker, and an unflagged retire of the main core is registered straight onto
``vret_o``.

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

The copies hold 50 entries each: the 31 registers (34 bits), the PC with its tag (42 bits) and
the CSR state in 18 words of 32 bits. Every entry carries 7 check bits of a Hsiao SECDED code
defined in ``dor_recovery_pkg``. Its first 32 columns are the TCM's, so a CSR word with its
check bits is a TCM codeword. Columns 32 to 34 are the three weight-3 codes the TCM leaves
free (0x07, 0x0B, 0x70), and columns 35 to 41 are weight-5 codes. Because every column has odd
weight, the XOR of all bits of an entry equals the parity of its syndrome. It is zero for a good
entry and one for any single error, so the per-cycle whole-copy check stays a plain XOR per
entry, as it was with parity. Like parity it misses two errors in one entry.

Check bits are computed only from data that comes from outside the copies. They are copied
with their data everywhere else:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Write
     - Data
     - Check bits
   * - Verified retire, destination register
     - ``vret_i.wdata``
     - encoded from ``vret_i.wdata``
   * - Verified retire, PC entry
     - next PC, tag + 1
     - encoded from the same
   * - Serializing retire, CSR words
     - ``csr_i``
     - encoded from ``csr_i``
   * - Count step, CSR words 0 and 1 (``minstret``)
     - voted count + 1
     - encoded from the same
   * - Commit, every entry the bundle does not write
     - verified copy
     - copied
   * - Rollback reload of the verified copy
     - checkpoint
     - copied
   * - Repair of a checkpoint entry
     - corrected word
     - corrected check bits

The verified copy keeps ``minstret`` in a triplicated register (``u_vcopy_count``). A voter with
two stable inputs does not glitch, so the count step may sit between the copies, and the
checkpoint's count words are encoded from the voted count (+ 1 at a commit whose bundle makes a
count step). The other 16 CSR words, the registers and the PC entry are single flops with their
check bits.

The epoch checkpoint corrects itself. Each cycle the lowest odd entry of its XOR vector is
registered (``repair_entry_q``). In the next cycle that entry is read through a 50:1 multiplexer
and decoded, and a single error in a data or check bit is written back. We register the pick so
that the decoder only sees an entry that has been stable for a whole cycle, because a decode in
the cycle of an upset can settle on a wrong check bit and turn one upset into two. A single
upset is thus corrected at the end of the second cycle after it becomes visible, and
``ERR_CKPT_WALK`` reports it with detail 0x0001_0000 plus the entry. An entry is repaired at most
once per checkpoint. An entry that is odd again after its own repair (a stuck flop), or whose
syndrome is even or names no bit, marks the checkpoint lost (``ckpt_lost``), and the first loss
raises ``ERR_CKPT_WALK`` with 0x0002_0000 plus the entry. A commit wins over a repair write in
the same cycle, but the event is still raised because the upset was real. When a correction and
a loss fall in the same cycle, only the loss is reported.

The walker decodes one entry of each copy per cycle, so it goes round both copies every 50
cycles. It finds what the XOR cannot see. Any nonzero syndrome in the verified copy sets its bad
flag (see below). A nonzero even syndrome in the checkpoint is decoded again in the next cycle,
with the walker held on the entry, because the first decode may have caught a single upset
halfway through the syndrome tree. Only if the second decode is also even and nonzero is the
checkpoint lost, with detail 0x0002_0000 plus the entry. ``ckpt_lost`` is triplicated. It
drives ``ckpt_close_req_o``, makes the checkpoint's restore check fail and is cleared by the
next commit.

The verified copy is not corrected in place, because a correction would race with verified
retires that write the same entry. A bad verified copy ends in one rollback, which finds a
correctable checkpoint.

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
verified. A CSR difference raises ``ERR_LOCKSTEP`` in the cycle after it appears, with the
PC of the main core's delayed retire of that cycle as the detail. For a difference at a
serializing retire this is the PC of that instruction.

When the CSR states agree and nothing above holds it low, ``csr_ok_o`` is high. It is low
while the checker is held in reset. It rises at the latest in the cycle after the checker
leaves reset, and in the cycle after the checker restarts following a flag or a mismatch.

The hold from a flag is different, because older instructions are still verified during it
(the retry waits for them). A commit that falls due in that window is taken after the restart,
when the verified copy may already be past the epoch end. The epoch unit then commits at the
newest verified tag (*Epoch unit*, "Epochs"), so the checkpoint always takes the
verified copy as of the commit tag and ``CommitAligned`` holds.

A bad verified copy and the commit
----------------------------------

An upset of the verified copy should not reach the epoch checkpoint, because the commit would
overwrite the older good copy. The walker alone is too slow for this: it visits an entry once in
50 cycles, and commits come every 100 to 200 cycles, so an upset just behind the walker often
meets a commit first. We therefore check the whole verified copy combinationally every cycle,
and the epoch unit commits only while ``vcopy_ok_o`` is high.

A commit that has been refused for the copy must stay refused until a rollback. If it went ahead
once the program had written the bad register again, it would take a copy younger than its
epoch. The checkpoint therefore keeps a sticky flag, set when

* a commit is ready (``commit_ready_i``) while the whole-copy check fails,
* the walker finds an entry of the verified copy bad,
* the retry's restore check fails, or
* the whole-copy check fails in the cycle after a rollback's reload, or in the third cycle after
  a retry's restore (when the checker has taken the restore bus).

The flag holds ``vcopy_ok_o`` low and is cleared only when the rollback reloads the copy, or by
the core-complex reset. ``ERR_VCOPY_PARITY`` is raised in the first cycle the flag is set, so one
cycle after the finding, and not again until the reload. The flag and the flag that marks it
reported are triplicated, so an upset of one copy of either changes nothing. The report still
follows the flag itself, so a flag set with a good copy (two upsets of one bit) is reported and
rolled back like a bad copy instead of holding the commits until the watchdog. When the retry's restore check finds the copy bad, the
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
   * - the check after a reload or a retry's restore
     - 0x0008_0000 plus the lowest bad entry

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
path from the copy to the checkpoint's data input. Both copies then hold the upset. Because the
checkpoint copies the check bits instead of encoding them, the upset arrives there as one wrong
bit under unchanged check bits, and the repair corrects it two cycles later. The verified copy
keeps the error until the walker or a ready commit finds it, and one rollback follows. If the
program writes the register again first, the verified copy heals and no rollback is needed.

The top-level tests ``top_latecopy_<build>`` and ``top_latecopy_check_<build>`` plant the
outcome of this race, since the simulator has no delays: right after a commit edge they flip bit
5 of x2, or its check bit 3, in both copies. The checkpoint must report ``ERR_CKPT_WALK``
0x0001_0001 within three cycles. Then either ``ERR_VCOPY_PARITY`` and one rollback follow, or x2
is written again before anything finds it and no rollback follows. There must be no core reset,
and the wheel and AHB streams must equal those of the fault-free run.

For example, the commit at cycle *c* takes x2 with bit 5 flipped late. In *c* + 1 both copies
fail their XOR, so ``vcopy_ok_o`` is low and the pick takes entry 1. In *c* + 2 the corrector
writes x2 back, and ``ERR_CKPT_WALK`` 0x0001_0001 is raised in *c* + 3. The walker reaches entry
1 of the verified copy within 50 cycles (or a ready commit finds the copy first), and
``ERR_VCOPY_PARITY`` starts the rollback, whose restore passes its check.

Retry
-----

A retry runs in these steps:

#. A flag from either core, or a request mismatch that resolved as a flag (see Request
   mismatch), appears on ``flag_o`` with the flagged tag and ``flag_pc_o``. From that tag on, the comparator
   neither verifies nor compares, and the CSR, fetch and control compares stop.
#. The retry sequencer pulses ``flush_o`` in the next cycle and reports ``ERR_RESIDUE``
   (detail: the PC).
#. It waits until the verified stream has reached the tag before the flagged one, the
   loads are idle and the flush has passed the delay line. Loads from AHB memory are not
   counted (*Epoch unit*, "AHB memory loads at a rewind"), so the wait is the same behind a
   slow AHB read as without one. If the checker flags an older tag meanwhile, the retry moves
   to it. After 16 cycles the wait ends with ``ERR_RETRY_LIMIT``.
#. One cycle checks the whole verified copy, and ``rewind_o`` (``rollback`` low, ``tag`` the
   flagged tag) is pulsed in it.
#. One cycle lets the epoch unit answer any device load or AHB memory load that the rewind
   voided. The answer must reach the flushed core before the restore clears the core's
   response queue, or it would be taken as the data of the first load after the restart. The
   copy is checked again, and a failure in either cycle counts.
#. ``restore_o.valid`` is pulsed, unless the check failed, in which case the
   sequencer reports ``ERR_VCOPY_PARITY`` (unless the copy was already reported) and stops and
   the safety manager rolls back. The restore data stays still for three cycles.
#. ``restart_o`` is pulsed in the next cycle. Compares resume with it.

The main core's restore reaches the checker two cycles later through the delay line,
while the data is still held. An upset of the verified copy after the check but before the
restore reaches both cores. The first verified retire would write over it, so the whole-copy
check is sampled once more in the cycle after the checker's load, and a failure there sets the
bad flag. The retry's restore bus carries no check bits, so an upset of a verified-copy check bit
alone also costs a rollback. A third flag on the same tag before that tag is verified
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
the main core's address). While the mismatch is held no request at or after its tag is
matched, and the tag and every younger one stay unverified, so the epoch holding it cannot
commit. Older instructions are verified as usual.

The 64 cycles are counted only while every instruction older than the held tag is verified.
Until then an older flag, which settles the hold, can still come, and an older load may wait
for the bus far longer than 64 cycles.

A data mismatch in which both requests are valid with the same tag, write bit and size, and
exactly one has ``addr_ok`` low, is explained by that core's failed address check. The
addresses, strobes and write data may differ. We do not wait for the flagged retire, because
a device read that is never matched never retires and an AHB load retires only when the bus
answers. Instead, in the first cycle in which every older instruction is verified, the
comparator raises the flag itself on ``flag_o`` with the request's tag, and the retry follows
as for any flag. We wait for the older instructions because the retry flushes the main core at
once. ``flag_pc_o`` then carries the next PC of the last verified retire, which is the PC of
the held instruction, so ``ERR_RESIDUE`` has the same detail as for a flagged retire. A flagged
retire of the same tag in the same cycle takes precedence, and once either has been raised the
suppression hides the other, so one upset is logged once. Any other mismatch that joins an
explained one makes it an ordinary hold.

For example, the checker's base register of a FIFO read at 0x8000_1000 has a residue upset.
The checker's load (tag 40) carries ``addr_ok`` low, the main core's does not, and the main
core's read waits in the data router for a match. The compare holds the mismatch. Two cycles
after the checker retires tag 39, ``flag_o`` shows tag 40 with the load's PC, the retry
rewinds the unmatched read, and the FIFO is never read by it. When the main core's address
check fails instead, the data router voids its read without a match, as described in *Epoch
unit*.

A fetch mismatch has no tag of its own, so it is held with the next issue tag of the two
cores (the older one), each taken in the cycle of its own fetch. Every instruction built from
the word of that fetch issues later and gets this tag or a younger one. This matters because
requests older than the tag are still matched, and an older device read that was never
matched would otherwise keep the hold waiting. The hold then works as for a data request,
except that any flag settles it. A fetch request carries no address check. A wrong fetch
address that a residue check finds comes from a jump whose target or base failed, and the
jump's flagged retire settles the hold. For example, when the main core's fetch address is
upset and it fetches the word at 0x0088 in place of 0x0288, the checker receives the same
wrong word through the delay line, so both cores retire the same wrong instructions. They
match, but the first of them is at or after the held tag and raises ``ERR_LOCKSTEP``
instead of being verified.

A second request mismatch while one is held joins it, and the older tag is kept. A data
mismatch that joins a fetch mismatch is settled only by a flag at or before its tag.

The core must still retire an instruction whose request had ``addr_ok`` low, flagged, and
the data router answers a device read with ``addr_ok`` low without a match. In the small build
that retire is the only flag of such a request.

Rollback
--------

``rollback_req_i`` starts a rollback only while ``ckpt_valid_i`` is high. Otherwise
nothing happens and the safety manager escalates to a core reset. The sequencer runs these
states:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Action
   * - WAIT
     - Flushes in the first cycle, then waits for ``loads_idle_i`` (TCM loads and device reads
       that passed their gate, never AHB memory loads), for at least three cycles and until no
       checkpoint repair is pending. With the checkpoint lost it does not wait for the repair.
   * - CHECK
     - Pulses ``rewind_o`` with ``rollback`` high and the checkpoint's next tag, and checks the
       whole checkpoint
   * - SETTLE
     - Lets the epoch unit answer a voided device or AHB memory load, as in the retry, and
       checks again. The registered check is sticky over both cycles.
   * - RESTORE
     - Pulses ``restore_o.valid`` with the checkpoint and reloads the verified copy from it
   * - RESTART, HOLD
     - Pulses ``restart_o``, then ``rollback_done_o``

When the check failed, RESTORE issues no restore. With the checkpoint lost it raises
``ERR_CKPT_RESTORE`` with the checkpoint tag. Otherwise it returns to WAIT, where the repair
finishes, and the rewind is pulsed again from CHECK with the repaired tag. WAIT starts its count
from zero each time it is entered. A second rewind is harmless, because every register that the
first one set is set again from the same tag. The one thing a rewind adds to rather than sets is
the dead flag on the AHB reads that it voids, and a second rewind only marks those reads again.
It never clears a flag, so a read voided by the first rewind and still on the bus stays owed and
its answer is still dropped.

A device read that passed its gate before the rollback is never cancelled, so WAIT waits for its
answer or its timeout, and the read is logged for the replay as usual. The safety manager keeps
every other device load at its gate from the rollback-class error on (*Epoch unit*, "Device
loads"), so only reads that left earlier are waited for. Such a read can sit behind at most four
AHB transfers (the data phase, the address phase, the skid buffer and one store offer held on the
router's port), and every data phase ends within ``AHB_TIMEOUT`` cycles. Its answer therefore
comes within five data phases of the flush. For example, with ``AHB_TIMEOUT`` at 1,000 and a
device that holds each read for 600 cycles, a rollback 10 cycles into the read's data phase waits
about 590 cycles, then rewinds, and the re-executed load takes the logged value.

WAIT ends in ``ERR_CKPT_RESTORE`` in two cases. With the loads busy it gives up after
255 + 5 x T cycles, where T is ``AHB_TIMEOUT`` or 65,536 when the timeout is off, and the
detail is all ones. At the reset value of 256 that is 1,535 cycles. With the loads idle and a
repair still pending it gives up once it has lasted 255 cycles, and the detail is 0x0004_0000
plus the checkpoint tag. The limit is read from the live register each cycle and compared with
"at least", so a lower value written during the wait ends it at once. The busy case needs a
subordinate that holds a data phase past its timeout (the manager then lets transfers finish
silently, and a read not yet taken waits for them), a transfer longer than 65,536 cycles with
the timeout off, or a TCM that never answers. A hung AHB memory subordinate with no timeout set
does not end here, because AHB memory loads are not waited for. The rollback goes ahead, the
re-executed program waits for the owed read, and the watchdog ends the run.

A whole rollback, from its request to ``rollback_done_o``, takes at most 5 x T + 518 cycles:
the first WAIT, the three cycles to RESTORE, a second WAIT of at most 255 cycles after a failed
check, and the last steps. The safety manager's time-out of 2,048 + 5 x T cycles lies above it
(*Safety manager*, "Escalation ladder").

The repair is held off from the cycle in which a restore goes out until ``rollback_done_o``.
The main core, the reload and the checker read the bus at different edges, and the data must
not change under them. A RESTORE that issues no restore holds nothing.

An upset of the checkpoint late in SETTLE or in the RESTORE cycle is missed by the check and
reaches the main core and the reloaded verified copy. The verified copy is sampled in the next
cycle, before any verified retire can write it. The failing sample sets the bad flag, which is
reported when the rollback ends, and the second rollback (within the budget of two per
checkpoint) restores the repaired checkpoint. An upset in the two cycles after the restore
reaches only the checker, and the compare finds it.

.. list-table:: Added cycles, detection to resumed commit
   :header-rows: 1
   :widths: 50 15 35

   * - Case
     - Added cycles
     - Detection to resumed commit
   * - Clean checkpoint
     - 0
     - 187 median, 238 worst (*Fault report*)
   * - Checkpoint upset during WAIT
     - at most 4
     - at most 242
   * - Checkpoint upset in CHECK or SETTLE (back to WAIT)
     - 7
     - at most 245
   * - Late upset at a commit (counted from the first event, ``ERR_CKPT_WALK``)
     - up to 50 (the walker's round)
     - at most about 288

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
   * - Single error in the epoch checkpoint
     - The first one of an entry after a commit is corrected two cycles after it shows, with one
       ``ERR_CKPT_WALK`` (log class) and no close. A second one in the same entry before the
       next commit loses the checkpoint, as below.
   * - Commit in the cycle the repair picks an entry
     - The repair decodes the fresh entry and finds nothing. No write and no report.
   * - Commit in the cycle of a repair write
     - The commit wins and the write is dropped. The event is raised.
   * - Repair pending at the restore
     - The rollback waits in WAIT, or returns there from RESTORE.
   * - Walker or repair finds the epoch checkpoint uncorrectable
     - ``ERR_CKPT_WALK`` with 0x0002_0000 plus the entry, and ``ckpt_close_req_o`` until the next
       commit rewrites the copy. A rollback before that commit fails at once.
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
     - halt, quiet, CSR-equal, settle count, suppression after a flag, match and flag events,
       valid bit of ``ERR_LOCKSTEP``, held request and signature differences, armed comparator
       fault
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
     - state, wait count (19 bits), valid bit of ``ERR_CKPT_RESTORE``
     - Triplicated (``u_state``, ``u_wait``, ``u_restore_valid``)
   * - ``dor_checkpoint``
     - registered source check of the restore, lost checkpoint, valid bit of ``ERR_CKPT_WALK``,
       verified ``minstret``, bad verified copy and its report flag
     - Triplicated (``u_src_bad``, ``u_ckpt_lost``, ``u_walk_valid``, ``u_vcopy_count``,
       ``u_vcopy_bad``, ``u_reported``)
   * - ``dor_checkpoint``
     - both copies (``vcopy_q``, ``ckpt_q``)
     - SECDED per entry (``regs_check``, ``pc_check``, ``csr_check``)
   * - ``dor_checkpoint``
     - repair pick (``repair_valid_q``, ``repair_entry_q``, ``repair_again_q``), repaired
       entries (``repaired_q``), pending repair (``ckpt_repairing_q``), walker confirm
     - Single. An upset of the pick decodes a clean entry, which writes nothing. A false pending
       repair lengthens WAIT by a cycle, and a false clear is caught by the triplicated source
       check.

The detail words of the error events and the flagged PC are read only with their valid bit and
stay single. So do the tags, wait counts and details of the comparator's held differences, which
are read only while their triplicated valid bit is set, the checkpoint's walker index, whose
upset skips or repeats one entry of the walk, the sample flags after a restore, whose upset only
samples the copy at another time, and the flag that picks the detail of ``ERR_VCOPY_PARITY``.

The comparator's delay lines of the main core's inputs, outputs and signature (``in_q``,
``out_q``, ``sig_q``) and the checker's delayed reset release (``crst_q``) are single too. An
upset there makes the two cores differ, which the compare reports as ``ERR_LOCKSTEP``, and the
rollback reloads both cores from the checkpoint. The rollback re-executes the epoch, replays its
device reads from the log and releases no store before the commit, so no output changes. The
block campaign on fc25151 saw 23 such rollbacks and no difference at the pins. ``crst_q`` drives
the checker's asynchronous reset, so a vote there would put combinational logic on a reset
net, and an upset of it resets the checker for one cycle and ends in the same rollback. That
case was reasoned from the RTL and has no directed test.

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
   * - ``tmr_mismatch_o``
     - logic
     - copies of a triplicated register differ (*System blocks*, "Copy mismatch reports")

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
       bits 4:0 pick a data bit. A checkpoint injection is repaired as an upset is, so a second
       one into the same entry before the next commit loses the checkpoint. An injection into
       the verified copy's count words (32 and 33) flips all three copies of the count, which is
       seen only until the next count step encodes the words again.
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
     - The checkpoint is lost. Asks the epoch unit to close the open epoch.
   * - ``vcopy_ok_o``
     - logic
     - The verified copy passes its whole-copy check and has not been found bad since the last
       reload, so a commit may take it
   * - ``err_*_o``
     - err_event_t
     - ``ERR_RESIDUE``, ``ERR_RETRY_LIMIT``, ``ERR_VCOPY_PARITY``, ``ERR_CKPT_WALK``,
       ``ERR_CKPT_RESTORE``
   * - ``tmr_mismatch_o``
     - logic
     - copies of a triplicated register differ (*System blocks*, "Copy mismatch reports")

The unit has no software-visible registers. Injection comes from the safety manager's
registers.

Timing
------

The restore bus comes straight from the copy registers through one 2:1 multiplexer, so
loading 31 registers of 34 bits and the CSR state takes one cycle. Each copy has its own
whole-copy XOR tree (41, 49 or 39 bits per entry, six XOR levels, and three OR levels). The
restore registers the result of its source in the cycle before the restore. The verified copy's
tree also feeds ``vcopy_ok_o`` without a register, and through the epoch unit it reaches the
commit, the release and the checkpoint's capture select in the same cycle. That path crosses the
top from one unit to the other and back. The capture multiplexer keeps the commit select last,
and the repair multiplexer sits on the hold input ahead of it. The comparator's widest path is an
equality over about 900 bits followed by the tag decisions.

The unit's own latest path runs from the voted count through the count step and the mux of
the verified copy into the checkpoint, at a commit that arrives with its last verified retire.
The count step is written as one AND reduction per bit, so synthesis builds balanced trees
instead of a carry chain through 64 bits. Synthesis of the unit alone (large build) gives 50,774
cells and 4,528 flops, against 38,811 and 3,730 with parity. The worst netlist slack is -0.80 ns
(-1.48 ns with parity), and the layout estimate meets the 15.62 ns clock with 0.46 ns to spare
(0.09 ns with parity). The top has not been synthesized with this change.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``lockstep``
     - Identical cores, four cycles without a retire whose other fields differ between the
       cores (alone and while a request mismatch is held), planted differences in retire data,
       retire valid and fetch address, a flag in either core followed by a restart, a request
       mismatch followed by a flagged and by an unflagged retire, a CSR difference at a
       serializing retire (cycle and detail), comparator injection, an
       upset of the verified retire's next PC and valid bit (withheld, one mismatch), the same
       upset while halted (no second mismatch), and every bit of one control copy flipped in
       eight cycles (outputs equal to the run without an upset). In every run ``csr_ok_o`` is
       checked cycle by cycle against the rules of "CSR compare and the commit"
   * - ``lockstep_small``
     - The same testbench without a checker: clean run with and without the four cycles
       without a retire, a main-core flag, an upset of the
       verified retire's next PC (withheld and flagged at its tag), and one control copy
       flipped as above
   * - ``recovery``
     - Retry against a reference register and ``minstret`` model, the third flag, rollback and
       a retry after it, three flags on one instruction then a rollback and one more flag
       (retried), an upset CSR word of the verified copy that must survive count steps until the
       walker, rollback during a retry, rollback without a checkpoint, walker findings in both
       copies, checkpoint upsets corrected in two cycles (data and check bits of every entry
       class, no close), a checkpoint upset just before a rollback, a commit held over a bad
       verified copy (one report, held after the entry is written again, free after the
       reload), one report when the retry or the walker finds the copy first, ``minstret``
       restored after a late commit, a serializing commit and a count-step commit and across a
       carry, a commit in the repair's pick and write cycles, a checkpoint upset in WAIT, CHECK
       (tag bit, two rewinds) and SETTLE (two rewinds), in the restore cycle (sampled after the
       reload, reported after ``rollback_done_o``, repaired after it, then a second rollback)
       and in the two cycles after it, a verified-copy upset in a retry's restore cycle, two bits
       in one entry of each copy, a transient even syndrome at the walker (no loss), a stuck
       checkpoint bit (one correction, then lost, and the rollback fails at once with the tag),
       a repair that never finishes (detail 0x0004_0000 plus the tag), and every bit of one copy
       of each triplicated register flipped while a rollback or a retry waits, with the outputs
       compared cycle by cycle with the run without an upset

Each runs with ``make test-NAME``.

The top-level tests ``top_ckpt_restore_<build>``, ``top_ckpt_rewind_<build>`` and
``top_dr11_ckpt_<build>`` check the checkpoint with the whole system and the reference model.
``top_ckpt_restore`` injects a checkpoint bit by software before a rollback (corrected, the
restore goes ahead) and then plants two bits of the entry just ahead of the walker while a
rollback waits (lost, ``ERR_CKPT_RESTORE`` with the tag, core reset). ``top_ckpt_rewind`` flips a
tag bit in the check cycle (the rewind is repeated) and a PC bit and a tag bit in the restore
cycle (``ERR_VCOPY_PARITY`` 0x0008_001F and a second rollback). ``top_dr11_ckpt`` injects every
CSR word of the checkpoint and expects its correction within three cycles, with no close.

The top-level tests ``top_hardrec_*`` plant one upset of a protected register during the short
control law, with the testbench's flop list in the large build and a force of the named register
in the small build, and compare the wheel frames, the AHB writes and the verified stream with the
fault-free run and the reference model. An upset of one triplicated copy must raise no error
event, and an upset of the verified retire must end in a rewind. Some of them start a rollback
or a retry first, so that the sequencer is busy when the upset comes.

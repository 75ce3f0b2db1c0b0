Safety manager
==============

The safety manager (``dor_safety_unit``) takes the error events of every unit, classifies them,
logs them and climbs the escalation ladder: retry, rollback, core reset with reboot from the
ITCM, and safe mode. It also holds the windowed watchdog, the control-cycle deadline monitor and
the fault-injection registers. It runs on the synchronized power-on reset only, so the log, the
counters and the configuration survive the core resets that it orders.

Operation
---------

Every source in ``err_src_e`` has one ``err_event_t`` input, and any number of them can be valid
in one cycle. In the cycle an event arrives we look up its class, set its sticky bit and count
it. The highest class of all events of that cycle goes to the ladder one cycle later. Each event
is also copied into a holding register of its own source, and from there one event a cycle is
written to the fault log, lowest source number first. A burst of all sources is therefore logged
in source order over the following cycles, each entry with the time at which it arrived.

Classes
~~~~~~~

Each source has a hardwired minimum class (``err_min_class()``). Software can raise a source's
class through its ``CLASS`` register and can lower it again, but never below the minimum: a
write of a lower value leaves the minimum, and a value above 4 is taken as 4 (safe). For example,
writing 1 to ``CLASS[ERR_LOCKSTEP]`` reads back 2, and writing 2 to ``CLASS[ERR_TCM_CE]`` makes a
corrected TCM error start a rollback.

.. list-table::
   :header-rows: 1

   * - Class
     - Value
     - Sources at reset
   * - Log
     - 0
     - ``ERR_CKPT_WALK``, ``ERR_TCM_CE``, ``ERR_SCRUB_UE``, ``ERR_DEADLINE``, ``ERR_AHB_STORE``,
       ``ERR_AHB_TIMEOUT``, ``ERR_STORE_DROP``, ``ERR_ACT_CHECK``, ``ERR_INJECT``,
       ``ERR_TMR_STUCK``
   * - Retry
     - 1
     - ``ERR_RESIDUE``
   * - Rollback
     - 2
     - ``ERR_RETRY_LIMIT``, ``ERR_LOCKSTEP``, ``ERR_VCOPY_PARITY``, ``ERR_ITCM_UE_FETCH``,
       ``ERR_DTCM_UE_LOAD``, ``ERR_SB_UNCOMMIT``
   * - Reset
     - 3
     - ``ERR_CKPT_RESTORE``, ``ERR_REPLAY_DIV``, ``ERR_LOG_PARITY``, ``ERR_SB_COMMIT``,
       ``ERR_WDOG``, ``ERR_ROLLBACK_FAIL``
   * - Safe
     - 4
     - none

Escalation ladder
~~~~~~~~~~~~~~~~~

The ladder (``dor_escalation``) acts on the highest class of each cycle. Log and retry classes
only log, because the retry itself is done by the recovery unit. ``IRQ_ENABLE`` only decides
which sticky bits raise ``irq_o``. It changes neither the class of an event nor what the ladder
does, so a retry limit after residue flags rolls back whether or not ``ERR_RESIDUE`` raises the
interrupt. The core takes no interrupt while the retry count of an instruction is held or
while the rollback budget is in use (*System blocks*, "Interrupt controller"), so the commit
that returns the budget to zero is always the program's own and the interrupt never keeps a
stuck unit off the ladder. ``irq_hold_o`` gives the budget condition to the interrupt mask, and
``rollback_pending_o`` (a rollback-class error taken in this cycle, or the ladder in ROLLBACK)
tells the epoch unit that a commit must not switch checkpointing (*Epoch unit*, "Epochs").
``device_hold_o`` keeps device loads at their gate (*Epoch unit*, "Device loads"). It is high
while the ladder takes a rollback-class, reset-class or safe-class error, while the valid bit of
``ERR_ROLLBACK_FAIL`` is set, and in every state but running, so it spans the two cycles in
which ``ERR_ROLLBACK_FAIL`` comes back through classification.

A rollback returns to the epoch checkpoint, and the ladder allows two rollbacks to the same
checkpoint. It keeps a rollback count (0, 1 or 2) that goes up by one at every rollback it
starts and returns to 0 at the first epoch commit seen while no rollback is under way. A third
rollback-class error before such a commit finds the budget spent and raises
``ERR_ROLLBACK_FAIL``. Commits that arrive while a rollback is under way belong to the discarded
epochs and leave the count alone, and so does a commit in the cycle in which the ladder takes a
rollback-class error, as if it had arrived during the rollback.

A rollback-class error while a rollback is under way does not fail at once. With budget left
it is remembered in a pending flag, and the next rollback is requested in the cycle after
``rollback_done_i``. It counts against the budget like any other. Several errors during one
rollback give one pending rollback. An error in the cycle of ``rollback_done_i`` is taken as
pending too.

.. list-table::
   :header-rows: 1

   * - Class of the event
     - Ladder state
     - Action
   * - Rollback
     - running, checkpoint valid, count below 2
     - ``rollback_req_o`` for one cycle, count plus one, state ROLLBACK until
       ``rollback_done_i``
   * - Rollback
     - running, ``ckpt_valid_i`` low or count 2
     - ``ERR_ROLLBACK_FAIL`` is raised (reset class), which resets the core
   * - Rollback
     - ROLLBACK, count below 2
     - pending flag set
   * - Rollback
     - ROLLBACK, count 2
     - ``ERR_ROLLBACK_FAIL``, state running
   * - none
     - ROLLBACK, ``rollback_done_i`` with the pending flag set
     - ``rollback_req_o`` in the next cycle, count plus one, flag cleared, state stays
       ROLLBACK
   * - Reset
     - running or ROLLBACK, outside the reboot window
     - core reset: DRAIN, then HOLD, then release
   * - Reset
     - running or ROLLBACK, inside the reboot window
     - safe mode
   * - Reset
     - DRAIN or HOLD (a core reset is pending)
     - safe mode
   * - Safe
     - any
     - safe mode
   * - Rollback
     - DRAIN, HOLD or SAFE
     - logged only, the reset covers it

The ladder takes an event in the cycle after it arrives on ``err_i`` (the classification
stage), and the rules where events meet are stated for that cycle. It takes the highest class of
the events of one cycle, so two rollback-class events that arrive together cost one rollback.

.. list-table::
   :header-rows: 1

   * - Events in the cycle the ladder takes a rollback-class error
     - Outcome
   * - ``commit_i`` while running
     - the commit does not count; the error is judged by the count before it
   * - ``rollback_done_i``, count below 2
     - the next rollback is requested at once (``rollback_req_o`` high after that edge), count
       plus one
   * - ``rollback_done_i``, count 2
     - ``ERR_ROLLBACK_FAIL`` (budget spent)
   * - the rollback's time-out (see below)
     - ``ERR_ROLLBACK_FAIL`` (budget spent if the count is 2, else timeout), flag dropped
   * - a reset-class or safe-class error
     - the higher class acts, the flag is dropped

``ERR_ROLLBACK_FAIL`` is raised by the ladder itself and comes back through classification, so
its own class decides what follows (reset, or safe mode if software raised it). Its detail tells
why: bit 0 no valid checkpoint, bit 1 the rollback budget is spent (two rollbacks since the last
commit), bit 2 the rollback did not complete within its time-out of 2,048 + 5 x T cycles after
the request, where T is ``AHB_TIMEOUT`` or 65,536 when the timeout is off. The five data phases
are the longest wait for a device read that left before the rollback, and the recovery unit's
own limits always end a rollback first (*Lockstep comparator and recovery*, "Rollback"). At the
reset value of ``AHB_TIMEOUT`` the time-out is 3,328 cycles, and with the timeout off it is
329,728. A rollback that cannot restore is reported by the recovery unit as ``ERR_CKPT_RESTORE``
(reset class) and never counts as a rollback. Its detail is the checkpoint tag when the
checkpoint is lost (two or more errors in one entry), 0x0004_0000 plus the tag when a
checkpoint repair did not finish within 255 cycles of idle loads, and all ones when the loads
stayed busy for 255 + 5 x T cycles. The first single error of a checkpoint entry after a commit
does not reach the restore, because the recovery unit corrects it in place and reports it as
``ERR_CKPT_WALK`` (log class) with detail 0x0001_0000 plus the entry. A second one in the same
entry before the next commit, like an error that cannot be corrected, loses the checkpoint and
is reported as ``ERR_CKPT_WALK`` with 0x0002_0000 plus the entry. A lost checkpoint closes the
open epoch and refuses restores until the next commit (*Lockstep comparator and recovery*,
"Normal operation"). Two flips of entry 11, 600 cycles apart while the core sleeps in ``wfi``,
thus give 0x0001_000B and then 0x0002_000B. A rollback that times out, a failed restore and a
reset-class error drop the pending flag. The count and the flag return to 0 when a core reset or
the keyed release lets the core complex run again.

For example, a latent register upset is found at the next control step and rolled back
(count 1), and a second upset is found 50 cycles after the restart, before the first commit.
The ladder rolls back once more (count 2), and the first commit after that restart clears the
count. Had a third error come before that commit, ``ERR_ROLLBACK_FAIL`` would have reset the
core complex.

A stuck arithmetic unit (use case 3) climbs the whole ladder. The flagged instruction is retried
twice and its third flag raises ``ERR_RETRY_LIMIT``. The rollback clears the retry count, so the
same happens twice more, and the third ``ERR_RETRY_LIMIT`` finds the budget spent. The core
reset reboots from the ITCM, the program meets the fault again inside the reboot window, and
the reset-class error there enters safe mode.

Use case 3 asks for the safe pattern within 2,000 cycles of the first flagged result. The time
is the sum of the ladder's steps, in cycles::

   T = R_before + D + 10 + P + R_after + 4

``R_before`` is the rungs up to ``ERR_ROLLBACK_FAIL``. Each rung takes three executions of the
failing instruction with two retries, the rollback (flush, wait for outstanding loads, restore)
and the re-execution from the checkpoint to the failing instruction, which can be up to the two
unverified epochs (255 instructions). The wait for outstanding loads holds no device read on this
path. Each rollback follows ``ERR_RETRY_LIMIT``, whose retries waited for every older load, and
no younger device load passes its gate while the flagged instruction is unverified. A program
that leaves an AHB device read outstanding when a rollback starts adds up to 5 x ``AHB_TIMEOUT``
cycles to that rung. ``D`` is the drain, from ``ERR_ROLLBACK_FAIL`` to the drop
count. It takes ``DRAIN_BOUND`` + 4 cycles when released stores are still pending at the bound,
and less when the buffer empties first. HOLD and the release take 10 cycles. ``P`` is the
rebooted program's run to the fault and ``R_after`` its own rungs, three when it commits before
it meets the fault, and safe mode follows the last ``ERR_ROLLBACK_FAIL`` 4 cycles later. The
stuck adder bit of ``top_uc3_large`` and ``top_uc3_small`` gives the safe pattern 196 cycles
after the first flag in both builds, with two rollbacks and one core reset.

On the longest path the fault is met late in long epochs and twelve released AHB stores at 200
wait states hold the drain for the whole bound (*Verification*, "Use case 3 at its longest").
Every term but ``D`` is then fixed by the program: ``R_before`` and ``R_after`` are 548 cycles
each in the large build and 552 in the small one, and ``P`` is 343 and 341. The sum is therefore
1,457 + ``DRAIN_BOUND`` cycles in the large build and 1,463 + ``DRAIN_BOUND`` in the small one.
``top_uc3_worst_large`` and ``top_uc3_worst_small`` measure it with ``DRAIN_BOUND`` at its reset
value, and ``make test-top_uc3_worst_<build> UC3_DRAIN_BOUND=N`` has the host program N before
the cores start:

.. list-table:: Use case 3, longest path, against ``DRAIN_BOUND``
   :header-rows: 1

   * - ``DRAIN_BOUND``
     - Safe pattern after the first flag, large build
     - Small build
     - Stores dropped at the core reset
   * - 256 (reset)
     - 1,713
     - 1,719
     - 4
   * - 384
     - 1,841
     - 1,847
     - 4
   * - 512
     - 1,969
     - 1,975
     - 3
   * - 537
     - 1,994
     - 2,000
     - 3
   * - 543
     - 2,000
     - 2,006
     - 3
   * - 768
     - 2,225
     - 2,231
     - 2
   * - 1,024
     - 2,481
     - 2,487
     - 1

The longest path stays within 2,000 cycles up to a ``DRAIN_BOUND`` of 543 in the large build
and 537 in the small one, so 537 is the largest value that holds in both. Software that raises
the bound trades a later safe pattern for fewer dropped stores. Every cycle added to the bound
delays the safe pattern by a cycle whenever a core reset meets a slow drain, and in return the
drain writes more of the committed stores before the reset, so fewer are lost and counted in
``ERR_STORE_DROP``. With stores of 200 wait states each, one store more is saved for about 200
cycles of bound: 1,024 drops one store where 256 drops four, and gives the safe pattern 768
cycles later.

A core reset first waits in DRAIN until ``released_pending_i`` is zero or ``DRAIN_BOUND``
cycles have passed. The ladder then holds ``core_reset_req_o`` for 9 cycles (HOLD) and releases
the core complex, which restarts at the ITCM reset vector. The reboot window
(``REBOOT_WINDOW`` cycles) starts at that release. Safe mode holds ``core_reset_req_o`` and
``safe_mode_o`` high until power-on reset or the keyed release, which also starts the reboot
window. The actuator unit applies the safe pattern in the cycle ``safe_mode_o`` rises.

Released stores are counted in the first cycle ``core_reset_req_o`` is high, which is the first
HOLD cycle or the first cycle of safe mode entered from running, ROLLBACK or DRAIN. If
``released_pending_i`` is not zero then, ``ERR_STORE_DROP`` is logged one cycle later with that
number as detail. The epoch unit releases nothing while the reset is requested and leaves a
store taken in that cycle out of ``released_pending_i``, and the reset takes the store buffer
at the next edge, so the count is exactly the released stores that are never written (*Epoch
unit*, "Store buffer"). We cannot count at the end of DRAIN, because a commit at the edge that
ends DRAIN releases stores that no drain takes before the reset. For example, a drain that
ends with an empty buffer, followed by a commit of four AHB stores at that edge, logs
``ERR_STORE_DROP`` with detail 4. A safe-mode entry skips DRAIN, so every released store still
in the buffer is counted. An entry to safe mode from HOLD adds no count, because the count was
taken when HOLD began. Stores that the AHB manager took before the request are written during
the reset and are not counted (*Buses and register fabric*, "Reset").

Counting clock edges from the one that samples an error, ``rollback_req_o`` and ``safe_mode_o``
are high after the second edge, and ``core_reset_req_o`` after the third when no released store
is waiting. A pending rollback's ``rollback_req_o`` is high after the edge that samples
``rollback_done_i``.

The keyed release takes two writes to ``KEY`` from the host (``REG_SRC_APB``): first
0x5AFE_C0DE, then 0xC0DE_5AFE, both with all four byte strobes. Any other write to ``KEY``
disarms the sequence, and writes from the core side are ignored. Writes to other registers in
between do not disarm it. Outside safe mode the sequence has no effect.

Fault log
~~~~~~~~~

The log (``dor_fault_log``) keeps the last 64 events. Entry *e* is read at 0x800 + 16 *e*, and
``LOG_INDEX`` is the entry that will be written next, so once ``LOG_FILL`` is 64 the oldest
entry is at ``LOG_INDEX``. Each entry carries a sequence number that counts from 0 after power-on
or a clear, which orders the entries across a wrap. Entries at or above ``LOG_FILL`` read as
zero. An event that arrives while its source still has an earlier event waiting for the log is
counted in ``LOG_LOST`` and not logged, but it is still classified, counted and acted on.

Each event's detail word travels with an even parity bit (``err_event_t.parity``, the XOR of the
32 detail bits). The source generates it where it registers the detail, and the collector keeps
it next to the detail all the way into the log. The parity is checked when software reads the
entry. A detail that fails the check reads as it arrived, with the detail-bad flag set, so
software knows not to trust it. The flag changes nothing else: the event is classified, counted
and acted on like any other. Note that the valid bit and the source identifier are not covered,
because the source is the position of the valid bit in the event vector.

Every source generates the parity from the value it loads into its detail register, so an
upset of that register is caught. The TCMs keep the parity of the address in their last
pipeline stage next to the address, and the two TCM merge queues carry it along with each
waiting detail. Only the fixed detail of a verified-copy report whose entry is not known yet
(``ERR_VCOPY_PARITY`` before the walker has found it) takes its parity from a constant.

The collector codes each event in the cycle it arrives as two SECDED codewords (extended
Hamming, which corrects one flipped bit and detects two). The detail word holds the detail and
its parity bit (33 data bits and 7 check bits), and the class word holds the class and the
timestamp (35 data bits and 7 check bits). Both words pass unchanged from the source's holding
register through the write stage into the log, which adds a source word for the source and the
sequence number (21 data bits and 6 check bits), coded from the voted source and sequence
counter when the entry is written. Each kind of word has its own array of 64 words
(``u_source_ram``, ``u_detail_ram`` and ``u_class_ram``). Every array stays below the
synthesis memory limit of 4,096 bits, so all three are built from flops.

Every word is decoded and corrected on the read path, so one upset of a word anywhere between
the arrival of the event and the read leaves the entry reading as the event arrived. The
correction is not written back, because the log is never scrubbed. Two upsets in one word
before it is read therefore give that word's double-error bit in word 3, together with bit 14
of word 0, and the fields of that word are not to be trusted. A double error in the detail word
sets the detail-bad flag as well. The other two words are still corrected, so, for example, an
entry whose class word holds a double error still gives its source, sequence number and detail.

We keep the detail and the class in separate words because a source's detail register can be
upset late in the cycle in which the collector codes its event. The holding register can then
take the new detail with check bits that are partly those of the old one, which can decode as a
double error.
That marks the detail as untrusted, which is what it is, and leaves the class and timestamp
readable.

The decoders sit on the register read path behind the 64-to-1 read multiplexers, in the cycle
of the read, because every register block answers one cycle after its request (*Buses and
register fabric*, "Register fabric"). Synthesis of both tops meets 64 MHz with them. In the
large top the read of a log word, from the data side through the fabric into the SAFETY
response register, is among the latest paths.


.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - 4:0
     - source (``err_src_e``)
   * - 0
     - 10:8
     - class at arrival
   * - 0
     - 14
     - double error: a word of the entry could not be corrected (the OR of word 3, bits 2:0)
   * - 0
     - 15
     - detail bad: the detail fails its parity, or the detail word has a double error
   * - 0
     - 31:16
     - sequence number
   * - 1
     - 31:0
     - detail (PC, address, or as given for the source)
   * - 2
     - 31:0
     - timestamp: ``time_i`` in the cycle the event arrived
   * - 3
     - 0
     - double error in the source word (source and sequence number)
   * - 3
     - 1
     - double error in the detail word (detail and its parity)
   * - 3
     - 2
     - double error in the class word (class and timestamp)
   * - 3
     - 31:3
     - reads as zero

``ERR_LOCKSTEP`` has two sources, the lockstep comparator and the epoch unit's tag-order check,
which share its input. Their details tell the causes apart:

.. list-table:: ``ERR_LOCKSTEP`` detail
   :header-rows: 1

   * - Cause
     - Detail
   * - retire, CSR or control mismatch, a held request or signature difference met by its
       retire, a verified retire that fails its parity
     - PC of the retire
   * - request mismatch held for 64 cycles
     - address of the main core's data or fetch request
   * - signature difference held for 64 cycles
     - 0x3000_0000 plus the low 16 bits of the main core's fetch address
   * - verified retire out of tag order (epoch unit)
     - 0x3100_0000 with the expected tag in bits 21:12 and the received tag in bits 9:0

The last two are unmapped addresses, so only a mismatched request to that range could be
confused with them. The comparator withholds a bundle with a moved tag, so in the large build
the tag-order check stays quiet, and if both sources report in one cycle the comparator's
detail is logged.

``ERR_TMR_STUCK`` (source 22) comes from the system registers, which raise it when a copy of a
triplicated register in some unit no longer follows the vote (*System blocks*, "Copy mismatch
reports"). Its detail has bit *u* set for every unit *u* (``tmr_unit_e``) whose ``TMR_STUCK``
bit was set in that cycle, and zeros above bit 9. Its class is log at reset, so it is logged and
counted like ``ERR_TCM_CE`` and nothing else happens. For example, a stuck copy in the safety
manager's own registers is logged as source 22 with detail 0x0000_0200. The event is raised once
per marked unit, and again only after software has cleared the unit's bit in ``TMR_STUCK``.

Watchdog
~~~~~~~~

The watchdog (``dor_wdog``) counts cycles from the last kick while ``WDOG_CTRL.ENABLE`` is set
and the core complex is not held in reset. A kick is a write of 0x4B1C_4B1C to ``WDOG_KICK``.
It is good when the count is at least ``WDOG_WINDOW`` and below ``WDOG_TIMEOUT``. An early kick,
a kick with another value, and a count that reaches ``WDOG_TIMEOUT`` each raise ``ERR_WDOG`` and
restart the count. The event detail holds the cause in bits 31:30 (1 early, 2 late, 3 wrong key)
and the count in bits 29:0. Because the count is held at zero during a core reset, a rebooted
program gets a full timeout before its first kick. The program cannot kick during a rollback,
which can last 5 x ``AHB_TIMEOUT`` + 518 cycles when it waits for a slow device read, so software
that enables the watchdog must leave that much room in ``WDOG_TIMEOUT`` or accept a core reset in
that case.

In the small build there is no lockstep comparator, so upsets in the control logic of the core
are caught only when they stop the program from kicking the watchdog. ``STATUS.WDOG_ONLY`` reads
1 in that build to record this in the fault report. An upset of the core's tag register is the
exception: the epoch unit sees the verified tags leave their order and raises ``ERR_LOCKSTEP``
(*Epoch unit*, section "Tag order").

Deadline monitor
~~~~~~~~~~~~~~~~

Software writes 1 to ``DL_DONE`` when it has finished a control cycle. With ``DL_CTRL.ENABLE``
set, a control tick that arrives before the report of the period raises ``ERR_DEADLINE`` (detail:
the number of misses so far). A report in the same cycle as the tick counts for the period that
ends. Checking starts at the first report after enabling and after every core reset, so a
rebooting program is not blamed for the periods it spends starting up.

Fault injection
~~~~~~~~~~~~~~~

With ``INJ_ENABLE`` set, a write of 1 to ``INJ_FIRE`` sends one single-cycle request on
``inj_o`` to the target chosen in ``INJ_SEL``. A write to ``INJ_EVENT`` raises ``ERR_INJECT``
with the written value as detail, which tests the log and the ladder from software. Both need
``INJ_ENABLE``: without it a write to ``INJ_FIRE`` or ``INJ_EVENT`` has no effect.

.. list-table::
   :header-rows: 1

   * - ``INJ_SEL.TARGET``
     - Target
     - Fields used
   * - 0
     - main core result or register (``inj_o.core_main``)
     - UNIT, BIT, INDEX (register for ``INJ_REGFILE``)
   * - 1
     - checker core (``inj_o.core_checker``)
     - UNIT, BIT, INDEX
   * - 2
     - comparator input
     - BIT
   * - 3, 4
     - next ITCM or DTCM write
     - BIT
   * - 5
     - checkpoint entry (the first epoch-checkpoint flip of an entry after a commit is corrected
       in place and gives ``ERR_CKPT_WALK`` with 0x0001_0000 plus the entry, and a second one
       before the next commit loses the checkpoint with 0x0002_0000 plus the entry)
     - INDEX (entry), BIT
   * - 6
     - sensor frame
     - INDEX (channel, bits 2:0), BIT

Lock
~~~~

Writing 1 to ``LOCK`` locks the class registers, ``DRAIN_BOUND``, ``REBOOT_WINDOW``, the three
watchdog configuration registers and ``INJ_ENABLE`` until power-on reset. Writes to them are
then ignored without an error response. The lock cannot be cleared by software. Kicks, reports,
log clears and the keyed release keep working.

Upsets
~~~~~~

Nothing compares the safety manager with a second copy, so every flop whose upset could move the
ladder, raise an event that the ladder answers, or change an output is triplicated
(``dor_tmr_reg``). Each copy loads the majority of the three every cycle, so an upset copy is
outvoted at once and rewritten at the next edge, and no event is raised. The event details
stay single at their sources, because each travels with its parity bit, which is checked when
the entry is read. A detail upset before the collector codes the event is therefore logged with
the detail-bad flag and changes nothing else.

The copies still tell on themselves. Every triplicated register of the block reports its copy
mismatches to the system registers as unit 9 (*System blocks*, "Copy mismatch reports"). A
transient upset only adds one to ``SYS.TMR_CORRECTIONS``, while a copy that has stopped
following the vote sets bit 9 of ``SYS.TMR_STUCK`` and raises ``ERR_TMR_STUCK``, so a lasting
fault is logged before a second fault in the same register can change its value. The same
holds for the triplicated registers of every other unit.

Use case 3 asks for an exact fault log, so the log's own control state is triplicated as well,
although no action follows from it, and its contents are coded. Without the vote a single upset
of the write index moves every later entry and leaves the entries below ``LOG_FILL``
unwritten, and an upset of a holding register's valid bit drops an event or logs a stale one.

.. list-table::
   :header-rows: 1

   * - Group
     - Bits per copy
     - An upset of a single flop would
   * - ladder state, reboot-window, drain, hold and rollback timers, the valid bits of
       ``rollback_req_o``, ``core_reset_start_o``, ``ERR_ROLLBACK_FAIL`` and
       ``ERR_STORE_DROP``, the flag of the first cycle of a reset request
     - 72
     - enter safe mode, start a rollback or a core reset, end a hold early, open the reboot
       window, or log a wrong drop count
   * - rollback count and pending flag
     - 3
     - add a rollback or cost a needless core reset
   * - class event (valid bit and class)
     - 4
     - start a rollback or a core reset that no error asked for
   * - sticky bits
     - 23
     - raise ``irq_o``
   * - fault summary and interrupt
     - 2
     - raise ``fault_o`` or ``irq_o``
   * - watchdog count and ``ERR_WDOG`` valid bit
     - 33
     - expire the watchdog early or late, which ends in a core reset
   * - deadline monitor: armed, reported and ``ERR_DEADLINE`` valid bit
     - 3
     - raise ``ERR_DEADLINE``, whose class software may set to rollback or above
   * - fault log: write index, fill, wraps, lost count and sequence number
     - 93
     - write later entries to the wrong place, hide or expose entries, or misnumber or miscount
       them
   * - collector: holding valid bits, write-stage valid bit and source, and the lost count of
       the cycle
     - 34
     - drop an event from the log, log a stale one, log it under another source, or miscount
       ``LOG_LOST``
   * - injector: the request register of ``inj_o`` and the valid bit of ``ERR_INJECT``
     - 75
     - plant a flip in a core, a TCM, the checkpoint or a sensor frame, or raise ``ERR_INJECT``,
       while injection is on

The settings are triplicated as described under Registers. The contents of the fault log are
the SECDED words of the section Fault log, in these registers:

.. list-table::
   :header-rows: 1

   * - Word
     - Registers
     - Bits
   * - detail word
     - ``u_collect.held_detail_word_q`` (one per source), ``u_collect.log_detail_word_q``,
       ``u_log.u_detail_ram.mem_q`` (64 words)
     - 40 each
   * - class word
     - ``u_collect.held_class_word_q`` (one per source), ``u_collect.log_class_word_q``,
       ``u_log.u_class_ram.mem_q`` (64 words)
     - 42 each
   * - source word
     - ``u_log.u_source_ram.mem_q`` (64 words)
     - 27 each

One upset of any of them is corrected when the entry is read and changes nothing that software
sees. The held class and the class in the write stage do not choose the response, because the
ladder acts on the class event of the arrival cycle, which is triplicated, so they need no vote.
The fault log is therefore exact as long as no word takes two upsets before it is read. Two
upsets in one word give that word's double-error flag instead, and the rest of the entry, the
entries around it, the fill, the index and the sequence numbers are not affected.

The remaining single flops only change what software reads: the per-source counters and the
deadline monitor's counters.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock and synchronized power-on reset
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - SAFETY register block, response one cycle after the request
   * - ``err_i``
     - in
     - ``err_event_t [NumErrSrc]``
     - error events indexed by source; ``ERR_WDOG``, ``ERR_DEADLINE``, ``ERR_INJECT``,
       ``ERR_ROLLBACK_FAIL`` and ``ERR_STORE_DROP`` are raised inside and must be tied low.
       ``dor_periph`` drives ``ERR_TMR_STUCK`` from the system registers
   * - ``time_i``
     - in
     - ``logic [TimeW]``
     - timestamp from the control-cycle timer
   * - ``tick_i``
     - in
     - logic
     - control tick
   * - ``ckpt_valid_i``
     - in
     - logic
     - the epoch checkpoint can be restored
   * - ``commit_i``
     - in
     - ``tag_event_t``
     - epoch commit
   * - ``rollback_done_i``
     - in
     - logic
     - pulse when the rollback has restarted the cores
   * - ``released_pending_i``
     - in
     - ``logic [SbCountW]``
     - released stores not yet drained
   * - ``rollback_req_o``
     - out
     - logic
     - one-cycle rollback request
   * - ``core_reset_req_o``
     - out
     - logic
     - hold the core complex in reset (to ``dor_rst_gen``)
   * - ``safe_mode_o``
     - out
     - logic
     - safe mode
   * - ``inj_o``
     - out
     - ``inj_bus_t``
     - injection requests, one-cycle pulses
   * - ``fault_o``
     - out
     - logic
     - ``STATUS.FAULT``
   * - ``irq_o``
     - out
     - logic
     - level to VIC source 4: a sticky bit is set whose ``IRQ_ENABLE`` bit is set
   * - ``core_reset_start_o``
     - out
     - logic
     - pulse when a core reset leaves DRAIN, for the SYS statistics
   * - ``tmr_mismatch_o``
     - out
     - logic
     - copies of a triplicated register differ (*System blocks*, "Copy mismatch reports")

Registers
---------

The SAFETY block is at 0x2000_1000. Only the low 12 bits of the offset are decoded. An access to
an offset not listed here is answered with an error and has no effect. Writes honour the byte
strobes. Reads have no side effects. "W1C" bits are cleared by writing 1.

Every setting below is held in a triplicated register (``dor_tmr_reg``), one per group: the
lock with the first half of the release key, the classes, ``DRAIN_BOUND`` with
``REBOOT_WINDOW``, the three watchdog registers, ``INJ_ENABLE`` with ``INJ_SEL``, and
``IRQ_ENABLE`` with ``DL_CTRL``. Each copy loads the majority of the three every cycle it is not
written, so an upset copy is outvoted at once and rewritten at the next edge, and no error is
raised because no output changes. An upset can therefore neither set the lock, arm the release
key, nor switch injection on. The injector's request register and the valid bit of
``ERR_INJECT`` are triplicated too (see Upsets), so an upset there plants no flip and raises no
event while injection is on, and both are gated by the voted ``INJ_ENABLE`` as well. The deadline monitor has no limit of its own, since its deadline is the control
tick, whose period the timer holds in a triplicated register as well. ``STATUS``, ``STICKY``
and ``WDOG_COUNT`` read triplicated state (see Upsets), and so do ``LOG_INDEX``, ``LOG_FILL``,
``LOG_WRAPS`` and ``LOG_LOST``. The log entries are coded (see Fault log). The other counters are
read-only and are not protected.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 8 12 46

   * - Offset
     - Register, field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - STATUS.SAFE
     - 0
     - RO
     - 0
     - safe mode
   * -
     - STATUS.RESET
     - 1
     - RO
     - 0
     - a core reset is pending (DRAIN or HOLD)
   * -
     - STATUS.ROLLBACK
     - 2
     - RO
     - 0
     - a rollback is under way
   * -
     - STATUS.AWAIT
     - 3
     - RO
     - 0
     - the rollback count is not 0 (a rollback since the last commit)
   * -
     - STATUS.WINDOW
     - 4
     - RO
     - 0
     - inside the reboot window
   * -
     - STATUS.LOCKED
     - 5
     - RO
     - 0
     - configuration locked
   * -
     - STATUS.FAULT
     - 6
     - W1C
     - 0
     - an event of class rollback or above arrived, or safe mode was entered; stays set while
       in safe mode
   * -
     - STATUS.WDOG_ONLY
     - 7
     - RO
     - build
     - 1 in the small build: control-logic upsets are covered only by the watchdog
   * -
     - STATUS.STATE
     - 10:8
     - RO
     - 0
     - ladder state: 0 run, 1 rollback, 2 drain, 3 hold, 4 safe
   * -
     - STATUS.KEY_ARMED
     - 12
     - RO
     - 0
     - the first release key has been written
   * - 0x004
     - LOCK
     - 0
     - W1S
     - 0
     - write-once lock
   * - 0x008
     - STICKY
     - 22:0
     - W1C
     - 0
     - one bit per source, set by every event; a new event wins over a clear in the same cycle
   * - 0x00C
     - PENDING
     - 22:0
     - RO
     - 0
     - an event of the source is waiting to be logged
   * - 0x010
     - IRQ_ENABLE
     - 22:0
     - RW
     - 0
     - sticky bits that raise ``irq_o``
   * - 0x014
     - KEY
     - 31:0
     - WO
     - 0
     - keyed release of safe mode, host only
   * - 0x018
     - DRAIN_BOUND
     - 15:0
     - RW, locked
     - 256
     - cycles a core reset waits for released stores
   * - 0x01C
     - REBOOT_WINDOW
     - 31:0
     - RW, locked
     - 0x0100_0000
     - cycles after a reset release in which a reset-class error enters safe mode; 0 turns the
       window off
   * - 0x030
     - WDOG_CTRL.ENABLE
     - 0
     - RW, locked
     - 0
     - watchdog enable
   * - 0x034
     - WDOG_WINDOW
     - 31:0
     - RW, locked
     - 0
     - earliest good kick, in cycles
   * - 0x038
     - WDOG_TIMEOUT
     - 31:0
     - RW, locked
     - 0x0100_0000
     - count at which the watchdog expires
   * - 0x03C
     - WDOG_KICK
     - 31:0
     - WO
     - 0
     - kick with key 0x4B1C_4B1C
   * - 0x040
     - WDOG_COUNT
     - 31:0
     - RO
     - 0
     - cycles since the last kick
   * - 0x050
     - DL_CTRL.ENABLE
     - 0
     - RW
     - 0
     - deadline monitor enable
   * - 0x054
     - DL_DONE
     - 0
     - WO
     - 0
     - control cycle done
   * - 0x058
     - DL_MISSES
     - 31:0
     - RO
     - 0
     - missed deadlines
   * - 0x05C
     - DL_CYCLES
     - 31:0
     - RO
     - 0
     - reported control cycles
   * - 0x060
     - DL_LAST
     - 31:0
     - RO
     - 0
     - cycles from the tick to the report in the last reported period
   * - 0x070
     - INJ_ENABLE
     - 0
     - RW, locked
     - 0
     - fault injection enable
   * - 0x074
     - INJ_SEL.TARGET
     - 2:0
     - RW
     - 0
     - injection target
   * -
     - INJ_SEL.UNIT
     - 6:4
     - RW
     - 0
     - core unit (``inj_unit_e``)
   * -
     - INJ_SEL.BIT
     - 13:8
     - RW
     - 0
     - bit to flip
   * -
     - INJ_SEL.INDEX
     - 21:16
     - RW
     - 0
     - register, checkpoint entry or sensor channel
   * - 0x078
     - INJ_FIRE
     - 0
     - WO
     - 0
     - plant the selected flip
   * - 0x07C
     - INJ_EVENT
     - 31:0
     - WO
     - 0
     - raise ``ERR_INJECT`` with this detail
   * - 0x080
     - LOG_INDEX
     - 5:0
     - RO
     - 0
     - next entry to be written
   * - 0x084
     - LOG_FILL
     - 6:0
     - RO
     - 0
     - valid entries, 0 to 64
   * - 0x088
     - LOG_WRAPS
     - 31:0
     - RO
     - 0
     - times the log has wrapped
   * - 0x08C
     - LOG_LOST
     - 31:0
     - RO
     - 0
     - events not logged because their source's earlier event was still waiting
   * - 0x090
     - LOG_CLEAR
     - 0
     - WO
     - 0
     - clear index, fill, wraps, lost count and sequence; an event logged in the same cycle
       becomes entry 0 of the cleared log
   * - 0x100 + 4 *s*
     - CLASS[s]
     - 2:0
     - RW, locked
     - minimum
     - class of source *s* (0 to 22)
   * - 0x200 + 4 *s*
     - COUNT[s]
     - 15:0
     - RO
     - 0
     - events of source *s*, saturating
   * - 0x800 + 16 *e*
     - LOG entry *e*
     - 4 words
     - RO
     - 0
     - fault log entry *e* (0 to 63)

Resets
------

The block is reset only by the synchronized power-on reset. During it every output is low and no
request is answered. A request in the first cycle after the release is answered normally. A core
reset, which the block orders itself, changes nothing in the block except that the watchdog count
is held at zero and the deadline monitor waits for a new first report.

Verification
------------

The unit testbench ``dv/safety/tb_safety.sv`` drives the block through a register-fabric driver
that checks every response arrives one cycle after its request. The expected log is built from
the events seen at the inputs and the classes of the specification, and each test compares the
whole log with it. All tests are run by ``make test`` with a fixed seed.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``safety_ladder_retry``
     - retry and log classes only log
   * - ``safety_ladder_rollback``
     - rollback, the first commit after it, a second and a third error before that commit, an
       error during a rollback inside the reboot window
   * - ``safety_ladder_budget``
     - the count across commits, commits during a rollback, a commit in the cycle of an
       error, errors during a rollback and in the cycle of ``rollback_done_i``, a pending
       rollback with the budget spent, a timeout with a rollback pending, the count after a
       core reset
   * - ``safety_ladder_no_ckpt``
     - rollback-class error with no valid checkpoint
   * - ``safety_ladder_drain``
     - drain that completes, drain that hits the bound with the drop logged
   * - ``safety_ladder_reset_pending``
     - reset-class error while a reset is pending
   * - ``safety_ladder_window``
     - reset-class error after and inside the reboot window
   * - ``safety_safe_release``
     - safe-class error, refused key sequences, keyed release
   * - ``safety_class_raise``
     - reset classes, raise, the never-lower rule, out-of-range values, unmapped offsets
   * - ``safety_lock``
     - every locked register, lock is write-once, unlocked registers and kicks still work
   * - ``safety_log_wrap``
     - 70 events: fill, wraps, entries, timestamps and sequence numbers, clear
   * - ``safety_log_upset``, ``safety_small_log_upset``
     - the traffic of ``safety_log_wrap`` and two bursts that lose events, while one random bit
       of one copy of a log group (Upsets) is flipped every three cycles, each copy of each
       group in turn. The voted value never moves, the copies agree after the next edge, and
       every entry, ``LOG_FILL``, ``LOG_INDEX``, ``LOG_WRAPS`` and ``LOG_LOST`` read as the
       testbench's record of the raised events predicts
   * - ``safety_log_secded``
     - single flips of every third bit of each holding and write-stage codeword while an event
       passes, and of every bit of one stored entry's source, detail and class word, read back
       as raised. Double flips, two in each holding and write-stage word and one from every
       other bit of the stored words, set bit 14 of word 0, the word's bit in word 3 and, for the
       detail word, the detail-bad flag, and leave the other words intact. Flipped words beyond
       ``LOG_FILL`` read as zero
   * - ``safety_burst``
     - every outside source in two consecutive cycles: nothing lost except what is counted,
       counters, sticky bits, interrupt and fault summary
   * - ``safety_wdog``
     - good, early, wrong-key and late kicks and their resets
   * - ``safety_deadline``
     - arming, reported periods, missed periods
   * - ``safety_inject``
     - every target, disabled injection, ``ERR_INJECT``
   * - ``safety_detail_parity``
     - events with a bad detail parity among good ones in consecutive and shared cycles: the
       flag of each entry, the exact word 0 of a good and of a flagged entry
   * - ``safety_detail_upset``
     - one bit of the injector's event detail register inverted while the event is out: the
       upset detail is logged with the flag set
   * - ``safety_reset``, ``safety_small_reset``
     - state kept across a core reset, power-on reset in mid-traffic, access in the first cycle
       after it, ``STATUS.WDOG_ONLY`` in both builds
   * - ``safety_small_wdog``
     - the watchdog in the small build
   * - ``safety_irq_retry_limit``
     - ``IRQ_ENABLE`` set for ``ERR_RESIDUE``: two residue flags raise the interrupt and no
       rollback, and the retry limit rolls back, also with the sticky bit cleared in its cycle
   * - ``safety_ctrl_upset``, ``safety_small_ctrl_upset``
     - one random bit of one copy of a control group (Upsets) flipped every five cycles, each
       copy of each group in turn, during good kicks and reported periods, a rollback and a
       core reset with a drain. The voted value never moves, the copies agree after the next
       edge, and the run ends with one rollback, one reset, no interrupt, no missed deadline
       and the log of the raised events
   * - ``safety_upset``, ``safety_small_upset``
     - every bit of each copy of every settings group inverted in turn during good kicks, and
       one copy of the injector's request and event valid registers set, with injection off and
       then on. The voted value never moves, the copies agree after the next edge, no event,
       reset or injection follows, and every setting reads back as written.

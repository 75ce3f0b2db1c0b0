Protocol models
===============

The retry, rollback and escalation protocol was model-checked with rumur before the
recovery RTL was written. There are two Murphi models in ``model/``, and ``make model``
builds and runs both, together with a copy of the message-level model without the interrupt
mask, which must fail (see "Interrupts between rollbacks"). The verifiers run with two threads
(``THREADS`` in ``model/Makefile``). With ``make -j2 model`` the whole run took 287 s on the
shared machine under a load of about 13, of which about 100 s per model went into compiling the
generated C with ``-O2 -mcx16``. The message-level check itself takes 171 s, most of it in the
liveness pass, the copy without the mask under a second and the cycle-level check 1 s.

Message-level model
-------------------

``dcls_msg.m`` treats the core pair, the lockstep comparator, the epoch unit, the
recovery unit and the safety manager as units with one inbound queue each. A unit that
receives a message its state does not expect stops the check with an error. The program
is four instructions: a device store, a device load from the same register (the
store-then-poll case of DR-01), a divide and a memory store. After them the core sits in its
idle loop. The wfi there is serializing, so it ends its epoch, and the core sleeps until an
interrupt is presented or a flush comes. A restart resumes behind the wfi, and the loop runs it
again with a new tag. Epochs hold two instructions, and the store buffer and the replay log two
entries each, so every close rule fires.

There are two interrupt sources. The tick rises twice, the second time only after the first
entry has been verified once, so that without an upset the two rises are never merged. Each
tick entry is serializing and its handler starts with a device read of the source register.
The safety source (VIC source 4) stands for a sticky bit whose ``IRQ_ENABLE`` bit is set.
Every residue flag that reaches the recovery unit raises it, since ``ERR_RESIDUE`` is enabled,
and other safety events can raise it at any time, once in a run with transient upsets and
twice with the stuck divider. Its handler is folded into the entry, which is serializing and
commits its own epoch. The handler's clear of the sticky bit is final only once a commit covers
the entry, so a rollback or a core reset before that commit leaves the source pending.

The VIC holds its request to the core low for every source while replay entries remain, while
the retry sequencer holds a count for an instruction that is not yet verified, and while the
rollback budget is in use. A pending interrupt is kept and taken when the mask falls. The
constant ``IrqMask`` switches the last two conditions off.

The safety manager allows two rollbacks to one checkpoint, keeps an error that arrives during a
rollback pending until the rollback is done, and resets the core complex at the third
rollback-class error before a commit. Commits reach it as an input of their own, and a commit
and an error that arrive together are taken in either order. A commit taken during a rollback
does not count, which covers the RTL's rule for a commit in the cycle of a rollback-class error.
The model takes ``rollback_done_i`` with the restore, because in the RTL it follows the restart
by a few cycles, long before a re-executed instruction can commit. The restore of a rollback
clears the retry count, and safe mode holds the core complex in reset.

Up to two transient upsets are planted anywhere: a residue flag in the main core or in
the checker, a control upset that makes the retire bundles differ, a flip in the verified
copy, an upset of the checkpoint's hold flag, a flip in the epoch checkpoint, and an upset
during a rollback. A second start state holds a stuck divider, whose every execution is
flagged. A flip in the verified copy can be written over by the program at any time. A commit
that falls due while the copy is bad is held until the rollback reloads the copy, as in the
RTL.

The model checks these properties:

* no store leaves the block unless its epoch has committed, and no corrupted store or
  checkpoint ever exists;
* stores drain exactly once and in program order, and each device register is read
  exactly once per boot;
* replay entries are consumed in order with matching tags and addresses, and none is
  freed before it was replayed;
* the commit captures the verified copy exactly at the epoch's last tag, and a restore
  hands the cores the same tag the epoch unit was rewound to;
* every error reaches a commit or the next rung of the ladder within 90 protocol steps;
* the stuck divider is flagged at most three times between two rungs of the ladder (a rollback
  request or a core reset) and rolled back at most twice between core resets, so it climbs to
  the core reset and on to safe mode whatever interrupts are pending;
* in a finished run without a core reset, every rise of the tick source has given exactly one
  handler run;
* from every state the run can still finish or reach safe mode (liveness), and no state
  is stuck. A core asleep in wfi while the mask holds an interrupt off would fail this.

The VIC pends an entry again when a rollback undoes it before its commit, and keeps a rise
during an outstanding entry in its again bit, as the RTL does. The epoch unit holds the
handler's device read while a verified entry is unreleased and the checkpoint is valid (design
review VC-3). Without that hold the handler's read is logged, the rollback leaves it in the
log, and the re-taken interrupt is held off, so the finished run's sum differs. The model passes
and explores 4,272,170 states.

Interrupts between rollbacks
----------------------------

Without the mask for the retry count and the rollback budget (``IrqMask`` false), the
checker finds an endless climb of the stuck divider. The device store at tag 0 commits, the
device load at tag 1 follows, and the divide at tag 2 is flagged. The flag raises the safety
interrupt, the retry restarts the core at tag 2 and the core takes the entry there. The entry
is verified at tag 2, which clears the retry count of that tag, and its commit returns the
rollback budget to 0. The divide runs again at tag 3 and is flagged with a count of one, and so
on at tags 4 and 5, where the fourth flag without a rollback breaks the invariant. In the RTL
only the watchdog ends this, and a handler that kicks the watchdog loops for good.
``make model`` builds this copy as ``dcls_msg_nomask`` and passes only if it finds the loop.
The trace is 39 protocol steps long.

The designer had to decide how long an interrupt may wait. With the mask a flagged instruction
keeps its count until it is verified, so no entry can come between its flags. After a rollback
every interrupt waits for the first commit that counts, which comes at the latest with the idle
loop's wfi. A tick that comes while a stuck unit climbs the ladder therefore waits for the core
reset. With the mask the model passes, with no deadlock and the ladder climbed whatever the two
sources do.

Cycle-level model
-----------------

``dcls_cycle.m`` fires one rule per clock cycle. Both cores run the same looping program
(two stores, a divide that holds EX for two cycles, an ALU op), the checker on inputs two
cycles late. Retire tags wrap at 16, so every tag compare is the wrapping one. The model
holds the input delay line, the two-cycle main output delay, the registered comparator
with its tag suppression, the epoch controller (three instructions per epoch, close on a
full two-entry store buffer, a stall when a close would open a third epoch), the store
buffer with release and drain, and the retry and rollback sequencers. Up to three upsets
are planted: a flag in either core, a corrupted checker retire, and a divider
iteration-count upset in the checker (a mismatch mid-division). The rollback budget of the
safety manager is part of the model. A mismatch during a rollback stays pending until the
rollback ends, and a rollback-class error (a mismatch, or the third flag on one instruction)
with two rollbacks since the last commit resets the model with the planted upsets still
counted.

It checks that the verified stream never skips or repeats a tag, that no store drains
from an unverified epoch, that a rollback leaves exactly the checkpoint (no unreleased
store, no closed epoch), that every error ends within 40 cycles and that a commit happens
at least every 45 cycles. It explores about 136,000 states.

What the models leave out
-------------------------

Data values are abstract (a running sum of the device values), and the cycle model has
no device loads, no replay log and no interrupts, which the message model covers. Register
and CSR contents are not modelled, so the CSR compare of case 1 is tested in simulation only.
Request mismatches and their hold (case 5) are in the RTL testbench, not in the models.
Neither model has a core reset from the watchdog or an AHB timeout, or checkpointing off.

The VIC of the message model has two sources and no priorities, and the safety handler has no
instructions of its own (no write that clears the sticky bit, no watchdog kick, no ``mret``).
Safety events other than residue flags are limited to one per run with transient upsets and two
with the stuck divider, because every entry takes a tag. Without the one in the start state
with transient upsets the check took 39 s and 1,127,211 states, so that event is the first thing
to drop if the run grows past five minutes.

Findings and decisions
----------------------

Each finding below came out of a counterexample. The right column names the test that
repeats it, or the top-level test it asks for.

.. list-table::
   :header-rows: 1
   :widths: 45 35 20

   * - Counterexample
     - Decision
     - Test
   * - The main core flags a load result, and the next instruction, a device load, pops the
       device before the flush arrives. The re-execution pops it again.
     - A device read is matched only when the instruction before it has retired
       unflagged through the comparator (the match waits for tag - 1).
     - ``lockstep`` (match count), top level: flag on the instruction before a device load
   * - A retire or flag from before a restore reaches the comparator afterwards and is
       taken as new.
     - Compares stop from the flag and restart with the main core's restart, and the
       suppression is cleared before the flags of that same cycle are taken.
     - ``lockstep`` (main flag)
   * - A flushed device load still waits in the epoch unit and is issued after the
       restore.
     - The core's kill voids a held device read in the epoch unit.
     - top level: flag while a device load waits for an older device store
   * - A close that would make a third unverified epoch (full store buffer while the
       checker lags) was taken at once.
     - The close waits for the older commit and the core stalls until then.
     - top level: 16 stores in a row with the checker two cycles behind
   * - After a rollback to an epoch that ended with an interrupt entry, the handler's
       logged read is stranded and interrupts stay masked for good.
     - An interrupt entry is serializing and its handler runs only after the entry is
       verified, so the entry always ends a committed epoch and the handler's reads are
       in the next one.
     - top level: rollback inside an interrupt handler, tick taken once
   * - A retry to a tag inside the closed epoch left the closed epoch's last tag pointing at
       an instruction that was discarded, and the epoch never committed.
     - On a retry into the closed epoch the verified rest of it commits at once.
     - top level: checker flag on the second instruction of a closed epoch
   * - The checker and the main core left reset in the same cycle, so every compare
       failed at start.
     - The lockstep releases the checker's reset two cycles after the main core's
       (``c_rst_no``).
     - ``lockstep`` (clean run)
   * - The checker flags an older instruction after the main core flagged a younger one,
       and the retry waited for the older one to verify.
     - The retry moves its target to the older flagged tag.
     - model only
   * - A stuck divider: the reboot window ended at the first commit after a reset, so the
       ladder went rollback, reset, rollback for ever.
     - The reboot window runs independently of the after-rollback state. A reset-class
       error inside it goes to safe mode.
     - top level: use case 3 (stuck adder bit)
   * - An interrupt moved the stuck instruction to a new tag, which restarted its flag
       count.
     - First accepted, because the count is per tag and each extra interrupt cost at most two
       more retries. With the residue flag raising the safety interrupt it became the loop
       of the next row.
     - model only
   * - A stuck divider with the safety interrupt enabled for ``ERR_RESIDUE``: each flag is
       followed by an entry whose verification clears the count and whose commit frees the
       rollback budget, so the ladder is never climbed.
     - The VIC masks every source while a retry count is held for an unverified instruction
       and while the rollback budget is in use, as well as during a replay. Pending
       interrupts are kept.
     - ``dcls_msg_nomask``, top level ``top_uc3_irq_<build>`` (stuck adder bit with every
       safety interrupt enabled, a handler that kicks the watchdog and reads the log)

Two more decisions were made while writing the models. A rollback clears the retry
count, so the instruction that reached the limit gets its two retries again, and a
permanent fault reaches the limit a second time before the ladder escalates. A rollback request that arrives during a retry cancels the retry, and a
second request during a rollback is ignored, because the safety manager keeps an error of that
time pending and asks for the next rollback once the current one is done.

Epoch unit
==========

The epoch unit (``dor_epoch_unit``) sits between the main core's data port and every memory
target. It holds the core's stores until the instructions that made them are verified, logs
every value read from a device so that a rolled-back epoch reads the same values again, and
keeps the count of verified and unverified epochs that the checkpoint works from. It contains
four modules:

- ``dor_epoch_ctrl`` counts retired instructions into epochs, decides when an epoch closes and
  commits, and raises ``stall_o``;
- ``dor_store_buffer`` is the 16-entry store FIFO with load forwarding and the in-order drain;
- ``dor_io_log`` is the 32-entry replay log of device reads;
- ``dor_data_router`` takes the core's requests, sends loads to the TCMs, the register fabric
  and the AHB manager, gates device loads, and shares the register and AHB ports with the drain.
  Two parts of it are modules of their own: ``dor_router_match`` queues the requests that wait
  for their lockstep compare, and ``dor_router_issue`` drives the register, AHB and TCM drain
  ports and keeps the order of the AHB transfers.

The unit is on the core-complex reset. It has no software registers. Checkpointing and the
store-buffer watermark come from the system register block through ``cfg_i``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``dreq_i``, ``dreq_ready_o``, ``drsp_o``
     - ``dreq_t``, ``drsp_t``
     - main core data port
   * - ``kill_i``, ``retire_i``, ``sync_wait_i``
     - ``kill_t``, ``retire_t``
     - main core flush of unretired requests, retire bundles, fence waiting in decode
   * - ``match_i``
     - ``tag_event_t``
     - lockstep: tag of a data request whose compare passed, in request order
   * - ``vret_i``, ``csr_ok_i``
     - ``retire_t``
     - lockstep: verified retire stream in tag order, CSR states agree
   * - ``vcopy_ok_i``
     - logic
     - recovery: the verified copy may be taken by a commit
   * - ``rewind_i``
     - ``rewind_t``
     - recovery: retry to a tag or rollback to the oldest unverified epoch
   * - ``core_reset_req_i``
     - logic
     - the core reset is requested (ladder or system registers): no release
   * - ``ckpt_switch_hold_i``
     - logic
     - safety manager: a rollback-class error is taken or a rollback is under way, so a commit
       keeps the checkpointing mode
   * - ``device_hold_i``
     - logic
     - safety manager: a rollback or core reset is on its way, so no device load passes its gate
   * - ``cfg_i``
     - ``sys_cfg_t``
     - ``ckpt_enable`` and ``sb_watermark`` are used
   * - ``all_verified_o``, ``drained_o``, ``stall_o``
     - logic
     - to the core: every retired instruction verified, store buffer empty, hold issue
   * - ``commit_o``, ``ckpt_valid_o``
     - ``tag_event_t``, logic
     - to the checkpoint: epoch commit with its last tag, the epoch checkpoint is whole
   * - ``commit_ready_o``
     - logic
     - to the checkpoint: a commit would go out now if ``vcopy_ok_i`` were high and no core
       reset were requested
   * - ``loads_idle_o``, ``replay_active_o``
     - logic
     - to recovery and the VIC: no TCM or device load at a target (AHB memory loads are not
       counted), replay entries remain
   * - ``released_o``
     - logic
     - to the VIC: a release of stores and log entries (commit, or a verified instruction with
       checkpointing off) goes out this cycle
   * - ``released_pending_o``
     - 5 bits
     - released stores that no target has taken by the end of the cycle, for the core reset's
       drain wait and drop count
   * - ``itcm_load_req_o``, ``itcm_load_ready_i``, ``itcm_load_rsp_i`` (and DTCM)
     - ``tcm_req_t``, ``tcm_rsp_t``
     - core loads to the TCMs
   * - ``itcm_drain_req_o``, ``itcm_drain_ready_i`` (and DTCM)
     - ``tcm_req_t``
     - released stores to the TCMs
   * - ``reg_req_o``, ``reg_ready_i``, ``reg_rsp_i``
     - ``reg_req_t``, ``reg_rsp_t``
     - device loads (``REG_SRC_CORE``) and drains (``REG_SRC_DRAIN``) to the register fabric
   * - ``ahb_req_o``, ``ahb_ready_i``, ``ahb_rsp_i``
     - ``ahb_req_t``, ``ahb_rsp_t``
     - AHB loads and drains
   * - ``err_replay_o``, ``err_log_parity_o``, ``err_sb_uncommit_o``, ``err_sb_commit_o``
     - ``err_event_t``
     - ``ERR_REPLAY_DIV``, ``ERR_LOG_PARITY``, ``ERR_SB_UNCOMMIT``, ``ERR_SB_COMMIT``
   * - ``err_order_o``
     - ``err_event_t``
     - ``ERR_LOCKSTEP`` for a verified retire out of tag order, shared at the top with the
       lockstep comparator's event
   * - ``tmr_mismatch_o``
     - logic
     - copies of a triplicated register differ (*System blocks*, "Copy mismatch reports")

The parameters ``ItcmBytes`` and ``DtcmBytes`` set the TCM regions for the address decode.

Epochs
------

The controller counts the main core's retires into the open epoch. The epoch closes after the
retire that

- reaches 128 instructions,
- is serializing (``retire.serial``, which includes fences, trap and interrupt entries),
- is a store that leaves no more free store-buffer entries than ``sb_watermark`` (reset value
  4), which also covers a full buffer,
- is a device read that fills the replay log.

An instruction that waits for a commit closes the open epoch at the last retired instruction.
This is the case for a fence in decode (``sync_wait_i``), for a device load behind a buffered
device store of the open epoch, and for a device load that finds the log full. Without this
rule a poll loop on a device register would wait forever for its own epoch.

At most two epochs are unverified, one closed and one open. Two close rules need care here. The
instructions already in EX, MEM and WB (three at most) retire even under ``stall_o``, so the
unit raises ``stall_o`` while an epoch is closed and the open one is four retires away from 128
instructions. The buffer and log rules cannot be foreseen like that, so while a closed epoch is
pending they do not close at once. The request is kept and the open epoch closes at the last
retired instruction as soon as the older epoch commits. A waiting instruction is handled the same
way. ``stall_o`` is also high while two epochs are closed.

An epoch commits in the cycle its last instruction arrives on ``vret_i`` with ``csr_ok_i`` and
``vcopy_ok_i`` high. While either is low the commit is held. At the commit ``commit_o`` carries
the last tag, the stores of the epoch are released and its log entries are freed.
``commit_ready_o`` is high whenever a commit would go out but for ``vcopy_ok_i``. The
checkpoint uses it to make a refusal for a bad verified copy final, so such a hold ends only
with the rollback's rewind (*Lockstep comparator and recovery*, "A bad verified copy and the
commit").

A held commit can be overtaken by the verified stream. The main core may flag an instruction
two places after an epoch end before the checker has verified that end. ``csr_ok_i`` is then
low from the flag until the checker restarts, while the retry still waits for every instruction
before the flagged one to be verified. By the time the commit can go ahead, the verified copy
has moved past the epoch end, so the commit is taken at the newest verified tag instead. Every
instruction up to that tag is verified, so this late commit is an ordinary commit of a longer
stretch. ``commit_o`` and the release carry the verified tag, and the stores up to it are
released. There is no log mark at that tag, so the release goes out with ``epoch`` low, as with
checkpointing off, and the log frees its verified entries. A closed epoch that ends at or before
the tag is dropped, one that holds the tag now starts after it, and the open epoch is cut the
same way with its count reduced by the instructions taken off.

Example: the epoch 300 to 427 closes, and the main core flags 429 before the checker has
verified 427. Verification goes on to 428 while the commit is held, the retry restarts the cores
at 429, and when ``csr_ok_i`` rises again the commit carries tag 428. The open epoch, which
began at 428, begins at 429. Had the commit carried 427, the checkpoint would still have taken
the verified copy as of 428, but with stores and log entries released only up to 427. A rollback
to it would then have squashed a store of 428 that the restored registers already reflect, and
replayed the log from an entry of 428 to the device loads from 429 on.

``ckpt_enable`` takes effect at a commit. With checkpointing off there are no epochs:
``commit_o`` stays low, ``stall_o`` stays low, and every verified instruction releases its stores
and frees its log entries in the same cycle (again only while ``csr_ok_i`` is high, whatever
``vcopy_ok_i``). When the bit
is set again, it takes effect at the next verified instruction, and the instructions retired
after it open the first epoch. ``ckpt_valid_o`` is low after reset, low while checkpointing is
off, and rises at the first commit after checkpointing is on.

A commit switches checkpointing only outside a rollback. From the cycle in which the ladder
takes a rollback-class error until its rollback ends (``switch_hold_i``, the ladder's
``rollback_pending_o``), a commit keeps the current mode and ``ckpt_valid_o``, and the next
commit after the rollback applies the bit. Otherwise a commit in the ladder's cycle of the error
would take away the checkpoint that the ladder decided the rollback on, and the rollback would
never start. A commit one or two cycles into the rollback would switch to releasing every
verified instruction at once, and the rewind to that commit's checkpoint would then run the
released stores again. For example, with ``ENABLE`` cleared, epoch 918 commits in the cycle after
the rollback request. Checkpointing stays on, the store of instruction 919 stays in the buffer
and is squashed by the rewind to 919, and the first commit of the re-executed program switches
checkpointing off.

``all_verified_o`` is registered. It covers the retires up to the previous cycle, so a core that
checks its own pipeline is empty can use it for serializing instructions.

Rewind
~~~~~~

A retry (``rewind_i.rollback`` low) restarts at a tag whose older instructions are all verified.
The controller drops closed epochs that start at or after the tag and cuts the closed epoch that
holds the tag just before it, so a closed epoch never holds an instruction that runs again. A
rollback drops every unverified epoch, and the open epoch starts at the rewind tag. Commits are
suppressed in the rewind cycle.

Core tags
~~~~~~~~~

The tags on ``retire_i``, ``dreq_i`` and ``kill_i`` come from the main core before the lockstep
has compared them. An upset of the core's tag register moves the tag of every later instruction
by the same amount until the next rewind, and a tag moved by a high bit looks older than
everything verified in the wrapping compares. The unit therefore decides nothing about commits
and releases from a core tag that no compare has seen:

- The controller numbers the retires itself. The retire tag is the last retired tag plus one,
  from its triplicated register, which a rewind sets to the rewind tag minus one. The epoch
  count, the close tag and the store buffer's retire match all use this number, and the core's
  own tag is ignored. The lockstep compares the same retire bundle, tag included, and raises
  ``ERR_LOCKSTEP`` for a moved tag. The small build has no compare, and there the moved tag
  reaches ``vret_i``, where the tag-order check below reports it.
- A store retires only at the oldest unretired entry of the buffer, and only when the entry's
  tag equals the retire tag. Only a retired entry is released. An entry with a moved tag
  therefore stays unreleased until the rollback squashes it.
- A device load leaves only after its request matched on ``match_i``, and the request compare
  includes the tag. The tags in the replay log, which the verify pointer and the log mark read,
  have been compared.

A moved kill tag can still squash an unretired store that should stay, or keep one that should
go. Neither is released before the lockstep's kill compare stops verification, and the rollback
runs both instructions again.

For example, the store at tag 301 takes tag 813 after an upset of bit 9. A commit at tag 299
would see 813 as older and release the store, which would then drain before the rollback. With
the rule above the entry never retires, because the retire tag for it is 301.

Tag order
~~~~~~~~~

Verified retires arrive in tag order, so each bundle on ``vret_i`` must carry the tag after the
last one verified (``verify_next_o``). Every legal break in that sequence comes with a rewind,
which sets the next tag itself:

- a retry restarts at the flagged tag, whose older instructions are all verified;
- a rollback restarts at the checkpoint's tag;
- a core reset resets the unit with the core, and both start at tag 0.

Nothing else breaks the sequence. A flush, a trap or an interrupt entry kills only instructions
that have not retired, and their tags are issued again. A late commit and checkpointing off change
what is committed and released, not which tags are verified.

In the large build the comparator withholds a bundle whose tag differs between the two cores, so
a moved tag never gets here. In the small build ``vret_i`` is the main core's own retire stream,
and an upset of the core's tag register moves every later tag with nothing else to notice it.
The controller therefore checks the order itself. A bundle whose tag is not ``verify_next_o``
raises ``ERR_LOCKSTEP`` one cycle later and is dropped. Nothing in the unit takes it: the next
tag, the outstanding count, the commit, the release, the log's verify pointer and the interrupt
entry flag all stay as they were. From then on every bundle is dropped and no commit goes out
until the next rewind. The commits must stop as well, because the recovery unit's verified copy
has already taken the dropped bundle, and a commit would carry its tag into the checkpoint.
``all_verified_o`` stays low meanwhile, so a serializing instruction waits for the rewind.

``ERR_LOCKSTEP`` is of rollback class. The ladder rolls back to the checkpoint, which restores
the PC and the tag, and the rewind clears the stop. Without a valid checkpoint the ladder resets
the core instead. A bundle out of order in a rewind cycle is dropped without an event, because
the rewind sets the next tag anyway. The detail tells the event from the comparator's:

.. list-table:: Detail of the tag-order event
   :header-rows: 1

   * - Bits
     - Content
   * - 31:24
     - 0x31
   * - 21:12
     - expected tag (``verify_next_o``)
   * - 9:0
     - received tag

The other bits are zero. For example, with tag 949 expected, an upset of bit 6 of the core's
tag gives tag 1013 and the detail 0x313B_53F5. This is the use-case-6 case of the *Fault report*,
which now ends in one rollback instead of a watchdog expiry.

Store buffer
------------

Each entry holds one store. Its meta (word address, byte offset, byte strobes, size, target,
device flag and tag, 52 bits) sits in a triplicated register of its own, and the data in its byte
lanes carries 7 SECDED check bits (``dor_secded_enc`` and ``dor_secded_dec`` of the TCM). Every
decision reads the voted meta. One store is accepted per cycle and ``dreq_ready_o`` is low for a
store while all 16 entries are used.

An entry is released, once it has retired, by a commit whose tag is at or after its own, or by
its own verification with checkpointing off. Released entries drain in order through a one-entry
output stage to the ITCM, DTCM, register fabric or AHB port, one per cycle while the target is
ready. An entry stays in the buffer, and visible to loads, until its target accepts it.

While ``core_reset_req_i`` is high, nothing is released, and a commit that would have fallen in
that cycle is left to the reset like any unverified epoch. The reset takes the buffer one edge
after the request rises. A drain already offered to a port must stay there by the handshake
rule and may still be taken in that cycle, so ``released_pending_o`` leaves out the store taken
in the current cycle. The AHB manager takes nothing while the reset is requested, and a TCM or
the register fabric writes what it takes. The number the safety manager reads in the first cycle
of the request is therefore exactly the released stores that are lost (*Safety manager*,
"Escalation ladder"). This puts the targets' ready signals on a path to the safety manager's
registers.

The output stage is triplicated and takes the entry's word raw, with its check bits. The decoder
sits after the stage's vote and drives the write data of the drain. We do it this way because a
data bit that flips late in the cycle the stage loads would pass a decoder in front of the stage
uncorrected (the raw bit is fast and the syndrome slow). Each copy of the stage instead catches
the old or the new value of that bit, so the voted word is at most one bit off and the decoder
corrects it. A word that the decoder finds uncorrectable stays in the stage and is never offered
to a port. The head entry is marked bad and ``ERR_SB_COMMIT`` is raised.

Before an entry enters the output stage, the drain checks it once more without looking at its
released flag. The buffer keeps the last committed tag in a register of its own, taken from
every release (with checkpointing off, the last verified tag), and the entry's tag must be at or
before it. An entry that fails is blocked and reported as ``ERR_SB_COMMIT``, so an upset that
sets the released flag of an unverified store cannot let it out. For example, a store with tag
300 whose flag flips while the last commit was tag 280 stays at the head of the buffer and the
safety manager resets the core.

Tags are compared modulo the tag space, so the compare alone cannot tell a store that waits
behind a slow target from an early one once later commits have moved the committed tag half the
tag space (512 tags) past it. Each entry therefore keeps a commit-check flag. It is set in the
first cycle in which the entry's tag is at or before the last committed tag, and cleared when the
entry is pushed. The drain accepts an entry whose flag is set or whose tag passes the compare. A
released store gets its flag one cycle after its release, while the distance is at most about
two epochs, and keeps it however long its target holds the drain. An unreleased store never gets
the flag, because its tag is after the last commit, and a store whose released flag was set by
an upset still fails both. For example, six AHB stores that each hold the manager for 250 cycles
drain over about 1,500 cycles while the releases move up to 1,273 tags past the last of them,
and none is blocked. The epoch controller is not involved, and no close waits for the drain.

An unreleased entry is squashed by ``kill_i`` when it has not retired and its tag is at or after
the kill tag, by a retry when its tag is at or after the rewind tag, and by every rollback.
Released entries are never squashed. A store that arrives in the cycle of a kill that covers it,
or in a rewind cycle, is dropped.

Loads and forwarding
--------------------

A load takes one of two slots, and the core gets its responses in request order, at least two
cycles after the request. A TCM load goes to the TCM load port in its request cycle, and
``dreq_ready_o`` for it follows the TCM's ready. The response reaches the core in the cycle the
TCM answers, two cycles after the grant, which is the load's WB stage. AHB memory loads go to
the AHB manager and are not logged. A rewind does not wait for them (see "AHB memory loads at a
rewind").

Loads to a TCM or AHB memory compare their word address with every entry in the request cycle.
For each byte lane the youngest entry that writes that lane is selected and the selection is
registered. A load that found no entry goes on as above. For a load that found one, the next
cycle takes the four selected words raw, with their check bits, into a triplicated forward stage
(156 bits). In the cycle after that the voted words are SECDED-corrected and the bytes are
written into the load's slot, and they are merged over the memory data when the load is
answered. The merge is a byte multiplexer after the slot register, so it never shares a cycle
with the TCM's own correction or the forward's.

A forwarded load is therefore answered one cycle later than a load that found nothing. For
example, a TCM load that hits a waiting store reaches the core three cycles after its grant
instead of two. The forward stage closes the same race as the output stage. A data bit of the
selected entry that flips late in the capture cycle lands in the stage as a correctable word, and
the answered bytes are correct.

.. list-table:: A core load meets buffered stores to its word
   :header-rows: 1

   * - Situation
     - Outcome
   * - one or more entries write some lanes of the word
     - each such lane takes the youngest entry's byte, the other lanes the memory data
   * - the matching entry is released and is accepted by its target in the load's request cycle
     - the byte is still taken from the buffer
   * - the matching entry left the buffer in an earlier cycle
     - the TCM returns the drained value; it forwards its own read-modify-write to later reads
   * - a store to the word arrives after the load
     - not seen by the load
   * - a forwarded word is uncorrectable (two upsets in one entry)
     - ``drsp.ecc_err`` is set and ``ERR_SB_UNCOMMIT`` names the load's word; no entry is marked

A response to the core carries ``err`` for a register or AHB error (including an AHB timeout)
and ``ecc_err`` for an uncorrectable TCM word or forwarded word. Loads to no region are answered
with ``err`` without a target access.

Device loads
------------

A load to the device registers or to an AHB device (``region_is_device``, which includes the
counter CSR reads of the timer block) takes a slot and waits there until all of these hold:

- its request matched on ``match_i``;
- every older instruction is verified;
- no older device store is in the store buffer (those present when the load arrived are
  tracked until they leave);
- the log has room, unless a replay is active;
- no interrupt entry is verified and not yet released (see below);
- for a load to an AHB device, no dead AHB read is owed (see "AHB memory loads at a rewind");
- ``device_hold_i`` is low.

A load with ``addr_ok`` low never reaches a device. It is answered with a zero word without
waiting, and the core retires it flagged. A waiting load that is killed or rewound is answered
the same way. The match stream follows request order, so the router pairs each match with the
oldest request still waiting for one. A killed request keeps its place until its own match
arrives, because a reissued request with the same tag could otherwise take the stale match.
This rule assumes the lockstep emits matches in request order. A request whose compare failed
gets no match, and one such gap is skipped.

When the load may go and replay entries remain, it takes the next logged value, and its address
must equal the logged address. Otherwise it is issued to the register fabric or the AHB manager,
and the address, data and ``err`` are appended to the log when the response arrives, not when
the load retires. A read that is still outstanding during a rewind is therefore logged, and the
re-executed load takes the logged value. A device read that has passed its gate is never
cancelled, so the core must not take an interrupt while a device load is outstanding.

``loads_idle_o`` is low while a TCM load or a device load is issued and not yet answered,
including a device read waiting for its AHB response or queued behind released stores, and
recovery waits for it before the rewind. A device load that waits in its slot is not counted,
and neither is a load from AHB memory.

The safety manager raises ``device_hold_i`` from the cycle it takes a rollback-class error until
it runs again, after ``rollback_done`` or after the release of a core reset, and also while a
reset-class error or ``ERR_ROLLBACK_FAIL`` is on its way. A device load that reaches its gate then
stays in its slot, uncounted, and the rewind or the reset voids it. A rollback therefore waits
only for reads that left before it began, and no read leaves to be answered into a reset.

AHB memory loads at a rewind
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read of AHB memory has no side effect and is not logged, so recovery does not wait for it. The
retry's and the rollback's rewind pulse voids every AHB memory load in the two slots, whatever
its state, and the core gets a zero word for it in the next cycle, as for a device load voided
in its slot. The second slot is answered one cycle later, which is still before the restore
clears the core's response queue. The re-executed load reads the word again.

The voided read itself is handled by where it is in the rewind cycle:

.. list-table::
   :header-rows: 1

   * - Where the voided read is
     - What happens
   * - in its slot, not offered to the manager
     - never issued
   * - offered and not taken
     - the offer stays on the port, from the issue stage's own copy of the address and size,
       until the manager takes it, and its queue entry is pushed dead
   * - taken in the rewind cycle
     - its queue entry is pushed dead
   * - taken earlier (skid buffer, address or data phase)
     - its entry in the AHB order queue is marked dead
   * - answered in the rewind cycle
     - answered to the core as usual, since the pop reads the entry before the rewind marks it

Each entry of the AHB order queue (``dor_router_issue``) holds a dead flag beside its load,
device and slot fields. Only a rewind sets it, and only on a memory read, so a repeated rewind
marks again and clears nothing, and a device read that passed its gate is never marked. The
manager answers in order, so an answer that pops a dead entry belongs to a voided read. It is
dropped, whether data, error or time-out, and the router raises nothing for it. The manager's
own events stand: a dead read that times out still raises ``ERR_AHB_TIMEOUT``.

While a dead read is owed (a dead entry in the queue or the held dead offer), the router offers
no AHB read, memory or device, and an AHB device load does not pass its gate. Released stores
still drain. A device load held back this way waits in its slot, is not counted in
``loads_idle_o`` and can still be voided. At most two reads are therefore owed, one per slot, a
load after the restart waits for at most those two transfers, and no recovery wait ever waits
for an owed read.

For example, the core's AHB memory load is in its data phase at 200 wait states when a retry
rewinds. The retry rewinds about five cycles after the flag, and the core gets a zero word one
cycle later. The re-executed load waits in its slot until the old read's answer arrives and
is dropped, and then goes out. A second flag in that time is retried at once.

A voided read still waiting in the manager's skid buffer is issued and its answer dropped. The
manager's core-reset flush drops such a read without issuing it, but doing the same at a rewind
would need a cancel port on the manager and a matching pop of the queue. That is not built.

A core reset flushes the manager, which then answers nothing taken before it, and resets the
router and its queue with the core complex. A power-on reset resets both. A kill that is not a
rewind leaves AHB memory loads alone.

Interrupt entries
~~~~~~~~~~~~~~~~~

An interrupt entry is serializing, so its epoch ends at the entry. In the large build that
epoch commits two cycles after the entry is verified, for the CSR compare, and the handler's
first instructions can run in that gap. If a rollback comes before the commit (a held commit
over a bad verified copy, or a rollback-class error in those cycles), it undoes the entry. A
handler read that had already been logged would then stay in the replay log, and since the VIC
holds interrupts off while replay entries remain, the main program's next device load would
take it.

We therefore keep one flag, set by a verified interrupt entry (``vret_i.cls`` is ``CLS_IRQ``)
while ``ckpt_valid_o`` is high, and cleared by the next release, by a rollback rewind, by
``ckpt_valid_o`` falling and by reset. While it is set no device load passes the gate, neither
to a device nor to the log, in both builds. A release always covers every instruction verified
up to its own cycle, so the first release after the entry makes the entry final. An entry
verified in the cycle of a release is covered by it and leaves the flag clear, and one verified
in the cycle of a rollback is undone with it. A retry leaves the flag alone, because it never
undoes a verified instruction, and the held load is voided by the flush and the rewind like any
other waiting load.

Without a valid checkpoint a rollback-class error ends in a core reset, so nothing can undo the
entry and no hold is needed. This covers checkpointing off, and an entry verified before the
first commit after checkpointing is switched on, where no epoch ends at the entry.

The hold cannot block its own commit. With a valid checkpoint the entry was counted into the
open epoch and, being serializing, closed it, so the commit waits for nothing younger and the
flag ends within the commit latency or at the rollback that undoes the entry. For example, the
tick entry is verified at cycle 200 and the handler's load of the sensor status reaches the gate
at 201. The epoch commits at 202, the flag falls, and the load leaves at 203. Had a rollback
come at 201, the load would have been answered with a dummy word and voided, and the re-taken
entry would read the sensor once after the replay.

The rule and the flag are the same in both builds, but in the small build no handler load ever
waits on the flag. There ``vret_i`` carries each retire one cycle later and ``csr_ok_i`` is
always high, so the entry's epoch commits in the very cycle the entry is verified, and that
release leaves the flag clear. Only a bad verified copy can hold this commit (a core reset
request also does, but the reset then clears the log). When ``vcopy_ok_i`` is low, the
checkpoint's bad-copy flag is set by the next edge at the latest and raises
``ERR_VCOPY_PARITY`` in its first cycle. The ladder requests the rollback two cycles after the
event, and the rollback's flush goes out in that same cycle. The handler meanwhile waits for its
fetch. The redirect, the fetch request and the two-cycle ITCM read bring its first instruction
to decode four cycles after the entry retired, and nothing issues in a flush cycle.

For example, the tick entry retires at cycle 100 and is verified at 101, where the ready commit
finds the verified copy bad. The bad-copy flag, ``ERR_VCOPY_PARITY`` and the entry flag are all
set at 102. At 104 the ladder requests the rollback and the core is flushed, which is the cycle
in which the handler's first instruction would have issued. A bad-copy flag set earlier is
reported earlier, and the flush then comes sooner. The rollback thus always undoes the entry
before any handler load reaches the router, so the small build never reaches the held read.

Replay log
----------

The log is a FIFO of 32 entries (address, data, ``err`` and tag) with these pointers:

.. list-table::
   :header-rows: 1

   * - Pointer
     - Points at
   * - head
     - first entry of the oldest unverified epoch (moves at a commit to the epoch's mark, and
       to the verify pointer at a late commit or with checkpointing off)
   * - verify
     - first entry of an unverified instruction (follows ``vret_i``, one entry a cycle)
   * - replay
     - next entry to hand out; equal to the tail unless a replay is active
   * - tail
     - next free entry

A retry moves the replay pointer to the verify pointer, which is the first entry at or after the
rewind tag. A rollback moves it to the head. ``replay_active_o`` is high while the replay pointer
is behind the tail, and the VIC masks interrupts meanwhile. When an epoch closes, its end in the
log is the replay pointer. A device load younger than the closing tag may already have its entry,
and that entry is left out of the closing epoch.

A logged read cannot be fetched from its device a second time, so the log corrects upsets
instead of only detecting them. The address, the data and the ``err`` flag with the tag each
carry seven SECDED check bits (the (39,32) code of the TCMs, the flag and tag zero-extended to a
word). Every read of an entry is decoded: the replayed entry, the tag under the verify pointer
and the tag of the last entry when an epoch closes. A single upset in a field is corrected on
the way out and the stored word is left as it is, since the entry is freed at its commit.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Raised when
     - Effect in the unit
   * - ``ERR_SB_COMMIT`` (reset class)
     - the output stage holds an uncorrectable word, or an entry reaches the drain with a tag
       after the last committed tag
     - the entry is blocked, so it and every younger store stay in the buffer
   * - ``ERR_SB_UNCOMMIT`` (rollback class)
     - a forwarded word is uncorrectable
     - the load gets ``ecc_err`` and waits for the rollback's flush; no entry is marked
   * - ``ERR_REPLAY_DIV`` (reset class)
     - a replayed load's address differs from the logged one
     - the load gets ``ecc_err``, the entry stays
   * - ``ERR_LOG_PARITY`` (reset class)
     - a field of the entry to be replayed is uncorrectable (two upsets in one field)
     - the load gets ``ecc_err``, the entry stays
   * - ``ERR_LOCKSTEP`` (rollback class)
     - a verified retire out of tag order (see "Tag order")
     - the bundle and every later one are dropped and commits stop until the rewind

Only released entries are ever marked bad. Each event is registered. ``ERR_SB_COMMIT`` names the
word address of the entry and ``ERR_SB_UNCOMMIT`` that of the load. An uncorrectable forward
from an unreleased entry is removed by the rollback. One from a released entry repeats after the
rollback and is stopped at the output stage, which raises ``ERR_SB_COMMIT``. Neither event
follows a single upset.

Shared ports
------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a device load and a drain on the register fabric or the AHB port
     - the load goes first, unless the drain was already offered and not taken; an offer stays
       on the port until it is accepted
   * - a drain and an APB access on one register
     - the fabric serves the data side first (see the register fabric), so an APB write lands
       after the drained store and an APB read returns the value after it
   * - a drain and a core load on one TCM
     - the TCM serves the load first; the unit keeps forwarding the entry until the drain is
       accepted
   * - a device load and an older device store to any device
     - the load waits until the store has been accepted by its target, and requests an epoch
       close if the store is not released
   * - AHB transfers
     - at most four outstanding, answered in order; write responses are ignored here, since the
       AHB manager reports store errors itself
   * - an AHB read and a dead AHB read still owed
     - the read waits until the dead read's answer has been dropped; drains go on

Reset
-----

In reset every slot, entry, pointer and event is cleared and no request leaves the unit.
Buffered stores are lost, which is why the safety manager waits a bounded time for
``released_pending_o`` to reach zero before it resets the core complex. Responses that a TCM or the AHB manager returns after the reset for a request
made before it are ignored. The core's first tag after reset is 0.

Upset protection
----------------

No compare or check bit watches the unit's control state, so a single upset there could stop
the program or change a store with no error. Every such register is therefore either
triplicated in ``dor_tmr_reg`` or checked at its use. Each copy of a triplicated register
reloads the majority of the three every cycle, so an upset is outvoted at once and healed at
the next edge, and the logic never sees it.

.. list-table::
   :header-rows: 1

   * - Module
     - Triplicated
     - Checked
   * - ``dor_epoch_ctrl``
     - all twelve registers (108 bits): mode, checkpoint valid, epoch count, open epoch's first
       tag, last retired tag, next verified tag, verified flag, outstanding count, closed
       epochs, closed count, deferred close, order stop; the valid bit of ``err_order_o``
     - none
   * - ``dor_store_buffer``
     - valid, retired, released, bad and commit-check flags, head and tail pointers, last
       committed tag, the meta of every entry (52 bits each), output stage (valid bit and the
       80 bits of target, address, size, strobes, raw data and check bits), lookup valid, hits
       and indices, forward stage (valid bit, mask and four raw words with their check bits),
       valid bits of ``err_sb_commit_o`` and ``err_sb_uncommit_o``
     - entry data by SECDED, decoded after the vote of the output or forward stage
   * - ``dor_router_issue``
     - AHB read and write pointers and queue entries (load, device and dead flags, slot),
       register and AHB drain holds, issue hold and its slot, the held dead offer's flag and its
       address and size, register response pending and its slot
     - none
   * - ``dor_data_router``
     - both load slots (140 bits each, including a completed device read waiting for delivery),
       slot valid bits, allocation and head pointers, forwarding lookup valid and slot, forward
       slot
     - none
   * - ``dor_router_match``
     - the eight queue entries (tag, slot, device and dead flags), read and write pointers,
       stale-match flag
     - none
   * - ``dor_io_log``
     - head, verify, replay and tail pointers, valid bits of ``err_replay_o`` and
       ``err_parity_o``
     - entries by SECDED per field, corrected at every read
   * - ``dor_epoch_unit``
     - the interrupt entry flag
     - none

The meta of every entry is read by the retire, squash and release decisions, the commit check,
the lookups and the drain in every cycle, which is why it is voted rather than checked. A vote of
two stable copies does not glitch, so an upset of one copy changes no decision, even in its own
cycle, and the next edge heals it. For example, if one copy of the top tag bit of the youngest
waiting store flips in the cycle of the release that covers it, the store is released with its
own epoch and no event is raised. Two upsets of the same bit in two copies of one entry give a
wrong field and no event, which is the limit of triplication.

A single data upset of an entry is corrected wherever the word is read, including the late flip
in the cycle the output or forward stage takes it. Two upsets in one word end in
``ERR_SB_COMMIT`` for a released entry and in ``ERR_SB_UNCOMMIT`` and a rollback for a forward
from an unreleased one. The error events' address words carry only their parity bit, so an
upset of one is logged with the detail-bad flag.

Both replay-log events are reset class, so before their valid bits were triplicated one upset of
either bit reset the core complex, and a second one inside the reboot window entered safe mode.

Verification
------------

The testbench ``tb_epoch_unit`` drives the unit with a core model and target models and checks
it against a reference model written from this description. The core model issues random
programs of loads, stores, serializing instructions, fences and traps with consecutive tags,
keeps at most three instructions in flight and two loads outstanding, and honours ``stall_o``
and ``dreq_ready_o``. The lockstep model sends matches 2 to 6 cycles after each request and
verifies retired instructions after a random lag. A recovery model flushes the core, waits for
verification and ``loads_idle_o``, and rewinds. The TCM models answer in exactly two cycles, the
register fabric in one and the AHB model after random wait states.

The reference model checks every load word against the program-order memory image, every device
load against the value the device gave for it, each drain against the next store in program order
(address, strobes, data), that no store drains before it is verified (or, with checkpointing
always on, committed), that each device load is read once, in order, after its match, after every
older instruction is verified and after every older device store has drained, and the final
memory contents. Commits must advance, follow verification and hold while ``csr_ok_i`` or
``vcopy_ok_i`` is low.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``epoch_random``
     - 2,000 random instructions with traps, flagged instructions and ``addr_ok`` faults
   * - ``epoch_mix``
     - 3,000 instructions with rollbacks, checkpointing switched on and off, ``csr_ok_i`` and
       ``vcopy_ok_i`` low for short spells
   * - ``epoch_stress``
     - as ``epoch_mix`` with 40% device accesses, slow drains, AHB waits and a verification lag
       of up to 40 cycles
   * - ``epoch_off``
     - checkpointing off throughout
   * - ``epoch_long_epochs``
     - few stores, no serializing instructions and a lag of 100 to 200 cycles, so epochs end at
       128 instructions and the third-epoch stall is taken
   * - ``epoch_log_fill``
     - mostly device loads with rollbacks, so the log fills, closes epochs and is replayed
   * - ``epoch_sbfull_lag``
     - store bursts with a lag of 30 to 60 cycles and slow drains, so the buffer fills while
       verification lags
   * - ``epoch_dr01_on``, ``epoch_dr01_off``
     - device store then device load on the same register and on an AHB device, over and over,
       checkpointing on and off; must finish
   * - ``epoch_ahb_void``
     - 160 rollbacks, each on a chosen cycle of an AHB memory read: offered and held on the port,
       taken, in its address phase, in its data phase, answered, or later. The read is answered
       with data, an error or a time-out (err after 16 wait states), its offer is held for 0 or 2
       cycles, and half the cases rewind twice, three cycles apart. The router takes a retry's
       rewind as it takes a rollback's, so the sweep uses rollbacks. The reference model marks
       the reads that the rule voids and gives their answers a poison word. No load, flushed or
       not, may get a poison word or a dead read's error, ``loads_idle_o`` must be high at the
       rewind, no AHB read may be taken while a dead read is owed, the held offer must not
       change, every dead answer must be dropped, and the re-executed program must complete
       correctly
   * - ``epoch_case3_rollback``, ``epoch_case3_retry``
     - an AHB device read with 20 wait states, recovery requested while it is outstanding; the
       re-executed load takes the logged value and the device is read once
   * - ``epoch_replay_verified``
     - a device load verified in an epoch whose commit is held by ``csr_ok_i`` until a rollback
   * - ``epoch_late_commit``
     - ``csr_ok_i`` held low for up to 60 cycles over short epochs, with rollbacks: late commits
       over one and two closed epochs, memory and device reads as for the random tests
   * - ``epoch_irq_hold``
     - 2,500 instructions, every seventh an interrupt entry followed at once by a device load,
       with rollbacks between the entry's verification and its release, commits held by
       ``vcopy_ok_i`` and checkpointing switched off and on: no device read while an entry is
       verified and unreleased with a valid checkpoint, the program completes correctly
   * - ``epoch_replay_div``
     - the re-executed device load reads another address: one ``ERR_REPLAY_DIV``, no second
       device read
   * - ``epoch_sb_commit_err``
     - two bits flipped in the fourth of six released stores: one ``ERR_SB_COMMIT`` from the
       output stage naming it, exactly three stores drained
   * - ``epoch_sb_meta_released``
     - one copy of a strobe bit of the fourth of six released stores flipped while the drain is
       blocked: no event, and every store drains as in the reference model
   * - ``epoch_sb_ostage_data``
     - the outcome of a late data flip in the cycle the output stage loads the head: the bit
       flipped in the entry and in all three stage copies. The drain corrects it, no event, and
       memory ends as in the reference model
   * - ``epoch_sb_forward_data``
     - the outcome of a late data flip in the cycle a load's bytes are taken: the bit flipped in
       the entry just before the forward stage captures it. The forward corrects it, the load
       and the drain give the reference model's values, and no event is raised
   * - ``epoch_sb_meta_copy``
     - 1,500 instructions with 40% stores and a lag of up to 30 cycles, while one copy of a tag,
       address or strobe bit of a waiting entry is flipped every 17 cycles, released and
       unreleased entries in turn: no event, loads, drains and memory as in the reference model
   * - ``epoch_sb_uncommit_err``
     - two data bits flipped in the oldest unreleased store, then a load of its word:
       ``ERR_SB_UNCOMMIT``, the load gets ``ecc_err``, a rollback squashes the entry and the
       program completes correctly
   * - ``epoch_sb_early_release``
     - the released flag of the oldest unverified store forced on in all three copies: one
       ``ERR_SB_COMMIT`` naming it, and nothing drains from it on
   * - ``epoch_sb_tag_release``
     - one copy of the top tag bit of the youngest waiting store flipped in the cycle of the
       release that covers it: the store is released with its own epoch, no event, and every
       store drains in order
   * - ``epoch_sb_wait_on``, ``epoch_sb_wait_off``
     - six AHB memory stores that each hold the manager for 250 cycles, then 1,590 instructions
       without stores, checkpointing on and off: the releases pass the last store by more than
       512 tags while it waits, no ``ERR_SB_COMMIT``, and every store drains in order
   * - ``epoch_tag_order``
     - 600 instructions. From the first verified retire after instruction 150 with a valid
       checkpoint, bit 6 of every verified tag is inverted until the rollback that the event
       asks for. There must be one ``ERR_LOCKSTEP`` with the detail of both tags, no commit
       before the rollback, and the program must complete correctly. Every other test fails on
       a tag-order event
   * - ``epoch_upset_ctrl``, ``epoch_upset_sb``, ``epoch_upset_issue``, ``epoch_upset_router``
     - as ``epoch_stress`` with 3% rollbacks, while one copy of every triplicated register of
       the controller, the store buffer (the meta of all 16 entries included), the issue stage
       or the router, match queue, log pointers and log event valid bits is flipped in turn, three times, each time in
       another copy and a random bit. The issue stage's dead flags are also flipped one by one,
       and the held dead offer with its address. A second unit on the same inputs is never
       upset, and every output of the two must agree in every cycle
   * - ``epoch_upset_log``
     - as ``epoch_log_fill``, with one bit of the address, the data or the flag and tag of the
       entry about to be replayed flipped, nine times, never twice in one entry. The outputs
       must agree with the second unit in every cycle, so no ``ERR_LOG_PARITY`` is raised
   * - ``epoch_reset``
     - a reset in mid-traffic, no requests in reset, stale target responses after it, a request
       in the first cycle after it, then a new program from the memory left behind

Concurrent assertions in the RTL check, among others, that only released entries drain and
are marked bad, that an entry on the drain port has its commit-check flag set, that
squashed entries are the youngest, that the FIFO pointers agree with the valid bits, that no
instruction retires into a third epoch, that a closed epoch never holds an unretired instruction,
that device reads obey the issue rule, that no AHB read is offered while a dead read is owed
unless it was already on the port, that a held dead offer stays on the port, that no device
read of an interrupt handler reaches a device or the log before a release covers the entry's
tag, that nothing is appended to the log during a replay, that the controller takes only
verified retires in tag order and reports the first one out of order, and that no commit
follows it before the rewind.
Each test runs with ``make test-epoch_NAME``.

System blocks
=============

This unit holds the blocks around the core complex that every program needs: the vectored
interrupt controller (``dor_vic``), the control-cycle timer (``dor_cycle_timer``), the system
register block (``dor_sys_regs``), the reset generator (``dor_rst_gen``) and the two-flop
synchronizer wrapper (``dor_sync``) with its voted form (``dor_sync_tmr``). All three register
blocks are targets of the register fabric, run on the synchronized power-on reset and answer
every request exactly one cycle after it. Only the low 12 bits of the offset are decoded, an offset that is not listed is answered with
an error and has no effect, a write to a read-only register is ignored with no error, writes
honour the byte strobes, and no read has a side effect. The
last point matters because the core's device loads are logged and replayed after a rollback.

Interrupt controller
--------------------

The VIC has 32 sources. Sources 0 to 15 are internal (0 control tick, 1 sensor sample set ready,
2 star-tracker frame, 3 actuator frame done, 4 safety event, 5 AHB store error, 6 to 15
reserved) and sources 16 to 31 are ``irq_i[15:0]``, synchronized in the top. Each source has an
enable bit, a 3-bit priority (7 is the highest) and a type, edge or level.

The reserved sources 6 to 15 are never pending. The VIC drops their inputs, their ``PEND_SET``
bits and any entry bundle that names them, so ``PENDING``, ``RAW`` and ``ACTIVE`` never show
them, whatever their type. Their ``ENABLE``, ``TYPE`` and ``PRIO`` bits read back as written and
have no effect, so software may write whole words without masking them.

An edge source becomes pending on a rising input and stays pending until the verified retire
bundle of its interrupt entry arrives on ``vret_i`` (``cls == CLS_IRQ`` with its ``irq_id``). The
core's own entry does not clear it, so an entry that a retry undoes is simply taken again. A
verified entry is not final yet, because a rollback returns to the last checkpoint and undoes
everything verified since. The VIC therefore keeps the acknowledged sources in an unconfirmed
set. The next release of the epoch unit (``release_i``, an epoch commit or, with checkpointing
off, the release of a verified instruction) empties the set, since a release always covers
every instruction verified up to its own cycle. A rollback rewind (``rewind_i`` with
``rollback`` set) instead makes every source of the set pending again, and an entry verified in
the rewind's own cycle is not acknowledged. The undone interrupt is then taken again once the
replay is over.

Example: the sensor-set entry of a control step is verified at cycle 100, and a checker CSR upset
at 101 holds the commit that would have come at 102. The rollback returns to the epoch before the
entry, source 1 is pending again, and the core takes the entry a second time after the restart
instead of sleeping until the next tick.

A new rise of a source whose entry can still be undone must survive the rollback as an
interrupt of its own. An entry is outstanding from its acknowledge to the release that confirms
it, and, once a rollback has undone it, from that rollback to its next acknowledge. Each edge
source has an "again" bit, set by a rise while an entry of the source is outstanding, including
a rise in the cycle of the acknowledge (also one that a rollback in the same cycle refuses). At
the release that confirms an entry of the source (the source is unconfirmed, or acknowledged in
the release's cycle) the again bit moves into pending. A rollback leaves it set, so it waits for
the re-taken entry to be confirmed. A rollback that makes a source pending again while it is
already pending sets the again bit too. A rise while the again bit is set merges with it, as a
rise while pending does. A rise in the cycle of a release that confirms the source pends it
directly.

The second entry thus waits until the first is confirmed, which takes a few cycles after its
verification, so one rollback can never undo both entries of a source. ``PEND_CLR`` clears the
again bit and ends an outstanding re-taken entry with the pending bit. A change of the type to
level clears them too. A disabled source keeps them, as it keeps its pending bit. A core reset
leaves the unconfirmed set as it is, so the first release after the reboot moves the again bit
into pending.

For example, the star-tracker entry (source 2) is verified at cycle 100, the next frame rises
at 101, and a rollback at 102 undoes the entry. Source 2 is pending for the re-taken entry and
its again bit is set. The re-taken entry is verified at 400 and confirmed by the commit at 402,
where the again bit moves into pending, and the core takes the second entry.

A level source is pending while its input is high, whatever is acknowledged. Software can set
and clear pending bits through ``PEND_SET`` and ``PEND_CLR``.

On an edge source a ``PEND_SET`` bit is a request like a rise, and the rules above apply to it
unchanged. It pends an idle source, it is kept in the again bit while an entry of the source is
outstanding, and it adds no entry to a source that is already pending or whose again bit is
set. A ``PEND_SET`` bit and a rise of the same source in one cycle are one request. For example,
a handler that sets its own source's bit gets a second entry, but only after the release that
confirms the first, a few cycles after the entry was verified. A rollback in between re-takes
the first entry and still gives the second. On a level source a ``PEND_SET`` bit sets the
pending bit at once. The bit then stays set, whatever the input, until the entry is verified or
``PEND_CLR`` clears it. A change of ``TYPE`` keeps a pending bit, so a bit pended while the
source was edge stays pending after it becomes level, even with its input low.

In every cycle the VIC picks the enabled pending source with the highest priority, the lowest
index winning a tie, and registers it for ``irq_o``. The choice is made from the register values
as they will be after the writes and acknowledges of that cycle, so ``irq_o`` and ``ACTIVE``
change at the same edge as ``PENDING``, ``ENABLE`` and ``PRIO`` and always agree with them. A
level input reaches ``irq_o`` one edge after it is sampled.
``irq_o.valid`` is forced low while ``mask_i`` is high, in the same cycle. The peripheral block
raises ``mask_i`` while any of three conditions holds: replay entries remain in the I/O log (the
epoch unit's replay-active flag), the retry sequencer holds a retry count for an instruction not
yet verified, or the ladder's rollback budget is in use while the checkpoint is valid. Pending
bits are kept and the winner is taken when the mask falls.

The last two conditions keep a stuck unit on the ladder. Without them, a residue flag that raises
the safety interrupt is followed by an interrupt entry, and the entry's own epoch commit gives
back the rollback budget, while its retire tag restarts the retry count. With them, the commit
that ends a rollback budget belongs to the program, so a stuck adder climbs retry, rollback,
core reset and safe mode whatever interrupts are enabled. The mask never holds an interrupt for
long. A retry count ends when the counted instruction is verified, at most three executions
later, or at the rollback that the third flag starts. A budget ends at the first commit of the
re-executed program, or at the core reset that a spent budget leads to. A ``wfi`` in those
windows still ends its own epoch, so that commit ends the budget and the interrupt can wake the
core. The budget condition is gated by the checkpoint's valid flag, because a rollback that
switches checkpointing off at its last commit leaves the count at one with no commit to come. Gating by ``mstatus.MIE`` and ``mie.MEIE`` is done in the core. Source *k* enters
with ``mcause`` = 0x8000_0000 | (16 + *k*).

When two updates meet on one pending bit in a cycle, a set wins. A ``PEND_SET`` bit of a level
source in the cycle of an acknowledge, and a new edge in the cycle of a ``PEND_CLR``, leave the
source pending. A new edge or ``PEND_SET`` bit of an edge source in the cycle of an acknowledge
sets the again bit instead (see above), so it pends the source at the release that confirms the
entry. A new edge in the cycle of a ``PEND_CLR`` does the same while an entry of the source is
unconfirmed, because the ``PEND_CLR`` clears the pending and again bits but cannot undo the
entry.

Both cores take the same interrupt request, so the lockstep compare cannot see an upset of the
VIC. The previous source levels, the pending, unconfirmed and again sets and the presented
request (valid and source) therefore sit in one triplicated register (``dor_tmr_reg``), where an
upset copy is outvoted at once and rewritten at the next edge. The enables, types and priorities
are triplicated in the same way, each register in a ``dor_tmr_reg`` of its own, so an upset of
them never changes a request and needs no write from software.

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
     - VIC register block
   * - ``src_i``
     - in
     - ``logic [32]``
     - sources, already synchronized
   * - ``vret_i``
     - in
     - ``retire_t``
     - verified retire stream
   * - ``release_i``
     - in
     - logic
     - epoch unit release: acknowledged entries are final
   * - ``rewind_i``
     - in
     - ``rewind_t``
     - rollback rewind: unconfirmed entries are pending again
   * - ``mask_i``
     - in
     - logic
     - replay active, retry count held or rollback budget in use: hold the interrupt off
   * - ``irq_o``
     - out
     - ``irq_req_t``
     - the interrupt presented to the core

The VIC block is at 0x2000_2000.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 8 12 48

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - PENDING
     - 31:0
     - RO
     - 0
     - pending sources, level inputs included
   * - 0x004
     - PEND_SET
     - 31:0
     - W1S
     - 0
     - set pending bits; reads 0
   * - 0x008
     - PEND_CLR
     - 31:0
     - W1C
     - 0
     - clear pending bits; reads 0
   * - 0x00C
     - ENABLE
     - 31:0
     - RW
     - 0
     - source enables
   * - 0x010
     - TYPE
     - 31:0
     - RW
     - 0xFFFF_FFFF
     - 1 edge, 0 level
   * - 0x014
     - ACTIVE.ID
     - 4:0
     - RO
     - 0
     - source presented on ``irq_o`` (0 when none)
   * -
     - ACTIVE.MASKED
     - 30
     - RO
     - 0
     - ``mask_i`` is high
   * -
     - ACTIVE.VALID
     - 31
     - RO
     - 0
     - a source is selected (before the mask)
   * - 0x018
     - RAW
     - 31:0
     - RO
     - 0
     - source inputs as seen by the VIC
   * - 0x020 + 4 *n*
     - PRIO\ *n*
     - 4 *f* + 2 : 4 *f*
     - RW
     - 0
     - priority of source 8 *n* + *f*, for *n* = 0 to 3 and *f* = 0 to 7

Control-cycle timer
-------------------

The timer holds a 64-bit cycle counter that runs from power-on reset and cannot be written. The
core reads the ``mcycle`` and ``time`` counters as logged device loads of its first four words,
and ``time_o`` (the low 32 bits of the counter) stamps sensor samples and fault-log entries.
``TIME`` is the cycle count shifted right by 6, which is microseconds at 64 MHz. A 64-bit value
is read as two words, so software reads the high word, the low word and the high word again,
and retries if the high word changed.

With ``CTRL.ENABLE`` set, ``tick_o`` pulses for one cycle every ``PERIOD`` cycles (the first
pulse comes ``PERIOD`` cycles after enabling). ``tick_o`` feeds the sensor unit, the deadline
monitor and VIC source 0. A write to ``PERIOD`` restarts the phase at 0, and a tick that would
fall in the cycle of that write is dropped. ``PERIOD`` values 0 and 1 give a tick every cycle.

Every register of the timer is triplicated (``dor_tmr_reg``): ``CTRL.ENABLE`` and ``PERIOD`` in
one register, and the two halves of the cycle counter, the phase, ``PERIOD_COUNT``, the tick and
the response stage in one each, 588 flop bits in all. Each copy loads the majority of the three
every cycle, so an upset copy is outvoted at once and rewritten at the next edge. A single upset
never moves a tick, a stamp or a value read, and no error is raised. The response stage
(``dor_reg_rsp``) is shared with the VIC, SYS, the safety manager, the sensor unit and the
actuator unit, so their read data is triplicated the same way.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 8 12 48

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - CYCLE_LO
     - 31:0
     - RO
     - 0
     - cycle counter, low word
   * - 0x004
     - CYCLE_HI
     - 31:0
     - RO
     - 0
     - cycle counter, high word
   * - 0x008
     - TIME_LO
     - 31:0
     - RO
     - 0
     - bits 37:6 of the cycle counter
   * - 0x00C
     - TIME_HI
     - 31:0
     - RO
     - 0
     - bits 63:38 of the cycle counter
   * - 0x010
     - CTRL.ENABLE
     - 0
     - RW
     - 0
     - tick enable
   * - 0x014
     - PERIOD
     - 31:0
     - RW
     - 64000
     - control period in cycles (1 ms)
   * - 0x018
     - PERIOD_COUNT
     - 31:0
     - RO
     - 0
     - ticks since power-on, wrapping
   * - 0x01C
     - PHASE
     - 31:0
     - RO
     - 0
     - cycles since the last tick

System registers
----------------

The SYS block identifies the build and holds the configuration that other units take from
``sys_cfg_o``, together with statistics counters fed by pulses from the recovery unit, the epoch
unit and the safety manager. The counters wrap. The block is at 0x2000_0000.

Every RW register of the block (``CKPT_CTRL``, ``SB_WATERMARK``, both scrub periods,
``AHB_TIMEOUT`` and ``RUN``) is held in one triplicated register, so a single upset never reaches
``sys_cfg_o``. The scrub periods that the TCM scrubbers run at live here and nowhere else.
``TMR_STUCK`` is triplicated as well, together with the valid bit of ``ERR_TMR_STUCK`` (see
"Copy mismatch reports" below). The identification words are constants, and the statistics
counters and status are not protected.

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
     - ID
     - 31:0
     - RO
     - 0x444F_5201
     - "DOR" and the register map revision
   * - 0x004
     - BUILD.SMALL
     - 0
     - RO
     - build
     - 0 large, 1 small
   * -
     - BUILD.CORES
     - 7:4
     - RO
     - build
     - cores (2 or 1)
   * -
     - BUILD.ITCM_KIB
     - 15:8
     - RO
     - build
     - ITCM size in KiB (64 or 32)
   * -
     - BUILD.DTCM_KIB
     - 23:16
     - RO
     - build
     - DTCM size in KiB (64 or 32)
   * - 0x008
     - CHANNELS.SPI
     - 3:0
     - RO
     - build
     - SPI sensor channels (4 or 2)
   * -
     - CHANNELS.UART
     - 7:4
     - RO
     - build
     - UART receivers (2 or 1)
   * -
     - CHANNELS.WHEELS
     - 11:8
     - RO
     - build
     - wheel outputs (4 or 2)
   * -
     - CHANNELS.MTQ
     - 15:12
     - RO
     - build
     - magnetorquers (3 or 0)
   * - 0x00C
     - STATUS
     - 3:0
     - RO
     - 0x2
     - bit 0 safe mode, bit 1 core complex in reset, bit 2 fault summary, bit 3 a retry or
       rollback is in progress
   * - 0x010
     - CKPT_CTRL.ENABLE
     - 0
     - RW
     - 1
     - checkpointing enable; the epoch unit takes it at an epoch commit
   * - 0x014
     - SB_WATERMARK
     - 4:0
     - RW
     - 4
     - free store-buffer entries at which the open epoch is closed
   * - 0x018
     - ITCM_SCRUB
     - 15:0
     - RW
     - 256
     - cycles between ITCM scrub reads
   * - 0x01C
     - DTCM_SCRUB
     - 15:0
     - RW
     - 256
     - cycles between DTCM scrub reads
   * - 0x020
     - AHB_TIMEOUT
     - 15:0
     - RW
     - 256
     - AHB data-phase timeout in cycles, 0 off. It also sets the rollback's wait for a device
       read (*Lockstep comparator and recovery*, "Rollback")
   * - 0x024
     - RUN
     - 0
     - RW
     - 0
     - the core complex is held in reset until the host sets this bit, so the image can be
       loaded over the APB first; only APB writes change it
   * - 0x030
     - RETRIES
     - 31:0
     - RO
     - 0
     - retries started by the retry sequencer, one for each residue flag it accepts. A third
       flag of the same instruction, which is reported as ``ERR_RETRY_LIMIT`` and never retried,
       does not count, and neither does a flag that arrives while a retry is under way. A retry
       that a rollback request overtakes before its rewind still counts. With a stuck fault that
       flags one instruction three times the count rises by 2.
   * - 0x034
     - ROLLBACKS
     - 31:0
     - RO
     - 0
     - rollbacks requested
   * - 0x038
     - CORE_RESETS
     - 31:0
     - RO
     - 0
     - core resets ordered by the safety manager
   * - 0x03C
     - COMMITS
     - 31:0
     - RO
     - 0
     - epoch commits
   * - 0x040
     - TMR_CORRECTIONS
     - 31:0
     - RO
     - 0
     - copy mismatches of triplicated registers that the vote corrected: the number of units
       whose report rose, counted as described under "Copy mismatch reports"
   * - 0x044
     - TMR_STUCK
     - 9:0
     - W1C
     - 0
     - one bit per unit (``tmr_unit_e``): a copy of a triplicated register of the unit does not
       follow the vote. Setting a bit raises ``ERR_TMR_STUCK``

``dor_sys_regs`` has the ports ``clk_i``, ``rst_ni``, ``reg_req_i``, ``reg_rsp_o``, the pulses
``retry_i``, ``rollback_i``, ``core_reset_i`` and ``epoch_commit_i``, the levels
``safe_mode_i``, ``core_in_reset_i``, ``fault_i`` and ``recovering_i``, and the output
``sys_cfg_o`` (``sys_cfg_t``). ``tmr_unit_i`` (``logic [NumTmrUnits]``) takes the registered
mismatch reports of the units, ``err_tmr_stuck_o`` (``err_event_t``) is ``ERR_TMR_STUCK``, and
``tmr_mismatch_o`` is the block's own report, like that of every module with triplicated
registers.

Copy mismatch reports
---------------------

The vote of a triplicated register (``dor_tmr_reg``) hides a copy that has failed for good,
and a second fault in the same register then changes its value. Each ``dor_tmr_reg`` therefore
drives ``mismatch_o``, which is high while its three copies differ. A transient upset makes one
copy differ until the next edge, when every copy loads the majority again, so it shows for
exactly one cycle. A copy that does not follow the majority or a write shows for longer, or
again and again.

Every module ORs the reports of its triplicated registers and of its children into its own
``tmr_mismatch_o``. At the boundary of a unit the OR is registered once (stage 1), in the parent
of the unit, ``dor_dcls_top`` or ``dor_periph``, by a ``dor_tmr_report``. The system blocks
have parts on both sides. Each part is registered in its own parent, and the two are ORed after
the registers. The SYS block registers the whole vector again (stage 2) and decides from there,
so the only combinational path is the XOR and OR tree inside one unit. A report is registered
at the edge that ends the upset's cycle and again at the next edge, and the count and
``TMR_STUCK`` follow one edge later.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Bit
     - Unit (``tmr_unit_e``)
     - Modules
   * - 0
     - ``TMR_CORE_MAIN``
     - main core
   * - 1
     - ``TMR_CORE_CHECKER``
     - checker core, always 0 in the small build
   * - 2
     - ``TMR_RECOVERY``
     - lockstep comparator, checkpoint, retry and rollback
   * - 3
     - ``TMR_EPOCH``
     - epoch unit
   * - 4
     - ``TMR_ITCM``
     - ITCM
   * - 5
     - ``TMR_DTCM``
     - DTCM
   * - 6
     - ``TMR_SYSTEM``
     - AHB manager, TCM error merges, APB subordinate, register bus, VIC, timer, SYS
   * - 7
     - ``TMR_SENSOR``
     - sensor unit
   * - 8
     - ``TMR_ACTUATOR``
     - actuator unit
   * - 9
     - ``TMR_SAFETY``
     - safety manager

SYS keeps the two samples before the current one of each unit. A unit that reports in two of
any three consecutive cycles has a copy that does not follow the majority or a write. The rule
also catches a stuck copy of a bit that toggles every cycle, which differs only every other
cycle. It sets the unit's bit in ``TMR_STUCK``, and in a cycle in which one or more bits are set
SYS raises ``ERR_TMR_STUCK`` with the newly set bits as detail (*Safety manager*, "Fault log").
A unit whose bit is set raises no further event and adds nothing to ``TMR_CORRECTIONS`` until
software clears the bit. A detection in the cycle of the clear counts as new, so a copy that
stays stuck keeps its bit set through the clear and raises ``ERR_TMR_STUCK`` again. A copy of a
toggling bit can be cleared in a cycle between its reports and is marked again a cycle later.

``TMR_CORRECTIONS`` counts, in each cycle, the units whose report rises from 0 to 1, leaving out
the units marked in ``TMR_STUCK`` and a rise that completes the two-of-three pattern, since that
rise marks its unit instead. Like ``RETRIES`` it is a plain statistics counter, and it wraps.

For example, an upset of one copy of the VIC state gives unit 6 a report of one cycle, and
``TMR_CORRECTIONS`` goes up by one. A copy of ``SB_WATERMARK`` stuck at 0 in a bit that holds 1
keeps unit 6 reporting. The first cycle of the report counts one correction, and the second
sets bit 6 of ``TMR_STUCK`` and raises ``ERR_TMR_STUCK`` with detail 0x0000_0040.

The reports have limits that software should know:

- A stuck copy of a register that is high for one cycle at a time (an event valid bit, for
  example) differs only while the register is high, so each pulse looks like a transient. It
  shows only as a steady rate of corrections.
- An upset of ``TMR_CORRECTIONS`` itself can change the count by any amount, as for every
  statistics counter.
- Two transients in one unit two cycles apart (or in consecutive cycles) look like a stuck copy.
- A unit report does not tell which register of the unit differs.

The three-chain synchronizers (``dor_sync_tmr`` and the reset chains of ``dor_rst_gen``) are
not ``dor_tmr_reg`` and do not report, because their chains can differ for a cycle with no
upset when the input changes near a clock edge.

In four-state simulation the copies of a register that also carries data words
(``CheckKnown`` cleared: ``dor_reg_rsp``, ``dor_apb_sub``, ``dor_data_router`` and
``dor_store_buffer``) can all hold the same unknown bits. Such a register reports only
differences of known bits, so the unknown bits never make a report unknown. In a netlist every
bit is known and the report is the plain OR of the differences.

Resets and synchronizers
------------------------

``dor_rst_gen`` is the only place where a reset is synchronized. ``rst_ni`` asserts
``por_rst_no`` at once and releases it on the second clock edge after ``rst_ni`` rises.
``core_rst_no`` is a register that is low during power-on reset and while the safety manager
asserts ``core_reset_req_i``. It follows the request one edge later and is released one edge
after ``por_rst_no``. The core complex (cores, lockstep, checkpoint, epoch logic, store buffer,
replay log, retry and rollback) runs on ``core_rst_no``. Everything else, these register blocks
and the safety manager included, runs on ``por_rst_no``, so a core reset leaves them untouched.

Both resets are built three times, because one upset of a last stage would otherwise reset the
whole block, or the core complex, for a cycle. The power-on reset comes from three ``dor_sync``
chains that ``rst_ni`` clears and that load 1, and the core-complex reset from three flops that
each load the voted power-on reset and the request. Each output is the majority of its three
last stages, formed in ``dor_rst_vote``. An upset copy is outvoted and loads the right value
again within two edges (one for the core-complex stage), so no copy needs majority feedback.
When metastability after ``rst_ni`` rises lets the chains release on different edges, the vote
releases on the second of them, as a single chain would, so the timing above is unchanged.

The vote drives asynchronous resets, so a pulse on it, however short, resets every flop behind
it. ``dor_rst_vote`` therefore forms the majority as a NAND of three pair terms, each the NAND
of two copies, and keeps the three pair nets (``keep``), so that synthesis cannot fold one copy
into the term of the other two. Take the power-on reset in normal running, with all copies at 1,
and an upset of copy A to 0. Copies B and C do not move, so their pair net stays at 0 and holds
the output NAND at 1 whatever the other two pair nets do while A switches. With B and C at 0
(in reset), both pair nets that contain A are already held at 1 by B or C, so A cannot move them.
Every copy only rises at a release, and the majority of rising inputs rises once, so the release
has no pulse either. Note that this holds for the netlist only as long as the three pair nets
survive synthesis. Synthesis of ``dor_rst_gen`` on its own maps each vote to three ``nand2``
cells and one ``nand3`` and keeps all nine flops apart, but the flow has no check that fails when
a netlist loses them, and the whole top has not been synthesized with this generator yet.

``dor_sync`` is the two-flop synchronizer wrapper (parameters ``Width`` and ``ResetValue``,
ports ``clk_i``, ``rst_ni``, ``d_i`` and ``q_o``). The periphery uses it for UART RX and SPI MISO,
and the reset generator for the power-on reset. Its output follows the input after two edges.
Its flops are kept, so that synthesis neither merges the chains of a voted synchronizer nor
retimes them. ``dor_sync_tmr`` holds three ``dor_sync`` chains of one input and their bitwise
majority, with the same parameters and ports. The top uses it for ``irq_i``. An upset of one
chain's flop used to reach the VIC as a one-cycle pulse, which an edge source takes as one more
interrupt. Now it is outvoted. A change of the input that the chains catch one edge apart is
still seen once, two or three edges after it, because every chain moves once and the vote
follows the second.

During a power-on reset every output of the three register blocks is low and no request is
answered. A request in the first cycle after ``por_rst_no`` rises is answered normally.

Verification
------------

The testbenches ``tb_vic``, ``tb_timer`` and ``tb_sys`` in ``dv/safety`` use the same
register-fabric driver as the safety manager's, which checks that every response comes one cycle
after its request.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``vic_priority``
     - 400 random steps of enables, priorities, set, clear and acknowledges, each entry confirmed
       by a release, against a reference model of the selection
   * - ``vic_edge_level``
     - level and edge sources, held inputs, an edge in the acknowledge cycle, ``PEND_CLR``
   * - ``vic_ack``
     - tie on priority, only ``CLS_IRQ`` bundles of the right source acknowledge
   * - ``vic_mask``
     - the mask removes ``irq_o.valid`` in the same cycle
   * - ``vic_reset``
     - reset in mid-traffic, reset values, access in the first cycle after reset
   * - ``vic_rollback``
     - an entry undone by a rollback is presented again, a released entry is not, a release in
       the entry's own cycle covers it, an entry verified in the rollback's cycle is undone, a
       retry undoes nothing
   * - ``vic_second_edge``
     - a second rise between the entry's verification and a rollback, and in the cycle of the
       acknowledge, of the rollback and of a release: exactly one more entry after the re-taken
       one, as without the rollback; a third rise merges; ``PEND_CLR`` drops the again bit
   * - ``vic_pend_set_again``
     - ``PEND_SET`` on an edge source: with a rise in the same cycle, while pending, after the
       acknowledge and in the cycles of the acknowledge, the rollback and the release, while
       the again bit is set and before a re-taken entry, each followed by a rollback or a
       release. A rise in the cycle of a ``PEND_CLR``, and ``PEND_SET`` of a level source in
       the acknowledge cycle
   * - ``vic_reserved``
     - sources 6 to 15 with ``PEND_SET`` bits, rising and high inputs as edge and level sources,
       type changes, and entry bundles followed by a release or a rollback: ``PENDING``,
       ``RAW`` and ``ACTIVE`` stay zero
   * - ``vic_upset``
     - every bit of one copy of the triplicated state flipped in each cycle of the rollback
       test in turn, with ``irq_o`` and the register responses equal to the run without an
       upset
   * - ``vic_config_upset``
     - every bit of one copy of the enable, type and priority registers flipped in each cycle of
       the rollback test in turn, with ``irq_o`` and the register responses equal to the run
       without an upset
   * - ``timer_count``
     - cycle and microsecond counters against the testbench's count, carry into the high word,
       reads without side effects
   * - ``timer_tick``
     - tick spacing, period count, phase, restart on a new period, disable
   * - ``timer_reset``
     - reset in mid-traffic, access in the first cycle after reset
   * - ``sys_regs``, ``sys_small_regs``
     - identification and build words of both builds, configuration, statistics, status
   * - ``sys_tmr``
     - mismatch reports driven on ``tmr_unit_i``: a one-cycle report counts once and sets
       nothing; reports in two of three cycles, held and every other cycle, set ``TMR_STUCK``
       once with one ``ERR_TMR_STUCK`` event and its detail and parity; no event or count while
       marked; clear and re-raise; a detection in the cycle of the clear; the count leaves out
       marked units; several units in one cycle; the copy mismatch output of the block itself
   * - ``sys_upset``, ``sys_small_upset``
     - every bit of each copy of the triplicated configuration inverted in turn, twice. The
       configuration output never moves, the copies agree after the next edge, and every
       register reads back as written
   * - ``timer_upset``
     - each copy of the enable and period inverted in turn while ticks run at period 50. The
       ticks stay 50 cycles apart and the copies agree after the next edge
   * - ``timer_state_upset``
     - a random bit of one copy of the phase, the period count, the tick, both counter halves
       and the response, each in turn four times, while ticks run at period 50 and
       ``CYCLE_LO`` is read around every upset. The ticks stay 50 cycles apart, and
       ``PERIOD_COUNT`` and ``CYCLE_LO`` match the testbench's own counts
   * - ``sys_rst_gen``
     - power-on reset assertion and release timing, a core reset alone
   * - ``sys_sync``
     - synchronizer delay and reset value, reset in mid-traffic, first-cycle access
   * - ``sys_rst_gen_upset``
     - each stage of each copy of both resets flipped in turn, with the core reset released and
       held. Neither output changes value, and every copy is back within three cycles. The
       simulation has no gate delays, so it cannot show a pulse of the vote itself
   * - ``sys_sync_upset``
     - the voted synchronizer's delay, then twelve upsets of either stage of one chain, half of
       them followed by a change of the input. The output changes exactly six times, once per
       input change, and always by the whole input word

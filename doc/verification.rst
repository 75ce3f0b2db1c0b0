Verification
============

Doric-DCLS is verified against a reference instruction-set model that was written from the
architecture and the register headers, without reading the RTL. The top-level testbench loads a
program into the TCMs over APB, runs it, and checks every verified retire of the core complex
against the model. Where the program controls the spacecraft, a rigid-body plant and behavioural
sensor and actuator models close the loop and the test checks the final attitude.

Reference model
---------------

The model (``dv/ref``) is an RV32IMC instruction-set simulator in C with M and U modes, the
machine CSRs of the core, an 8-entry PMP (TOR, NA4, NAPOT and lock), every synchronous trap,
``mret``, ``wfi`` and vectored interrupt entry. It is called from SystemVerilog through DPI-C.
Each step returns a commit record (PC, next PC, instruction, destination and value, store address,
data and strobes, load address, trap cause and value).

Device loads (the device register region, the AHB device region and the counter CSRs, which the
core reads as loads of the timer block) take the value that the design saw, so the model never
simulates a device. The testbench feeds that value in before the step. It does the same for an
interrupt entry and for an AHB error response to a load, which the design reports as a precise
load access fault.

Every step is kept in a journal. A commit event makes the steps up to its tag final, and a
rollback undoes every step since the last commit, memory writes included, so the model returns
to the architectural state of the last epoch commit.

The choices below are not fixed by the architecture and are made the same way in the tests.
They must be confirmed against the core's own description.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Model behaviour
   * - ``mtval`` on a trap
     - The instruction bits for an illegal instruction (the 16-bit parcel for a compressed one),
       the address for misaligned accesses and access faults, the PC for ``ebreak``, zero for
       ``ecall`` and interrupts.
   * - ``ecall`` and ``ebreak``
     - A trap entry (class ``CLS_TRAP``). The scoreboard also accepts ``CLS_SYSTEM``.
   * - ``wfi`` and ``mret`` in U mode
     - Illegal instruction.
   * - ``mstatus.MPP`` written with 01 or 10
     - Reads back as U.
   * - ``mtvec`` modes 2 and 3
     - Bit 1 is dropped, so the mode reads back as direct or vectored.
   * - Unimplemented CSR, including ``mip``
     - Illegal instruction. ``mvendorid`` to ``mhartid`` read as zero.
   * - ``mcycle`` and ``mcycleh`` writes
     - Ignored. Reads are device loads of CYCLE_LO and CYCLE_HI.
   * - ``minstret``
     - Counts retired instructions, not trap or interrupt entries. A write to it replaces the
       count of the writing instruction.
   * - Misaligned access that is also outside every region
     - Misaligned exception first.

Cross-check against QEMU
------------------------

Spike is not served by any reachable package registry, so the model is cross-checked against
QEMU's riscv32 system emulator (Debian package qemu-system-misc, QEMU 10.0) with ``make
iss-check``. This target is not part of CI. It builds each assembly test a second time with the
TCMs placed in QEMU's RAM (ITCM at 0x8000_0000, DTCM at 0x8010_0000, result word at
0x8020_0000), runs it on the model with the same map and on QEMU's ``virt`` machine with one
instruction per block, and compares the PC and all 31 registers after every instruction. The
first 31 instructions clear the registers and are compared by PC only, because QEMU's boot ROM
leaves values in a few registers. A fetch that faults appears as a step in the model and not in
QEMU's log, and the comparison allows for that.

QEMU differs from the core in three places, so these checks are built only into the chip image
and are run by the model alone: QEMU completes misaligned loads and stores, keeps ``mepc`` bit 0
as written, and has a different ``misa`` and ``mie``. QEMU's CPU is run with every extension
beyond RV32IMC and U mode turned off.

``make iss-check`` was run and matched on all six programs (isa_alu 374 instructions, isa_muldiv
327, isa_branch 164, isa_mem 695, isa_rvc 153, exc_traps 733).

Software
--------

Programs are built with riscv64-unknown-elf-gcc for ``rv32imc_zicsr_zifencei`` and ``ilp32``
into ``build/sw``. GCC 14 needs the explicit Zicsr and Zifencei names for the CSR and
``fence.i`` instructions that the core implements. One image serves both builds: code and
read-only data sit in the first 32 KiB of ITCM, and data, bss and the stack in the first 32 KiB
of DTCM. The start-up code copies the data section out of ITCM, so a reboot from ITCM starts
clean. A program ends by storing its result to 0x8000_0000 on the AHB device region, where 1
means pass and any other value is a failure code (the test number shifted left by 8 for the
assembly tests).

The core complex stays in reset after power-on until the host sets ``SYS.RUN``, so the testbench
loads the image over the APB first and then writes that bit. The control law takes its register
offsets from the block headers. It runs once per sample set (VIC source 1) rather than once per
tick, so its snapshot latch never races the SPI reads of the same tick. Its rate gain is written
as 45/3 with the divisor kept in data, so every step executes a real division by a multiple of 3.
``control_short`` (twelve periods of 6,000 cycles) and ``control_bench`` (sixteen steps back to
back) are built from the same source for the fault runs and the overhead measurement.
``control_baud`` is ``control_short`` with ``BAUD_DIV`` set to 41 before the first release.

Testbench
---------

``tb_dcls_top`` contains the following models.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Behaviour
   * - APB host
     - Blocking read and write tasks. Loads the ITCM image once the TCMs have cleared themselves
       after reset (8,192 cycles). With ``+fill`` it also writes every other TCM word with zero.
   * - AHB subordinate
     - Memory, the result mailbox, a device at 0x8000_0100 whose every read returns the next
       value of a counter, random wait states, an address range with error responses and an
       address that holds HREADY low for good. It checks that an address phase seen with HREADY
       low is held unchanged until HREADY is high, and every test fails on a violation.
   * - SPI sensors
     - Three 16-bit signed axes, high byte first, after the command byte, in any CPOL and CPHA.
       Gyros have 10,000 LSB per rad/s. Noise, a one-sample spike, a stuck value and a dropout
       (MISO high) can be set per channel.
   * - Star trackers
     - Frames of 0x7E, length, payload and CRC-16/CCITT over length and payload, 8N1 at
       64 cycles a bit. The payload is the plant's quaternion, scalar first, in Q15. A frame can
       be sent with a corrupted CRC.
   * - Wheels
     - Decode frames of 0xA5, wheel number, 16-bit command, sequence and CRC, count CRC,
       framing, sync and wheel-number errors, honour the inhibit line and integrate speed.
       Full-scale command is 0.01 N m.
   * - Magnetorquers
     - Flag shoot-through on either leg and measure the signed duty.
   * - Plant
     - Rigid body with principal inertia 0.02, 0.025 and 0.03 kg m^2, Euler's equations and
       quaternion kinematics, explicit fixed step, renormalised every step.
   * - Scoreboard
     - Steps the model on every entry of the verified retire stream (``vret``), compares it, and
       holds each difference until the epoch that contains it commits (``commit``). A rollback
       (``rewind`` with ``rollback`` set) discards the held differences and returns the model to
       the last commit. With checkpointing off every entry is final at once. Stores to the AHB
       regions are released at commit and must then appear on the AHB pins in the same order
       with the same address, strobes and data. A write that appears earlier fails the test.
       At a core reset every difference still held fails the test. The AHB manager is flushed,
       not reset, so the released stores it has taken (counted at its request handshake up to
       the cycle the reset is requested) are still expected on the pins, and the rest are
       expected dropped. Before its final check a test waits up to 4,000 cycles for the stores
       the manager still holds.

The plant runs 640 times faster than chip time. It takes a step every 640 cycles, which is
6.4 ms of plant time, and a control period of 10,000 cycles is 0.1 s of plant time. The control
law closes the loop at a natural frequency of about 1 rad/s with damping near 0.9, so a
ten-degree slew settles within about 50 periods (half a million cycles).

Every test has a cycle watchdog (``+max_cycles``) that fails it. A test chooses its scenario with
``+test=NAME``. Checkpointing is turned off by register before the cores start with
``+ckpt_off``.

The testbench also checks the safe pattern in every cycle: while ``safe_mode_o`` is high every
wheel is inhibited and every gate is low, the wheel lines are idle in the cycle it rises, and the
core complex is in reset from the third cycle on. ``HTRANS`` must be IDLE while the core complex
is in reset (after its first cycle), and ``PREADY`` must stay low during the power-on reset.

The wheel transmitter tests and ``top_safe_frame_<build>`` also time the idle gap at a wheel's
pin. It counts from the first cycle in which the line must be idle, which is the cycle after a
failed check or the cycle in which the inhibit line rises, to the next start bit, and the start
bit must fall 32 x ``BAUD_DIV`` to 32 x ``BAUD_DIV`` + 2 cycles after it. The lower bound is the
gap of the specification, and the two cycles allow for the start of the next frame, whose
latency the specification leaves open. Where the next frame waits for a release, or a later
failure starts the gap again, only the lower bound applies.

Recovery model
--------------

The transaction-level model (``dor_recovery_model`` in ``dv/tb/dor_tlm_pkg.sv``) holds the
escalation ladder of the safety manager as the architecture and the safety manager's description
give it: the class of every source (the hardwired minimum, raised by a test through ``CLASS``),
the states run, rollback, drain, hold and safe, the checkpoint-valid condition, the rollback count
and the pending rollback, the reboot window and the checkpoint enable. It predicts the fault log entry by entry
(source, class and the detail bits that the specification fixes), the number of retries,
rollbacks and core resets, and the safe-mode entry. When every event reaches the log, it also
predicts each entry's sequence number, and a test that knows the cycle of each event's arrival
gives it the timestamps. Every entry must read without a double-error flag unless the test told
the model that it planted two flips in one stored word. That entry must then read with the
flag of that word in word 3 and bit 14 of word 0 (and the detail-bad flag for the detail word),
and only the fields of that word go unchecked.

The model takes three kinds of input. The test tells it what it planted (a flip in a core result,
a comparator flip, an event through ``INJ_EVENT``) and what that must cause by the specification
(an AHB timeout, a late watchdog). The testbench feeds it the transactions of the recovery path:
every retry and rollback on the rewind stream, every epoch commit, and the release of a core
reset on ``core_reset_o``. Tests that need the ladder's timing exactly also report every rollback
request, and the model then counts a pending rollback at its request as the ladder does. From
these it decides what the ladder must do next, for example that a third rollback-class error
before the first commit after two rollbacks must become ``ERR_ROLLBACK_FAIL`` and a core reset,
that one during a rollback starts the next rollback when the running one ends, or safe mode
inside the reboot window.

A few rules are fixed in the model and checked by it. A planted result flip must give exactly one
retry and no other. One instruction is retried at most twice, and a rollback clears its count as it
does in the retry sequencer. With a stuck fault the third flag on an instruction is predicted as
``ERR_RETRY_LIMIT``. A retry or a rollback whose wait for idle loads runs out (16 cycles, and
255 + 5 x ``AHB_TIMEOUT`` cycles)
is predicted as ``ERR_RETRY_LIMIT`` or as ``ERR_CKPT_RESTORE`` with all ones as detail. The model
cannot see a load, so the test tells it at the end of each wait whether the AHB pins still owed the
load's answer. A commit during a rollback, or in the cycle in which the ladder takes a
rollback-class error, leaves the count, the checkpointing mode and the valid flag alone, and the
first commit after the rollback takes the checkpoint enable. A test whose program switches
checkpointing has the scoreboard follow that mode. The third flag may also appear in the log as a
residue flag, so residue entries are counted within a range, while every other entry must match in
order. Events lost because their source was still pending (``LOG_LOST``) excuse missing residue
entries only. Safe mode must follow the event that caused it within one to four cycles, which is
checked against the entry's timestamp after the timer has been calibrated with one host read of
``CYCLE_LO``.

The model also holds the triplication reports of the SYS block (``dor_tmr_model``). The test
gives it, cycle by cycle, the units in which a copy it planted differs from the other two, and
the model applies the rules of the specification to them: a rise counts in ``TMR_CORRECTIONS``
unless the unit's ``TMR_STUCK`` bit is already set, and a unit high in two of three consecutive
cycles sets its bit and raises ``ERR_TMR_STUCK`` (log class) with the bits set in that cycle as
detail. A held copy therefore counts once, in its first cycle. The model takes source 22 from the
RTL package and numbers the units in the package's order.

The expected wheel stream is built from the committed stores to the actuator block that the
reference model produced: every ``RELEASE`` gives one frame per wheel with the staged command.
The fault runs also compare the wheel streams with those of a fault-free run of the same program
and seed.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Checks
     - Cover points
   * - ``iss_isa``
     - Every assembly program passes on the model in both memory sizes.
     - Each instruction of RV32IMC, every trap cause, PMP modes and lock, U mode.
   * - ``iss_rollback_mem``, ``iss_rollback_traps``
     - The model through DPI-C. Each epoch (37 and 23 steps) is run, rolled back, checked
       against the last commit and run again.
     - Rollback across stores, ``fence.i`` on patched code, traps and privilege changes.
   * - ``top_<program>_large``, ``top_<program>_small``
     - The six assembly programs on the top. Every verified retire matches the model and the
       residue of every written value is correct.
     - Each instruction class retired, each trap cause, compressed and misaligned 32-bit
       instructions, loads and stores in ITCM and DTCM.
   * - ``top_isa_mem_ahb_wait_<build>``
     - The same with 0 to 7 random AHB wait states.
     - Back-to-back AHB transfers with waits.
   * - ``top_control_<build>``
     - The control law holds the plant through sixty periods of a ten-degree slew (about z in
       the large build, about x in the small build, which has two wheels) and ends within
       0.5 degrees of the target. No wheel frame has a bad CRC, every wheel is commanded, no
       torquer shoots through, and the fault log stays empty.
     - Sample-set interrupt entry, device loads of the voted rates and tracker frame, wheel
       commands and release, watchdog kick and deadline report.
   * - ``top_poll_<build>``, ``top_poll_ckpt_off_<build>``
     - DR-01: 48 rounds of a device store followed at once by a load of the same register (SAFETY,
       VIC and an AHB device), with checkpointing on and off. The program passes within 400
       cycles a round on average, the log is empty, and the cycles per round are reported.
     - Device load behind a buffered device store, epoch close on a waiting load.
   * - ``top_irq_retry_ckpt_off_<build>``
     - DR-02: an ALU flip 40 cycles into every tick handler with checkpointing off. Each flip
       gives one retry, no rollback, the handler result and the interrupted code are right, and
       the log matches the model.
     - Retry inside a handler, ``mret`` after a retry, CSRs reloaded from the verified copy.
   * - ``top_hready_<build>``
     - DR-03: a released store whose data phase never ends. The log must read AHB timeout, late
       watchdog, dropped stores, late watchdog, and the stores dropped at the safe-mode entry,
       and safe mode must come one watchdog timeout after the reboot.
     - AHB timeout, bounded drain with a drop, reset-class error in the reboot window, drop
       count at a safe-mode entry.
   * - ``top_irq_upset_<build>``
     - DR-05: ten flips from 30 cycles before to 10 cycles after a tick entry, alternating
       comparator flips (rollback) and ALU flips (retry) in the large build, ALU flips in the
       small build. Verified interrupt entries, handler runs and ``PERIOD_COUNT`` agree.
     - Retry and rollback of an interrupt entry, edge pending bit kept until the verified entry.
   * - ``top_itcm_patch_<build>``
     - DR-08: four patches of a function in the ITCM, each behind twelve AHB stores with 16 to
       40 wait states, then ``fence.i`` and a call that must return the new value.
     - ``fence.i`` waiting for the drain, fetch of patched code.
   * - ``top_safe_frame_<build>``
     - DR-09: safe mode through ``INJ_EVENT`` with ``ERR_INJECT`` raised to safe, 1,500 cycles
       into a wheel frame. Inhibit, idle lines and gates in the same cycle, a zero frame after
       it that starts at the end of every wheel's gap, no bad CRC, the log entry, and the time
       from the host write.
     - Frame cut, zero safe frame, class raise.
   * - ``top_mtq_pwm_<build>``
     - The program ``mtq_pwm`` sets ``PWM``, ``LIMIT`` and ``CMD`` of every torquer in four
       releases and reads back ``PWM``, ``LIMIT``, ``APPLIED``, ``CMD``, ``CLAMP`` and
       ``CHECK_ERR`` against its own limiter. Periods of 700 to 2,600 cycles and dead times of
       30 to 200 differ per torquer and stay far from the reset values, so a setting that never
       lands fails. The releases give a magnitude clamp, a slew clamp, a reversal, new settings
       at run time and zero duties. After each release a gate model fed with the committed
       stores checks four periods of every torquer: the period exact, each leg driven for
       exactly ``|d|`` and ``PERIOD - |d|`` cycles, every off time ``DEAD_TIME`` or one cycle
       more, the other leg held low, and every gate off at duty 0. The off time before every
       turn-on and shoot-through are checked in every cycle. The host reads ``PWM``, ``LIMIT``
       and ``APPLIED``, and its writes to ``PWM`` are refused and change nothing. Once the
       program passes, safe mode is raised during a high-side pulse and every gate must be low
       from its first cycle. In the
       small build, loads of the twelve torquer registers fault with the address in ``mtval``,
       host accesses to them get an error, and the gate lines stay low through a release.
     - Torquer settings and duties written at run time, torquer clamps, reversal with dead
       time, safe mode over a driving torquer.
   * - ``top_ahb_errors_<build>``
     - A load answered with ERROR traps precisely (cause 5, ``mtval`` the address, destination
       unchanged). A store answered with ERROR retires, is logged as ``ERR_AHB_STORE`` with its
       address and raises VIC source 5.
     - Precise load fault, imprecise store error, store-error interrupt.
   * - ``top_apb_race_<build>``
     - The host writes and reads its own DTCM words, reads the core's DTCM words (never older
       than the last value seen), reads the ITCM image and writes a VIC register while the core
       runs stores, loads and register accesses of its own.
     - APB and core on one TCM and one register block at once.
   * - ``top_wdog_<build>``
     - An early kick, a wrong key and no kick, each a core reset (reboot window off), then two
       missed deadlines. Log entries with their causes and miss counts, ``SYS.CORE_RESETS``,
       and the late expiry one timeout after the reboot.
     - Every watchdog cause, deadline arming and misses, reboot into the next phase.
   * - ``top_reset_por_<build>``
     - Power-on reset 3,000 cycles into mixed traffic, with a host read of ``SYS.ID`` that starts
       in reset and is served after it. The ITCM keeps its image, ``SYS.RUN`` is cleared, and the
       program passes after a second start.
     - Power-on reset alone in mid-traffic, first-cycle access.
   * - ``top_reset_core_<build>``
     - Core reset alone (``ERR_INJECT`` raised to the reset class) in mid-traffic. Host reads
       during the reset and in the first cycle after it, no AHB request taken during it and at
       most the two transfers the manager held issued, the program passes after the reboot, the
       log and ``SYS.CORE_RESETS`` match.
     - Core reset alone in mid-traffic, first-cycle access.
   * - ``top_reset_ahb_<build>``
     - As ``top_reset_core_<build>`` with 30 wait states on every AHB data phase from cycle 1,500
       on. The error is injected while an address phase waits, and the subordinate holds the
       data phase four cycles into the reset. The address phase must stay on the bus until
       ``HREADY``, and the AHB writes must match the reference model.
     - Core reset during an AHB wait state, released stores held by the manager.
   * - ``top_store_drop_<build>``
     - The program ``store_drop`` makes twelve AHB stores that one commit releases, at 200
       wait states each, and the host forces a core reset (``ERR_INJECT`` raised to the reset
       class) once the first is on the bus. The rebooted program makes no scratch store. The
       ``ERR_STORE_DROP`` detail must equal the released stores that never appear in the AHB
       record and must not be zero, and at most three may be written after the reset began.
       Both builds drop 7 of the 12 and write 3 after the reset began.
     - Bounded drain with a drop at a core reset, stores held by the flushed manager.
   * - ``top_random_init_<build>``
     - ``isa_alu`` started from a random initial state of every flop.
     - Reset of every control flop.
   * - ``top_overhead_<build>``
     - Sixteen control steps timed with checkpointing on and again with it off by register. The
       ratio must not exceed 1.04.
     - Use case 2 overhead target.
   * - ``top_uc1_<build>``
     - Use case 1 in CI: a fault-free run of ``control_short`` with fixed sensor inputs writes the
       wheel streams, then a run with six flips (ALU, multiplier, divider results and register
       entries, random bit of value or residue) must match them and the reference model, with at
       least 99 % of flips recovered without rollback.
     - Flips in each unit during the control law.
   * - ``top_uc2_large``
     - Use case 2 in CI: a fault-free run of ``control_short`` writes the wheel stream and the AHB
       writes, then a run with eight flop bits flipped, drawn from every flop of both cores, must
       reproduce both, match the reference model, and resume commits less than 400 cycles after
       each detection.
     - Flop upsets caught by lockstep or the residue checks, rollback and retry latency.
   * - ``top_uc2_legacy<seed>_large``
     - The same with ten flips from the earlier list of 50 core registers, on the five seeds that
       escaped with it (36, 72, 145, 49 and 95).
     - The known escapes stay in CI until they are fixed.
   * - ``top_uc2_flop_list``
     - The flip list is generated again from the design and must equal the committed one.
     - A register added, removed or resized without ``make flop-list``.
   * - ``top_log_index_upset_large``
     - Bit 3 of the first copy of the fault log's write index is flipped in the first control
       step of the use-case-2 run (block campaign seed 74, flip 1). No event is expected, the
       wheel, AHB and gate streams must equal the fault-free run, the fault log must equal the
       model's, and no design assertion may fire.
     - An upset of the log's own state.
   * - ``top_log_upset_<build>``
     - The core idles while the host raises 29 ``ERR_INJECT`` events through ``INJ_EVENT``, one
       at a time. Each of the first 15 after a reference event takes one flipped bit in a
       collector stage while it holds the event: the check, detail and parity fields of the
       holding detail word, the check, class and timestamp fields of the holding class word,
       the same six fields of the write stage's detail and class words, and each copy of the
       write stage's triplicated source in turn. The next nine take one flipped bit of one field
       of their stored entry after ``LOG_FILL`` shows it written (source, sequence number and
       check bits of the source word, detail, parity and check bits of the detail word, class,
       timestamp and check bits of the class word). Three more take two flips in one stored
       word each, one per word, and the last takes none. The log read back must equal the
       model's in source, class, sequence number, detail, detail-bad flag, timestamp and word 3,
       with the double-error flags only on the three planted entries, and ``LOG_LOST`` must be 0.
     - SECDED fault log entries from the holding registers through the stored words.
   * - ``top_sensor_rsp_upset_large``
     - The valid bit of the first copy of the sensor unit's triplicated register response is
       flipped in the first control step (block campaign seed 76, flip 7), with the checks of
       ``top_log_index_upset_large``. The flip reaches one copy only, because the response is
       triplicated, and the test passes.
     - A register response that no request asked for.
   * - ``top_uc3_<build>``
     - Use case 3: the ALU flip fired without a break from the host, which behaves as a stuck
       adder bit. Retries, rollback, core reset and safe mode as the model predicts, the log
       exact, the safe pattern within 2,000 cycles of the onset.
     - The whole ladder from one permanent fault.
   * - ``top_uc3_worst_<build>``
     - Use case 3 through its longest path (review row RB-8). The program ``uc3_worst`` drains
       its buffer with a fence and makes twelve AHB stores, so the twelfth closes the epoch at
       the watermark and the commit releases all twelve at 200 wait states each. The next
       epoch holds 126 loads, multiplies and shifts, none of which uses the ALU, and then the
       add that meets the stuck bit as the epoch's 127th instruction. The testbench fires the
       ALU flip only while the main core is in that stretch, so the flip always waits for the
       add, as a stuck bit would that the program's other adds never expose. Retries,
       rollbacks, the drain, the core reset and safe mode as the model predicts, the log exact,
       two rollbacks before the core reset and two after it, the safe pattern within 2,000
       cycles of the first flag, and each ``ERR_STORE_DROP`` detail equal to the released
       stores that the scoreboard saw dropped. See below.
     - Worst-case time from a permanent fault to the safe pattern.
   * - ``top_uc3_irq_<build>``
     - Use case 3 with the safety interrupt on for every source (``IRQ_ENABLE`` all ones, VIC
       source 4 enabled). The program ``uc3_irq`` runs the control law with the watchdog on and
       computes between control steps with interrupts enabled, so the stuck bit is met where an
       interrupt can be taken. Its safety handler kicks the watchdog, reads the newest log entry
       and clears the sticky bits it saw. An ``INJ_EVENT`` before the fault must run the handler
       once, and the handler must read that entry. The model checks that no interrupt entry is
       verified while a retry count is held or the rollback budget is in use, and the commit of
       an entry taken against that rule does not clear its budget. Then as
       ``top_uc3_<build>``: two rollbacks, one core reset, the log exact and the safe pattern
       within 2,000 cycles of the first flag. The safe pattern comes 198 cycles after the first
       flag in the large build and 196 in the small one, and no entry is taken against the rule.
     - The ladder with the safety interrupt on.
   * - ``top_uc3_ahb_load_<build>``, ``top_uc3_ahb_load_alone_<build>``
     - Use case 3 with a load of AHB memory behind every execution of the stuck add (review row
       R10-2), at 200 wait states. The program ``uc3_ahb_load`` is ``uc3_worst`` with the load
       added, and ``uc3_ahb_load_alone`` leaves out the twelve stores, so that the load has the
       bus to itself. The load leaves before the add's flag, and the test fails unless it is
       still unanswered at the first flag. At the end of each retry's and rollback's wait for
       idle loads the testbench gives the model the reads that the AHB pins left open, and the
       model decides by their region whether the wait ran out. A load from AHB memory holds
       neither wait. A read that would hold one and is answered within four cycles of its end
       leaves the case undecided and fails the test. As for ``top_uc3_worst_<build>``, the log
       must match the model, the path must take four rollbacks and one core reset, each
       ``ERR_STORE_DROP`` detail must equal the stores that the scoreboard saw dropped (none
       without the stores), and the safe pattern must come within 2,000 cycles of the first
       flag. See below.
     - Loads that hold the retry and the rollback.
   * - ``top_ahb_load_retry_<build>``
     - Review row R10-2. The program ``ahb_load_recovery`` releases a wheel command to every
       wheel, runs the region of ``uc3_worst`` with the AHB load behind its add, and releases a
       second command. The bus runs at 200 wait states, so the load waits behind the twelve
       released stores. The testbench fires one ALU flip once the main core is in the region,
       so the add takes it. The test fails unless the load, seen leaving the main core, is still
       unanswered by the AHB pins at the flag and at the retry's rewind, and prints both cycles.
       Exactly one retry, no rollback, no core reset and no ``ERR_CKPT_RESTORE``, the log equal
       to the model's, and the wheel frames and AHB writes equal to a fault-free run of the same
       build and settings.
     - A transient flag before an outstanding AHB memory load is retried.
   * - ``top_ahb_load_rollback_<build>``
     - As ``top_ahb_load_retry_<build>`` with no flip. Forty cycles after the load leaves the
       main core, the host raises ``ERR_INJECT`` at the rollback class through ``INJ_EVENT``,
       while the load waits behind the stores. The load must be unanswered at the event and at
       the rollback's rewind. Exactly one rollback, no retry, no core reset and no
       ``ERR_CKPT_RESTORE``, the log equal to the model's, and the streams equal to the
       fault-free run.
     - A rollback with an outstanding AHB memory load.
   * - ``top_vic_reserved_<build>``
     - The program ``vic_reserved`` opens interrupts with a handler that counts every entry. The
       host gives sources 6 to 15 the top priority and writes ``PEND_SET`` and ``ENABLE`` =
       0x0000_FFC0 with the sources of edge type, of level type and changed back to edge. The
       core then does the same itself. ``PENDING`` and ``RAW`` must read 0 in bits 15:6 after
       every step, ``ACTIVE.VALID`` 0, and no interrupt entry may be taken or verified.
     - Reserved sources never pend, whatever sets them.
   * - ``top_addr_fifo_checker_large``, ``top_addr_fifo_main_<build>``
     - Review row HG-1 and review case 6. The program ``addr_fifo`` reads the popping device at
       0x8000_0100 200 times in straight-line code and stores the sum. After 40 pops the host
       fires one flip of bit 12 of the ADDR unit in the checker or in the main core. Exactly
       one retry (``SYS.RETRIES`` 1), no rollback, no ``ERR_LOCKSTEP``, 200 pops, and the sum
       and AHB memory writes equal to the values computed in the testbench.
     - A device read whose address fails its check in one core is retried before it reaches
       the device.
   * - ``top_addr_wait_checker_large``, ``top_addr_wait_main_<build>``
     - The program ``addr_wait`` fills a table of 32 words in AHB memory and loads it back in
       straight-line code, with 120 wait states on every transfer. Once the second load is on
       the bus, the host fires one flip of bit 8 of the ADDR unit in the checker or the main
       core. Checks as for ``top_addr_fifo_*``.
     - A request mismatch explained by a failed address check settles as a retry when the bus
       answers after the 64-cycle hold.
   * - ``top_addr_random_<build>``
     - The program ``addr_random`` runs 360 random loads and stores over a table of 64 words in
       AHB memory, with 20 to 79 wait states on every transfer. Between the program's two
       markers the host fires an ADDR flip every 300 to 600 cycles at a random core (the main
       core in the small build) and a random bit from 2 to 29, drawn from seed 7 by the
       testbench's own generator, each after the one before has ended. One retry per flip, no
       rollback, no ``ERR_LOCKSTEP``, and the result and every AHB memory write equal to those
       computed in the testbench.
     - Address flips of either core on loads, stores and branches under a slow bus.
   * - ``top_slow_read_<build>``, ``top_slow_read_late_<build>``
     - The program ``slow_read`` reads the popping device at 0x8000_1000 twelve times, each
       after a ``fence``, and stores every running sum to AHB memory. The device holds each
       read 600 wait states and ``AHB_TIMEOUT`` is 1,000. The host raises ``ERR_INJECT`` at the
       rollback class 100 cycles into the data phase of the third read (200 cycles into the
       seventh for the late variant). The read must be in its data phase at the event, the
       device popped exactly twelve times, each sum equal to the sum of the device's values
       and written once, one rollback, ``SYS.ROLLBACKS`` 1, ``SYS.CORE_RESETS`` 0, no safe
       mode, no ``ERR_CKPT_RESTORE`` or ``ERR_ROLLBACK_FAIL``, and the log equal to the model's.
     - A rollback that waits for a device read on the bus and replays it.
   * - ``top_slow_read_300_<build>``
     - As ``top_slow_read_<build>`` with 300 wait states, which end within the rollback's
       255-cycle wait.
     - The same rollback with a device read answered inside the wait.
   * - ``top_slow_read_queued_<build>``
     - The program ``slow_read_queued`` puts eight stores to AHB memory before every device
       read, and every transfer takes 200 wait states. The event comes 40 cycles after the
       third device load leaves the main core, while its read still waits behind the stores
       with no address phase on the bus. Checks as for ``top_slow_read_<build>``.
     - A rollback over a device read queued behind released stores.
   * - ``top_slow_read_timeout_<build>``
     - The program ``slow_read_timeout`` reads the device four times with ``AHB_TIMEOUT`` at
       100, and the device answers after 3,000 cycles. The event comes 50 cycles into the
       second read. Every read must end in ``ERR_AHB_TIMEOUT`` with detail 0x8000_1000 and a
       load access fault with that address in ``mtval``, including the re-executed load from
       the logged error, the device popped four times, one rollback and no core reset.
     - A rollback that waits for a device read's timeout.
   * - ``top_ckpt_off_rollback_irq_<build>``
     - Review row R10-1. The program ``ckpt_off_irq`` switches checkpointing off through
       ``CKPT_CTRL`` in eleven trials, each just after a control tick. The testbench raises
       ``ERR_INJECT`` at the rollback class through ``INJ_EVENT`` so that the ladder takes it
       from twelve cycles before the first commit that could take the new value up to that
       commit's cycle, and judges each trial by where that commit fell. Where it fell in the
       ladder's cycle or during the rollback, the rollback must run, the checkpoint's valid flag
       stay high until a commit after the rollback switches checkpointing off, the VIC's mask be
       low within four cycles of that commit, ``STATUS.AWAIT`` read 0 after it, a tick entry be
       verified within 2,024 cycles (a period of 2,000 and 24 for the entry), no core reset
       follow, and the program's four AHB stores behind the commit each be written once. The
       test fails unless both cases are reached. See below.
     - Checkpointing switched at a commit in a rollback, interrupt mask after the rollback.
   * - ``top_uc6_<build>``
     - Use case 6 in CI: a fault-free run of ``control_slew`` (the control law with the watchdog
       on) with the plant writes the end attitude. A run with the upsets of campaign seed 1
       (results of the ALU, shifter, multiplier and divider, register entries, core flops, in
       either core of the large build) must then end within 0.01 degree of it, with the wheel
       streams, the reference model and the fault log as for use case 2. The test prints the
       seed's plan with the campaign script when it runs and passes it as ``+uc6_plan``, so it
       runs the upsets that ``make campaign-uc6`` runs for seed 1. Neither build takes the
       watchdog allowance.
     - The closed loop under a steady upset rate. Seed 1 gives no watchdog expiry in either
       build, so the reboot and the resumed slew are left to ``top_core_rsp_count_upset_small``.
   * - ``top_uc6_reg_hang_large``
     - The stall of the use-case-6 campaign replayed alone: bit 0 of the checker's x24, which
       holds the address of ``PERIOD_COUNT`` in the main loop, is flipped between two control
       steps. A retry or a rollback must recover it, with no watchdog expiry and no core reset.
     - A device load whose address fails its check only in the checker. Before the ``addr_ok``
       compare (review row HG-1) it stopped both cores with no error event.
   * - ``top_core_rsp_count_upset_small``
     - Upset 41 of use-case-6 campaign seed 2 on the small build alone: bit 1 of the main core's
       ``rsp_count_q`` at cycle 400,354. With ``+uc6_watchdog_only`` the program may run a wrong
       path until the watchdog's core reset has ended. There must be at most one expiry, a core
       reset for it and no safe mode, and the reference model, the wheel frames and the fault log
       must agree outside that span. The end attitude is printed but not bounded after such a
       reboot.
     - The small build's watchdog as the only detector of a core control upset. The upset raises
       no event, the watchdog expires 20,346 cycles later, and the lost control step leaves the
       attitude 0.106 degree off, which the small build's requirements allow.
   * - ``top_fetch_skip_upset_small``
     - Upset 5 of the small-build run that the testbench drew for itself before the CI runs took
       the campaign's plan: bit 0 of the main core's ``u_fetch.skip_q`` at cycle 70,324, alone.
       The end attitude must be within 0.01 degree of the fault-free run, with no allowance.
     - A core control upset in the small build that the watchdog does not see. The core skips an
       instruction, no event is raised, the wrong path still services the watchdog, and the slew
       ends 0.164 degree off. Known failure.
   * - ``top_fetch_pc_upset_small``
     - Upset 3 of use-case-6 campaign seed 16 on the small build alone: bit 9 of the main core's
       ``u_fetch.pc_q`` at cycle 46,046. The verified stream must follow the reference model,
       with no allowance.
     - A core control upset in the small build that the watchdog does not see. The core fetches
       from 0x0e0 where 0x2e0 was due, no event is raised and the watchdog does not expire, and
       the stream leaves the model. Known failure.
   * - ``top_core_tag_upset_small``
     - Upset 58 of the same seed alone: bit 6 of the main core's ``tag_q`` at cycle 570,181.
       With ``+uc6_recover`` there must be no watchdog expiry, no core reset and at least one
       rollback, and the end attitude must be within the target. With
       ``+uc6_first_lockstep=order`` the first ``ERR_LOCKSTEP`` must carry the tag-order detail
       (0x31 in the top byte).
     - The epoch controller's tag-order check, the only detector of a moved core tag in the small
       build.
   * - ``top_core_tag_upset_large``
     - The same upset in the large build, with ``+uc6_recover`` and
       ``+uc6_first_lockstep=compare``: the first ``ERR_LOCKSTEP`` must come from the comparator,
       and no tag-order event may follow.
     - The comparator reporting a moved core tag ahead of the epoch unit.
   * - ``top_retry_count_<build>``
     - RC-2: the program's only division is flagged three times (two retries, the retry limit,
       a rollback), then once more. The last flag must be retried, on the same tag, with no core
       reset, and the log must match the model.
     - Retry count cleared by a rollback.
   * - ``top_late_commit_large``
     - LC-1: s5 is flipped in the main core's register file two to five instructions after an
       epoch end, in a loop whose instructions mostly read it. Where the commit of that epoch is
       held while the verified stream goes past it, a checker CSR upset after the next commit
       rolls back to the checkpoint it wrote. Every commit takes the verified copy of its own
       tag, the retired stream matches the ISS, the program's value chain through the DTCM and its
       sum of FIFO pops check out, and the log matches the model. The test fails when no round
       holds a commit.
     - Commit held by a flag while older instructions are still verified.
   * - ``top_flag_fault_<build>``, ``top_flag_fault_checker_large``
     - RC-1: bit 23 of a store loop's base register is flipped in the main core (both builds) or
       in the checker, so the flagged store also faults. One flagged trap, one retry, no
       rollback, and the log matches the model.
     - Operand flag on an instruction that also faults.
   * - ``top_flag_fault_load_<build>``, ``top_flag_fault_load_checker_large``,
       ``top_flag_fault_ahb_large``
     - The same on a load loop's base register, whose load is answered with a bus error. With
       bit 30 instead the load goes to AHB memory and takes its wait states, with no trap.
     - Operand flag on a load that faults or waits longer than in the other core.
   * - ``top_uc4_<build>``
     - Use case 4, driven from the host with the core complex held in reset: 40 sample sets of noisy gyros with
       a spike, a stuck run and a dropout, and tracker frames of which every fourth has a bad
       CRC. Vote within 1 LSB and vote kind, good axes and stale flag of every gyro after every
       set, health counters and frame counters against the model, stale within two periods.
     - Range, rate and stuck checks, median, mean and single votes, stale entry and recovery.
   * - ``top_uc4_random_s<seed>_<build>``
     - Use case 4 on seeds 1 to 3, cores asleep: 48 sample sets of noisy gyros and magnetometer
       with spikes, stuck axes and dropouts of a whole channel or of single axes at random ticks,
       two gyros faulty at once, and on every tracker receiver good, CRC-corrupted, cut and missing
       frames. Every snapshot register, health and frame counter, vote and stamp against the model
       after every set.
     - Every fault kind on every channel, several faulty gyros, frame timeout, not-fresh frame
       data.
   * - ``top_uc5_scrub_<build>``
     - Use case 5: 18 single flips, data and check bits, in code, data and unused words of both
       TCMs while the control law closes the loop, scrub period 2. Each word rewritten within one
       pass, the pass length within the rate rule, one ``ERR_TCM_CE`` entry per flip stamped at its
       rewrite, ``COUNT`` and ``STICKY``.
     - Correction on fetch, on load and by the scrubber.
   * - ``top_uc5_scrub_pair_<build>``
     - Single flips in the ITCM and the DTCM that both scrubbers rewrite in one cycle. Every
       rewrite counted, and logged or counted as lost.
     - Coincident corrected errors of the two memories.
   * - ``top_uc5_itcm_ue_<build>``
     - An uncorrectable word of the control step, fetched again after its rollback. Rollback
       failure, core reset, reboot at the reset vector, then the same again inside the reboot
       window and safe mode. Log against the model, ``SYS`` and ``COUNT`` registers.
     - Uncorrectable fetch at every rung of the ladder.
   * - ``top_uc5_dtcm_ue_<build>``
     - An uncorrectable data word read by a load in every step. Rollback, rollback failure and core
       reset, after which the start-up copy rewrites the word and the program passes.
     - Uncorrectable load, repair by a whole-word store.
   * - ``top_rb_flip_<build>``, ``top_rb_meet_<build>``, ``top_rb_second_<build>``
     - An ALU flip landing while a rollback restores and during the re-execution (one retry
       each), a flag that a rollback request overtakes (one restore), and a second
       rollback-class event in either phase, which rolls back again, followed by a third in
       the second re-execution (``ERR_ROLLBACK_FAIL``, core reset).
     - Upsets during a rollback.
   * - ``top_vcopy_retry_<build>``, ``top_ckpt_restore_<build>``
     - A verified-copy register flipped just before a retry (``ERR_VCOPY_PARITY``, rollback).
       An epoch-checkpoint entry flipped just before a rollback is corrected in place
       (``ERR_CKPT_WALK`` 0x0001_001F) and restored. Two bits of one entry planted while a
       rollback waits are given up (``ERR_CKPT_WALK`` 0x0002_0000 plus the entry), and the
       restore fails with the checkpoint's tag (``ERR_CKPT_RESTORE``, core reset).
     - Checks at the retry reload and the rollback restore.
   * - ``top_ckpt_rewind_<build>``
     - A checkpoint tag bit flipped in the rollback's check cycle (the rewind is repeated, one
       restore), then a PC bit and a tag bit flipped in the restore cycle (``ERR_VCOPY_PARITY``
       0x0008_001F after the rollback, a second rollback).
     - Checkpoint upsets inside a rollback.
   * - ``top_latecopy_<build>``, ``top_latecopy_check_<build>``
     - A data bit or a check bit of x2 in both copies right after a commit edge. The checkpoint
       is corrected within three cycles, then one rollback or none if x2 is written first, no
       core reset, streams of the fault-free run.
     - The late verified-copy upset at a commit (WR-2).
   * - ``top_vcopy_commit_<build>``
     - A verified-copy flip of a register the program never writes, with a commit falling due
       before the walker's visit. The commit is held, ``ERR_VCOPY_PARITY`` names the entry with
       bit 16 set, and the rollback reloads the copy without a core reset.
     - Verified-copy upset across a commit.
   * - ``top_vcopy_held_<build>``, ``top_vcopy_walk_<build>``
     - Verified-copy flips of registers the program writes (x16 once a round, x14 in the spin
       loop), timed from the walker and from the commits the program's rounds repeat. In the
       first a commit falls due before the walker's visit and before the program writes x16
       again, and a rollback-class event follows the first commit after the recovery. In the
       second the commit falls due between the walker's report and the rollback. No commit
       between the flip and the rollback, one ``ERR_VCOPY_PARITY``, no core reset, and the
       device read once per load. The first test ends with an upset of the hold flag over a
       good copy, which must be reported (detail 0x0004_0000) and rolled back within 12 cycles.
     - Verified-copy upset held across the ladder latency.
   * - ``top_vcopy_irq_<build>``
     - The hold flag is upset as the main core retires an interrupt entry, so the entry's epoch
       is held and rolled back, in three rounds. The handler must still run once per interrupt,
       the device must be read once per load, and at least one entry must be verified in a held
       epoch. The test passes, because the VIC pends an entry again when a rollback undoes it.
     - Hold over an interrupt entry.
   * - ``top_replay_read_<build>``
     - Rollbacks over a verified device read and over one waiting for its AHB response. The
       re-executed load gets the device's value and the device is read once per load.
     - Replay after a rollback, a read outstanding at the rewind.
   * - ``top_irq_reexec_<build>``
     - An interrupt raised during the replay of a rolled-back epoch is entered after the
       replayed load, one raised after a retry is entered once, and the handler count matches.
     - Interrupt masking while replaying, interrupts during re-execution.
   * - ``top_budget_two_<build>``, ``top_budget_three_<build>``
     - Rollback-class events through ``INJ_EVENT`` at the start of each re-execution, before
       its first commit. Two give two rollbacks, no core reset, and the wheel and AHB streams
       of a fault-free run. A third gives ``ERR_ROLLBACK_FAIL`` with detail 0x2 and a core
       reset.
     - Rollback budget.
   * - ``top_budget_during_<build>``, ``top_budget_during_spent_<build>``
     - An event between a rollback request and the restart is kept pending, and the next
       rollback is requested once the running one ends (two rollbacks, no core reset, the
       streams of a fault-free run). A third event during that pending rollback finds the
       budget spent (``ERR_ROLLBACK_FAIL``, core reset).
     - Errors during a rollback.
   * - ``top_irq_fifo_hold_<build>``
     - The handler of ``irq_fifo`` pops the test FIFO with its first load. Its entries are
       undone by a hold-flag upset as the main core retires the entry, and in the large build
       also by a parity upset of a verified-copy CSR word just after the entry, which holds the
       entry's commit while the handler starts. No device read (a register-fabric or AHB
       request, or a replay-log append) between a verified entry and the commit that covers it,
       in any round, every FIFO value popped once, one handler run per interrupt, and the
       streams of a fault-free run. The budget tests and ``top_irq_again_<build>`` run the same
       check. The small build never starts the handler before the rollback (see "The
       interrupt-entry hold in the small build" below).
     - Device reads held behind an interrupt entry.
   * - ``top_irq_again_<build>``
     - A second rise of the source two cycles after the entry is verified, in rounds with and
       without a rollback that undoes the entry. One handler run per rise, one FIFO pop per
       run, and the streams of a fault-free run.
     - Second edge over a rollback.
   * - ``top_div_<build>``
     - A flip of the divider's working register in mid-iteration, in either core, is retried at
       the division. A CSR difference raised while a core divides rolls back with the divider
       busy (large build).
     - Flush of a running division, divider checks.
   * - ``top_sb_full_<build>``
     - Bursts of 24 AHB stores with the watermark at zero and slow drains. The buffer fills
       while stores wait for verification, epochs end at a store, and the AHB writes match.
     - Epoch closed by a full store buffer while verification lags.
   * - ``top_tcm_race_<build>``
     - DR-07: stores to a DTCM word with a planted single-bit error, then a load after 0 to 7
       nops. Whole-word and byte drains granted between the load's read and its rewrite, and
       the stored value survives.
     - Drain against a demand-read correction.
   * - ``top_tcm_scrub_race_<build>``
     - DR-07: the scrubber at one word a cycle comes by a DTCM word with a planted single-bit
       error just as a store to it is released. Drains offered between the scrub read and its
       rewrite, and the stored value survives.
     - Drain against a scrub correction.
   * - ``top_dr04_last_large``
     - DR-04: a checker flip on the 128th instruction of an epoch is retried at that
       instruction, the epoch commits at the 127th, and nothing rolls back.
     - Flag on the last instruction of a full epoch.
   * - ``top_dr11_csr_large``
     - DR-11: mstatus.MIE and mtvec of either core flipped mid-epoch. Each is a lockstep
       mismatch and a rollback with no commit in between, and interrupts after it enter right.
     - CSR flops of both cores.
   * - ``top_dr11_ckpt_<build>``, ``top_dr11_vcopy_<build>``
     - DR-11: every CSR word of the epoch checkpoint, corrected within three cycles
       (``ERR_CKPT_WALK`` 0x0001_0000 plus the entry, no close), and of the verified copy
       (``ERR_VCOPY_PARITY``, rollback), flipped just before the walker's visit.
     - CSR entries of both copies.
   * - ``top_path_router_<build>``, ``top_path_match_<build>``, ``top_path_log_ptr_<build>``,
       ``top_path_log_entry_<build>``, ``top_path_ostage_<build>``, ``top_path_ahb_<build>``,
       ``top_path_dtcm_<build>``, ``top_path_regbus_<build>``
     - EH-7 to EH-10: eleven upsets a run, one per control step of ``control_short``, of the
       data router's slots and pointers, the match queue, the replay log's pointers and entry
       tags, the store buffer's output stage, the AHB manager's state, the DTCM's two store
       stages and the register fabric's route. The copy and the bit change with the step. No
       error event, no rollback, no core reset, and the wheel and AHB streams of a fault-free
       run of the same build. Every one of these registers is in the small build too, where
       the copies are forced by name because the flop list covers the large build only. A
       register that is narrower there would take the planned bit modulo its width, and none
       of the planned bits needed it.
     - Upsets between the verified commit and the pins.
   * - ``top_wheeltx_shift_stop_large``, ``top_wheeltx_shift_data_large``,
       ``top_wheeltx_shift_start_large``, ``top_wheeltx_crc_large``, ``top_wheeltx_pending_large``
     - WT-1 to WT-3: one bit of wheel 1's shift register (stop, data or start bit of the
       command's high byte) or CRC register, flipped in two of its three copies, or one copy of
       the pending flag, in or just after its seventh frame of ``control_short``. Every wheel
       accepts exactly the committed commands under consecutive numbers, the cut frame through
       its resend, and exactly one ``ERR_ACT_CHECK`` names wheel 1. The resend's start bit
       ends the gap, 2,049 cycles after its first idle cycle at 64 cycles a bit. A copy upset of a
       triplicated flag raises none. The log matches the model. Both builds, with bit-count,
       limit-copy and baud-copy upsets besides.
     - Checks of the wheel transmitter's voted state.
   * - ``top_wheeltx_cut_first_<build>``, ``top_wheeltx_cut_middle_<build>``,
       ``top_wheeltx_cut_last_<build>``, ``top_wheeltx_cut_baud_<build>``
     - Cuts of wheel 1's seventh frame, timed from the falling edge of the frame's first start
       bit at the pin: a CRC failure in cycle 0 of a data bit, a shift register failure in cycle
       32 of one and a bit counter failure in cycle 62 of a stop bit, so that the line idles from
       the bit's last cycle. A bit-time count carried across the cut would shorten the gap by one
       cycle, half a bit and almost a bit, and only the last two leave the window. ``cut_baud``
       runs ``control_baud``, which sets ``BAUD_DIV`` to 41, and fails the bit-time counter in
       cycle 20 of a start bit. The test fails when the flip misses its planned cycle. Each
       failure is planted in two copies. The resend starts at the end of the gap, one
       ``ERR_ACT_CHECK`` names wheel 1, and every wheel accepts exactly the committed commands.
     - Cut at the start, middle and end of a bit time, and at a bit time other than the reset
       value.
   * - ``top_wheeltx_idle_state_<build>``, ``top_wheeltx_gap_state_<build>``
     - The frame state of wheel 1 fails while it is idle (the bit-time counter, three bit times
       after its seventh frame) and while it is in a gap (the gap counter, 8.5 bit times after
       a CRC cut). The failure while idle raises one event, sends nothing, and holds the frame
       of the next release until a whole gap has passed. The failure in the gap raises a second
       event, and the resend waits for a whole gap from it. Every wheel accepts exactly the
       committed commands.
     - Frame-state check of an idle wheel and of a wheel in the gap.
   * - ``top_applied_upset_<build>``, ``top_staged_upset_<build>``,
       ``top_wheeltx_count_upset_<build>``, ``top_wheeltx_data_upset_<build>``
     - WT-6 and WT-7: one copy of a wheel's applied command and check bits, of a staged
       command right after software wrote it, and in the large build of the torquers' staged
       and applied duties and held duty, in ``control_short``. The transmitter tests flip one
       copy of each group of wheel 0's or wheel 1's registers (bit-time, bit, byte and gap
       counters, state, safe-frame flag, shift register, CRC, frame command, both sequence
       numbers and every parity bit), some in the last character or the last stop bit of a
       frame. No error event, no rollback, no core reset, the wheel, AHB and (large build) gate
       streams of the fault-free run, and every wheel's sequence numbers counting from zero.
     - Upsets of the actuator's commands and transmitter registers.
   * - ``top_tmr_transient_<build>``
     - One copy of a triplicated register of every unit that the build has, then one of each
       other block that reports into the recovery, epoch and bus units (24 flips in the small
       build, 26 in the large), three to a control step of ``control_short``, 400 cycles apart.
       After each flip the host reads ``TMR_CORRECTIONS`` one higher and ``TMR_STUCK`` at 0.
       No error event, no rollback, no core reset, the streams of the fault-free run, and the
       log that the model predicts, which holds no ``ERR_TMR_STUCK``. The test passes.
     - Triplication reports of transient upsets.
   * - ``top_tmr_stuck_<build>``
     - One copy of a setting of the SYS block, the safety manager and the sensor unit, and of
       the main core's halt flag, forced to another value for 300 cycles. Each hold counts once,
       sets its unit's ``TMR_STUCK`` bit and raises one ``ERR_TMR_STUCK`` with that bit as
       detail, stamped during the hold. A hold of the timer's settings while the bus unit's bit
       is set raises nothing and counts nothing, and a hold of SYS after the host cleared the
       bit raises the event again. The host clears the bits three times, once three at a time.
       Log, counts and ``COUNT[22]`` as the model predicts them, no other event, the streams of
       the fault-free run. The test passes.
     - Triplication reports of a stuck copy.
   * - ``top_ahb_wdata_upset_<build>``
     - Bit 13 of one copy of the AHB manager's write data register (``u_hwdata.copy_b_q``,
       given as ``+uc2_flip0`` with its flop-list name) is flipped at the falling edge in the
       data phase of the first AHB write after control step 3 of ``control_short``, which is the
       mailbox write. ``HWDATA`` must not move, the wheel, AHB and (large build) gate streams
       must equal the fault-free run, ``TMR_CORRECTIONS`` must read 1 as the model predicts, and
       no error event, rollback or core reset may follow. The small build flips the copy by its
       path, because the flop list's flip table covers the large build only.
     - An upset of the last stage before ``HWDATA`` while it holds a write.
   * - ``top_apb_rdata_upset_<build>``
     - Bit 22 of one copy of the APB subordinate's read data register (``u_rdata.copy_c_q``) is
       flipped at the falling edge of the ``PREADY`` cycle of a host read of ``SYS.ID``, 100
       cycles into control step 3. ``PRDATA`` must not move and the host must read 0x444F_5201,
       with the other checks of ``top_ahb_wdata_upset_<build>``.
     - An upset of the last stage before ``PRDATA`` while it holds a read.

``make campaign-uc1`` runs the full use-case-1 campaign outside CI: 200 runs of ten flips on each
build against the fault-free streams of ``top_uc1_<build>``, with a summary line per build and
the escapes listed by kind.

The campaign script plans the upsets of a use-case-6 run, and the testbench draws none. The script
draws the gap to the next upset uniformly from 1 to 19,999 cycles, from cycle 10,000 (the cores
have started by then) to cycle 640,000, and the kind of upset uniformly from six: a flip of the
next result of the ALU, the shifter, the multiplier or the divider, or of a register entry (each
through ``INJ_SEL`` and ``INJ_FIRE``, random bit of value or residue), or a flip of one bit of a
core register from the earlier list of 50 (the registers of ``+uc2_population=legacy``). In the
large build each upset picks the main or the checker core at random. The small build draws the same
gaps and kinds for a seed. The testbench leaves out the upsets planned after the program has ended.
Runs of different length are compared at one time: the end attitude is the plant's quaternion at
plant step 950 (608,000 cycles after the start), and the program must have ended before then. The
deviation is the rotation angle between that quaternion and the fault-free one.

The program, ``control_slew``, runs the control law of ``control_law`` in the main loop a flight
program would have. At start it sets the watchdog window to half a control period (5,000
cycles) and the timeout to two periods (20,000). It kicks once per control step, and only when
``WDOG_COUNT`` has reached the window, because the count starts again from zero at a reboot and
a pending sample-set interrupt can bring the first step early. Steps are numbered by
``TIMER.PERIOD_COUNT``, which a core reset leaves alone together with the rest of the timer, the
VIC and the safety manager. A program that finds the timer already running has been rebooted.
It keeps the configuration, waits for the window and kicks, and then takes up the slew at the
period under way, so it ends after the same tick as the fault-free run. The step that the reset
interrupted is lost, unless its interrupt is still pending, in which case it is done at once.

``REBOOT_WINDOW`` is set to the timeout and a quarter period (22,500 cycles). A rebooted program
that never reaches its first kick expires 20,000 cycles after the release, inside the window, and
safe mode follows. One that has kicked once expires no earlier than 25,000 cycles after the
release, so a new upset after the reboot gets a core reset of its own. With a window of four
periods, a second upset that stopped the program 10,000 cycles after a reboot sent the small
build into safe mode, 1.58 degree off the fault-free run.

``ERR_WDOG`` is raised inside the safety manager, so the testbench keeps a watchdog of its own,
built from the safety manager's description and fed by the program's drained writes to the
SAFETY block. Its expiries and early or wrong-key kicks go to the recovery model, which also
takes the program's reboot window. The run fails if ``REBOOT_WINDOW`` reads another value at the
end or the watchdog is off. The program has ended when it reports a pass. A wild program in the
small build can end in its exit with a failure code, and the watchdog then reboots it, so such
a report is counted and the upsets go on. As in the use-case-2 runs, a flop flip pauses the upset core's own
assertions until the first commit after a rollback or core reset, or until 3,000 cycles have
passed with neither (23,000 in the small build, where only the watchdog sees a stopped core).

``make campaign-uc6`` runs 30 seeds on each build outside CI (``UC6_CAMPAIGN_BUILDS`` picks one)
and prints for each build the upsets by kind, the retries, rollbacks, core resets, watchdog
expiries and runs in safe mode, and the mean and worst deviation. Every upset is logged with its
cycle, core and name. ``+uc6_upset0=CYCLE:CORE:WHAT:BIT``, then ``uc6_upset1`` and so on, passes
such a list to the testbench. WHAT is a flop name as logged, ``ALU``, ``SHIFT``, ``MUL``,
``DIV``, or ``x`` with a register number, and ``+uc6_recover`` fails the replay on a watchdog
expiry or a core reset. ``+uc6_plan=FILE`` reads the same plusargs from a file, one a line, as
the script prints them for a seed (for example ``python3 dv/campaign/campaign.py plan uc6
--seed 1 --build small``). A loop run with upsets but with no plan fails.

The use-case-2 runs flip one flop bit once per control step, at a random point in the first 800
cycles after the sample-set interrupt. The bit is drawn uniformly from every flop bit of both
cores, 3,037 bits in each, as synthesis sees them after elaboration (``make flop-list`` writes the
list, ``dv/tb/tb_uc2_flops.svh``, from the synthesis front end and names each struct field). The
fetch, CSR (with the PMP registers), multiplier, divider, register file and the core's own
pipeline and sequencing registers hold flops; the decoder, the load/store unit, the PMP checker
and the residue logic hold none. ``+uc2_population=legacy`` draws from the earlier list of 50
registers instead, in its old order, so its seeds flip the same flops as before.

The testbench forces the flipped value at the falling edge and releases it 1 ps later, so the
flop keeps it until the next rising edge loads the flop again. Which error a flip raises cannot
be known in advance, so the recovery model is fed every error event that reaches the safety
manager and predicts the ladder and the fault log from those.

Each flip must get the response that the safety manager's description gives the highest class
of the events it raised in its window, with the classes as the recovery model holds them. A log
class is only logged and must not be rewound, so ``ERR_CKPT_WALK``, ``ERR_ACT_CHECK`` and
``ERR_SCRUB_UE`` end as "logged, no rewind". A retry class must be retried and not rolled back, a
rollback class rolled back, a reset class must reset the core, and a safe class must enter safe
mode. A rollback that the ladder turns into a core reset because the budget is spent counts as a
reset class, as the model predicts it. Any other response fails the run and is printed with the
flip. The flip line gives the first event, its delay, the class and the response.

The latency of a flip runs from its first error event to the first epoch commit after the rewind
that follows (a retry, a rollback or a core reset). After each flip the wheel frames and AHB writes
seen so far are compared with the fault-free run, and a difference, or a new scoreboard error, is
reported as an escape with the flop, the bit, the cycle and what was seen. A difference that shows
only after the last flip's window is charged to the last flip. ``make campaign-uc2`` runs 520
runs of ten flips outside CI (at least 5,000 flips, drawn as *Fault report*, section "How the
campaigns run", describes) and prints the outcome per
register group, the median and worst latency over every recovery, and the escapes. It fails on any
escape, a missed latency target, fewer than 5,000 flips, or a run that failed or did not finish.

``make campaign-block`` flips the control flops outside the cores that decide what leaves the
block: the epoch controller, the store buffer without its data words and their check bits, the
lockstep comparator, the retry and rollback sequencers, the checkpoint without its two register
images, the data router, the replay log, the TCM control, the AHB manager, the register fabric,
the VIC and timer, the safety manager, the sensor unit and the actuator unit. Each flip picks a
bit of the generated flop list, every bit with the same weight. The pass rule is *Fault
report*'s. The results and
the protection of every flop that corrupted an output are in *Fault report*.

At the end of every run of ``campaign-uc2``, ``campaign-block`` and ``campaign-sweep`` the
testbench reads ``TMR_CORRECTIONS`` and ``TMR_STUCK``. A flip of a copy of a triplicated
register makes the copies differ until the next edge, even in a cycle where the copy is written
anyway, so it counts exactly once. The script fails a run whose count differs from the number
of its flips that hit such a copy (a register ending in ``copy_a_q``, ``copy_b_q`` or
``copy_c_q`` in the flop list), or whose ``TMR_STUCK`` is not clear, and prints a line with the
count and the flips. The flips of a run are a control step apart, so no two of them reach one
unit within three cycles.

Every figure that a test measures is printed on a line beginning ``MEASURE``.

What was run
------------

Every test of the suite was run on both builds with its fixed seed, in the simulator of the suite
(``make test``) and under Verilator (``make coverage-all``). CI runs ``make test`` and, beside it,
``make coverage`` on every unit test and a named subset of the top-level tests (*Coverage*,
sections "Test subset" and "CI"). The tests listed as known failures in the
``Makefile`` fail on the design and stand in the README's known issues, each with its reason.
Every other test passes. The measured figures of the use cases, with the make target that
measured each, are kept in one place, the results table of the README.

Use case 3 at its longest
~~~~~~~~~~~~~~~~~~~~~~~~~

*Safety manager* gives the terms of the time from the first flag to the safe pattern. The
longest path of ``top_uc3_worst_<build>`` reaches every term but one, and with ``DRAIN_BOUND``
at its reset value of 256 the safe pattern comes 1,713 cycles after the first flag in the large
build and 1,719 in the small one, within the 2,000 cycles. The fault log matches the model in
both, with 4 stores dropped at the core reset and 8 at the safe-mode entry, as the scoreboard
counts them. The small build's figures are:

.. list-table:: Use case 3, longest path, small build (cycles after the first flag)
   :header-rows: 1

   * - Step
     - Cycle
     - Takes
   * - three executions, two retries, ``ERR_RETRY_LIMIT``
     - 0 to 32
     - 16 per retry
   * - first rollback and the 127-instruction epoch again
     - 32 to 259
     - 8 to the rewind, 219 to the flag
   * - second rung and rollback
     - 259 to 518
     - 259
   * - third rung, ``ERR_ROLLBACK_FAIL`` (budget spent)
     - 518 to 552
     - 34
   * - drain of the released AHB stores up to ``DRAIN_BOUND``, ``ERR_STORE_DROP``
     - 552 to 812
     - 260
   * - HOLD and the reboot
     - 812 to 822
     - 10
   * - rebooted program to the fault (start-up code, twelve stores, the epoch)
     - 822 to 1,163
     - 341
   * - three rungs with two rollbacks, ``ERR_ROLLBACK_FAIL`` inside the reboot window
     - 1,163 to 1,715
     - 552
   * - safe pattern
     - 1,719
     - 4

The large build differs by a few cycles per rung. The term that is not reached is the wait for
outstanding loads before a rollback (up to 255 + 5 x ``AHB_TIMEOUT`` cycles). A load is outstanding at a flag only when
it is younger than the flagged add and goes to the AHB. The retry waits at most 16 cycles for it
before it raises ``ERR_RETRY_LIMIT``, but the rollback then waits for the same load, so such a load
lengthens the rung (see "A load behind the stuck add" below). Only the drain depends on a setting,
so the path grows cycle for cycle with ``DRAIN_BOUND``. *Safety manager* (section "Escalation
ladder") gives the runs with other values of the bound and the largest value that keeps the path
within 2,000 cycles. With the earlier reset value of 1,024 the drain took 1,028 cycles and the path
2,481 and 2,487.

A load behind the stuck add
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before review row R10-2 was built, the rollback's wait for outstanding loads was the term that
the longest path leaves out, and the figures of the next two paragraphs are those of that design
(commit 4ee498f). ``top_uc3_ahb_load_alone_<build>`` reaches it with a load of AHB memory at 200 wait states behind
every execution of the add. The load leaves before the add's flag, so the retry finds it
outstanding, waits its 16 cycles and raises ``ERR_RETRY_LIMIT`` without retrying. Each rung
therefore runs the add once instead of three times, but the rollback then waits in WAIT until the
load is answered, 202 cycles after the flag, and a rung takes 425 cycles instead of 259. No store
is released, so the core reset does not wait for a drain and no ``ERR_STORE_DROP`` is logged. The
safe pattern comes 2,087 cycles after the first flag in the large build and 2,085 in the small one,
over the 2,000 allowed, and the test is a known failure. The fault log matches the model in both.
The small build's figures are:

.. list-table:: Use case 3 with a load behind the add, small build (cycles after the first flag)
   :header-rows: 1

   * - Step
     - Cycle
     - Takes
   * - the retry's wait runs out, ``ERR_RETRY_LIMIT``
     - 0 to 17
     - 17
   * - rollback request, WAIT until the load is answered, rewind
     - 17 to 204
     - 187
   * - the 127-instruction epoch again, to the next flag
     - 204 to 425
     - 221
   * - second rung
     - 425 to 850
     - 425
   * - third rung, ``ERR_ROLLBACK_FAIL`` (budget spent)
     - 850 to 869
     - 19
   * - core reset with no drain, HOLD and the reboot
     - 869 to 883
     - 14
   * - rebooted program to the fault
     - 883 to 1,212
     - 329
   * - three rungs with two rollbacks, ``ERR_ROLLBACK_FAIL`` inside the reboot window
     - 1,212 to 2,081
     - 869
   * - safe pattern
     - 2,085
     - 4

With the twelve released stores of ``uc3_worst`` in front of it (``top_uc3_ahb_load_<build>``), the
load queues behind the stores that the AHB port has already taken, at 200 wait states each, and is
still unanswered when the rollback's 255 cycles in WAIT run out. In both rungs the load never
reached the bus before the core reset. The rollback ends in ``ERR_CKPT_RESTORE`` with detail all
ones, a reset-class error, so the first flag resets the core complex and the first flag after the
reboot enters safe mode, 1,169 cycles after the first flag in the large build and 1,167 in the
small one. No rollback is restored on this path. In both builds the drain bound drops 7 released
stores at the core reset and 8 at the safe-mode entry, and each ``ERR_STORE_DROP`` detail equals
the count that the scoreboard saw dropped. The test passes in both builds, under Verilator too with
the same figures, and the review's estimate of about 2,380 cycles for this program does not hold,
because it assumed that the rollback gets the load's answer. By the same rules a single transient
flag on an instruction followed by such a load costs a core reset instead of a retry.

Review row R10-2 takes loads from AHB memory out of both waits, and the model follows it: only TCM
loads and device loads that passed their gate hold a retry or a rollback. Both tests therefore
expect the path of ``top_uc3_worst_<build>`` with its four rollbacks. ``top_ahb_load_retry_<build>``
and ``top_ahb_load_rollback_<build>`` run the two single-fault cases over the same load, queued
behind the twelve stores. On the RTL of commit 4ee498f, before the change, all eight runs fail,
as expected, and Verilator prints the same cycles as the default simulator. In every run the retry's
or the rollback's wait ran out on the load, which the model no longer allows, so the model predicts
no ``ERR_RETRY_LIMIT`` without a retry and no ``ERR_CKPT_RESTORE``, and the fault log differs.

.. list-table:: Load tests on the design before R10-2
   :header-rows: 1

   * - Target
     - Printed (large, small)
     - Further failures
   * - ``test-top_uc3_ahb_load_alone_<build>``
     - safe pattern 2,087 and 2,085 cycles after the first flag, the first load answered 202
       cycles after the flag, no retry, four rollbacks
     - over 2,000 cycles, rollbacks that the model did not order
   * - ``test-top_uc3_ahb_load_<build>``
     - safe pattern 1,169 and 1,167 cycles after the first flag, the load never answered before
       the core reset, ``ERR_CKPT_RESTORE`` after each of the two flags
     - no rollback, where the longest path takes four
   * - ``test-top_ahb_load_retry_<build>``
     - load issued 2 cycles before the flag and answered 1,807 and 1,805 cycles after it,
       ``ERR_RETRY_LIMIT`` 17 cycles after the flag, no retry, one core reset
     - no retry, ``ERR_CKPT_RESTORE``, wheel frames and AHB writes differ from the fault-free run
       from the rebooted program on (AHB write 5)
   * - ``test-top_ahb_load_rollback_<build>``
     - load issued 41 cycles before the event and answered 1,768 and 1,766 cycles after it,
       ``ERR_CKPT_RESTORE`` 259 cycles after ``ERR_INJECT``, one core reset
     - no rollback restored, the same stream differences

With the rule built, all eight runs pass on commit 647bdb9 under the default simulator. Alone on
the bus the safe pattern comes 1,461 cycles after the first flag in the large build and 1,459 in
the small one, with the core reset at cycle 561 in both. Behind the twelve stores it comes after
1,713 and 1,719 cycles, the figures of the longest path, with the core reset at 809 and 813. The
retry test sees one retry, no rollback and no core reset, and the rollback test one rollback and
no core reset, each with the fault-free streams and the model's fault log.

The interrupt-entry hold in the small build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No rollback in the small build undoes an interrupt entry after its handler has started, so
``top_irq_fifo_hold_small`` never sees a read held at the gate. We believe the case cannot be
reached there with this core, for these reasons:

* Without a checker the entry is verified one cycle after it retires, and its epoch, which ends
  at the entry, commits in that same cycle when ``csr_ok`` and ``vcopy_ok`` are high. The
  release covers the entry, so the hold flag is never set. In every fault-free round of the
  test the commit and the verified entry fall in one cycle.
* ``csr_ok`` can only be low in that cycle after a verified serializing instruction in the two
  cycles before it, or after a flag. Neither can come before the entry is verified, because
  younger instructions wait in decode for the entry and older ones are verified in order.
* That leaves a bad verified copy. ``vcopy_ok`` low at a ready commit sets the checkpoint's flag,
  which raises ``ERR_VCOPY_PARITY`` at once, and the ladder asks for the rollback two edges
  after it samples the event. We infer that the flush comes a few cycles after the entry
  is verified, while the handler's first instruction, which waits in decode for the entry,
  retires six cycles after it in the fault-free rounds.
* A rollback-class event after the commit (``INJ_EVENT`` at a chosen cycle, a slow AHB read
  holding the rewind) rolls back to the checkpoint that already holds the entry. A longer epoch
  or a slow drain changes nothing, because the entry ends its epoch and the commit waits for
  neither.

The test was run with three small-build stimuli to confirm this: the checkpoint's bad-copy flag
set as the entry retires, which is the test's own undo (rewind 8 cycles after the entry retired,
no handler instruction retired before it), an upset of x21 in the verified copy at the same
point (rewind after 9 cycles, the same), and a parity upset of a CSR word of the copy in the cycle the entry was verified and
one cycle later (the entry's commit had already gone out, so the rollback did not undo the
entry). A variant of ``irq_fifo`` whose handler pops the FIFO with its first instruction (not
kept in the suite) did no better. In its fault-free rounds the load entered a router slot five
cycles after the entry was verified, and in the undone rounds no load reached a slot before the
rewind. In the large build the commit comes two cycles after the entry is verified, as *Epoch
unit*, section "Interrupt entries", describes, and the handler starts in that gap. In the small
build it comes in the same cycle, so the hazard that the hold guards against cannot arise
there either. The description gives the two cycles without naming a build, so either the small
build departs from it or it holds for the large build only. The test therefore no longer asks
for the held read. In every run of both builds it checks the property that the hold protects:
no device read leaves, to a device or to the replay log, between a verified entry and the
commit that covers it. It reports the rounds in which a load waited at the gate before the
rewind, two in the large build and none in the small one.

Checkpointing switched off inside a rollback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_ckpt_off_rollback_irq_<build>`` aims a rollback-class event at the first commit that could
switch checkpointing off. *Epoch unit* (section "Epochs") has a commit switch checkpointing only
outside a rollback, so a commit in the ladder's cycle of the event or inside the rollback keeps
checkpointing on and the valid flag high, and the first commit of the re-executed program
switches it off. The commit lands a cycle away from its plan now and then, so the test judges
each trial by where that commit fell. The ten trials with an event fell as follows:

.. list-table:: Trials by where the commit fell (planned offsets in parentheses)
   :header-rows: 1

   * - Build
     - In the ladder's cycle
     - Inside the rollback
     - After the rollback
   * - large
     - 3 (-1, 0, 0)
     - 5, one to three cycles after the ladder's cycle (-3, -3, -2, -2, -1)
     - 2 (-12, -4)
   * - small
     - 2 (0, 0)
     - 3, one cycle after the ladder's cycle (-2, -1, -1)
     - 5 (-12, -4, -3, -3, -2)

In every trial the rollback was requested one cycle after the ladder's cycle and ended nine
cycles after its request, with no ``ERR_ROLLBACK_FAIL`` and no core reset. Where the commit fell
in the ladder's cycle or inside the rollback, the valid flag stayed high, and the first commit
after the rollback switched checkpointing off, 136 or 137 cycles after the rollback's end in
the large build and 134 or 135 in the small one. That commit also ended the rollback budget, so
``STATUS.AWAIT`` read 0, the VIC's mask was low one cycle later, and the next tick entry was
verified 1,487 to 1,491 cycles after it in the large build and 1,497 to 1,499 in the small one,
within the 2,024 allowed. The program's four AHB stores behind the commit reached the bus once
in every trial, and the scoreboard, which follows the model's checkpointing mode, found no
difference. The log holds the ten ``ERR_INJECT`` entries and ``SYS.ROLLBACKS`` the ten rollbacks
that the model predicts. Under Verilator both builds give the same trials and figures.

Before the switch waited for the rollback's end, both cases failed. A commit in the ladder's
cycle took away the checkpoint that the ladder had decided the rollback on, so the rollback
never started, and the ladder waited out its 2,048 cycles, raised ``ERR_ROLLBACK_FAIL`` and reset
the core complex. A commit one or two cycles into the rollback (large build) released the stores
verified behind it before the rewind, and one or two of the four stores reached the bus twice.

The campaigns run outside CI. ``make campaign-uc1`` plans 200 runs of ten flips on each build,
and the results table of the README gives how many of them were run and on which commit.
``make campaign-uc2`` ran 160 runs (1,600 flips over every flop bit of both cores) on the design
before the late commit was added, and an earlier 520-run campaign (5,163 flips) on the design
before the lockstep fixes of ES-1 to ES-5. ``make campaign-block`` ran 80 runs on that earlier
design. ``make campaign-uc6`` ran 30 runs on each build on the design before the verified-copy
hold and the interrupt entry rule, with the results below. The results of the other campaigns
are in the README and in *Fault report*. A design assertion that fires during a campaign run
fails the run through the simulator's exit status. In the 160-run campaign nine runs failed
that way: seven on assertions of the upset core's own fetch, CSR or load-response logic after an
upset of that same logic, and two on the checkpoint's ``CommitAligned`` (the late commit, which
the last change fixes).

.. list-table:: Use case 6, ``make campaign-uc6``, 30 runs per build (target 0.01 degree)
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Upsets (ALU, shifter, multiplier, divider, register file, core flops)
     - 1,748 (306, 306, 291, 290, 269, 286)
     - 1,748 (306, 306, 291, 290, 269, 286)
   * - Retries, rollbacks
     - 1,312, 100
     - 1,286, 0
   * - Watchdog expiries, each followed by a core reset and a resumed slew
     - 0
     - 34
   * - Failure exits of a wild program, runs in safe mode
     - 0, 0
     - 15, 0
   * - End attitude from the fault-free run, mean and worst
     - 0.000020 and 0.000312 degree
     - 0.001491 and 0.007282 degree
   * - Runs that failed a check
     - 0
     - 13

Both builds draw the same upsets on the same seeds. Every run of both builds ended within the
target, but 13 runs of the small build failed a check. In ten of them a core flop upset sent the
program down a wrong path with no error event. Its retired values, and the wheel frames taken
from them, differ from the reference model until the program stopped (15 exits with a failure
code in all) and the watchdog rebooted it. Whether a wrong wheel command left the block was not
checked, because the run keeps no fault-free wheel stream. In the other three only the epoch
controller's assertions ``VerifiedInOrder_A`` and ``ClosedRetired_A`` failed, after an upset of
the core's tag. The controller now reports such an upset as ``ERR_LOCKSTEP`` and the ladder rolls
it back (*Epoch unit*, section "Tag order"), but these runs have not been repeated.

An earlier pass of the large campaign (18 runs, before the assertion pause and the reboot kick)
had one run that stopped with no error event, a checker register flip in the address of a device
load that ``top_uc6_reg_hang_large`` replays. The watchdog ended it with a core reset, 0.0053
degree off. Six more runs of that pass failed on the upset core's own assertions.

The specification leaves some points open, and the tests follow the design where it chose:
``INJ_EVENT`` raises ``ERR_INJECT`` only while ``INJ_ENABLE`` is set, and a retry that a rollback
request overtakes before its rewind is counted in ``SYS.RETRIES``. The interface description says
that a power-on reset leaves the TCM contents alone, while the TCM description clears both arrays
after every reset. The power-on reset test follows the TCM description and loads the image again.

Use case 7
----------

The residue checks of the ALU, the shifter, the multiplier and the divider are measured by
stuck-at fault simulation of their netlists with kyupy 0.0.5, over the operands that the control
law really uses. ``make faultsim`` runs the whole flow outside CI. kyupy runs with Numba 0.68.1,
which is installed with it in the same virtual environment, and the flow then takes about
20 minutes with two jobs.

The operands come from the closed-loop test of the large build. ``make faultsim-trace`` reruns
``control_law`` with the plant and binds a small hook into the core, which writes the operation
and both operands of every ALU operation (branch compares included), every shift and every
multiply that leaves EX in the main core, and of every divide started there. The trace is
generated under ``build/faultsim`` and is not committed. The run gave 6,307 ALU operations
(1,390 distinct), 3,305 shifts, 960 multiplies and 180 divides. The control law uses only MUL
and DIV, which would leave the other forms unsimulated. The shifter, the multiplier and the
divider therefore run every one of their forms over the distinct operand pairs that the trace
gave them (1,040 shift pairs for SLL, SRL and SRA, 283 multiply pairs for MUL, MULH, MULHSU and
MULHU, and 58 divide pairs for DIV, DIVU, REM and REMU). The ALU runs the traced operations as
they are.

Each unit is synthesized on its own at W = 32 with the project's synthesis flow. kyupy reads
that netlist as it is: the script builds kyupy's cell descriptions from the functions in the
SG13G2 Liberty file, with a flip-flop's asynchronous clear folded into its D input. We did not
use a Yosys netlist of simple gates, because the synthesized one is what is taped out.
Identifiers that contain ``$`` are renamed first, since kyupy's parser rejects them.

The fault list holds stuck-at-0 and stuck-at-1 on every cell output and every input port except
the clock, uncollapsed. Before any fault is simulated, the fault-free netlist must match a
reference written from the RISC-V definitions on every vector (value, residue, compares and
``err_o`` low), otherwise the target fails. The multiplier takes two cycles per vector. In the
first, the operands are applied with ``valid_i`` set on top of the fault-free register state of
the previous vector, and the next state is captured. In the second, that state is loaded into
the stage registers and the product stage is read. The divider starts from its reset state with
``start_i`` in the first cycle and the operands held, as the core holds them, and each vector is
read in its first cycle with ``done_o`` (cycle 20 when fault-free). A vector without ``done_o``
within 40 cycles is a hang. The fault is present in every cycle.

A fault is output-visible when some vector changes the 32-bit value of ``result_o`` (with
``valid_o`` set, for the multiplier) or hangs the divider. It counts as flagged before commit
when, on some vector with a wrong value, either of the two checks on the result's way to the
register file sees it:

* the unit's own ``err_o``, which marks the instruction in EX (MEM for the multiplier);
* the writeback result check (``u_result_check`` of ``dor_core``), which checks the residue
  beside every result that is not a load in WB and marks the instruction before it retires, so
  the value is never written. Between the unit and WB the result only passes the stage
  registers. In the simulation this check is the residue of ``result_o`` compared with its value.

These two are the only checks on that path. The operand check at the next read is not counted,
and neither is the lockstep compare of the large build. A hang is never counted as flagged,
although a watchdog or the lockstep would see it.

==========  =====  ======  ========  ==============  =================  ===============
Unit        Cells  Faults  Vectors   Output-visible  Own ``err_o``      Before commit
==========  =====  ======  ========  ==============  =================  ===============
ALU         1758   3660    1,390     1713            76.59%             99.18%
Shifter     950    1984    3,120     951             97.90%             98.53%
Multiplier  5427   11004   1,132     6134            97.10%             99.30%
Divider     3061   6270    232       2587            93.54%             99.46%
==========  =====  ======  ========  ==============  =================  ===============

The target is 97% of the output-visible faults of each unit flagged before commit, and every
unit meets it. All four rows come from one ``make faultsim`` run, with the even-parity multiply,
divide and shift operation codes of this release.

The ALU's operation codes have even parity and the ALU flags an odd code (see the residue
checker's description). Before that change 7 faults on ``op_i`` picked another operation, whose
residue then matched the wrong value. They are now flagged by ``err_o``.

A fault that is not flagged leaves a wrong value with a matching residue beside it. Before the
changes described below, the multiplier reached 95.54% (282 of 6329 faults unflagged) and the
divider 94.26% (142 of 2472). We looked at each unflagged fault's wrong values and at the
registers and ports in its cone, and found these groups:

* Multiplier, 235 faults inside the partial-product arrays. Each moved a partial product or
  the product across zero on the vectors where it showed. The extra wrap by 2^64 is 1 modulo 3
  and cancelled the error, which was -2^k with k even. The multiplier now checks the sign of
  the low partial product and, for MULH and MULHSU, the sign of the product.
* Multiplier, 11 faults on ``high_half_q`` and on the sign logic behind ``op_i``, which gave
  exactly another form's result. MEM now holds a second copy of the operation, checks the
  flags against it and takes the returned residue from it.
* Divider, 65 faults that hung it (state and count registers, ``rst_ni``, ``start_i``,
  ``flush_i``). A cycle counter beside the state machine now ends every division, flagged
  unless the two agree.
* Divider, the form and sign registers (``want_remainder_q``, ``quotient_neg_q``,
  ``remainder_neg_q``) and the capture logic in front of them, which gave another form's
  result, and the upper bits of ``divisor_q`` stuck at 1. With the divisor 3 of the trace that
  last fault gives quotient 0 and remainder n, which satisfy ``q d + r = n`` modulo 3 and pass
  the range check. The fix-up now predicts its residue from a one-hot copy of the operation and
  the operand signs, and the divisor register is checked against its predicted residue.

The residue checker's description gives the checks themselves. The first version of the divider
change kept a plain copy of the op bits, which synthesis merged with ``want_remainder_q``, and
six faults on that shared flop stayed unflagged. The copy is now one-hot.

These faults remain unflagged:

* Multiplier, 43: ``valid_i`` stuck at 0 and ``hold_i`` stuck at 1, which leave the previous
  operation in the stage, and 41 cells, most of them in the partial-product arrays, whose
  errors are multiples of 3 on every vector they reach (before the code parity, 36 such cells
  were analysed, for example a constant 0x66C x 2^24 from a node fed by b alone). The 41 of
  this run's netlist were not analysed one by one.
* Divider, 14: five hangs and nine cells, not analysed one by one.

The multiply, divide and shift operation codes now carry an even-parity bit from the decoder,
which the multiplier checks on its second-stage copy, the divider when it starts and the shifter
as it shifts, so no stuck-at fault of ``op_i`` is unflagged any more (before, four in each of
the three units). Before the shift code parity the shifter reached 98.21% (16 of 892 faults
unflagged). Of the 14 that remain, ten are the stuck-at faults of ``shamt_i``, which has no
residue (see the residue checker's limits), and four are cells that were not analysed one by
one.

The script also gives, for each unit, the share of faults whose every wrong value is flagged,
which is lower (84.88% for the ALU, 78.65% for the shifter, 91.64% for the multiplier and
85.70% for the divider). Such a fault is flagged on some operands and passes a wrong value on
others, which the target as stated does not count. Many faults also raise ``err_o`` on vectors
whose value is correct, which costs a retry but no wrong result. Fan-out branch faults were not
simulated.

Not yet run
-----------

The full use-case-2 campaign has not been run to its end.

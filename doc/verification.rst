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

Testbench
---------

``tb_dcls_top`` contains the following models.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Behaviour
   * - APB host
     - Blocking read and write tasks. Loads the ITCM image and, unless ``+no_fill``, writes every
       other TCM word with zero so that no word is read with undefined check bits.
   * - AHB subordinate
     - Memory, the result mailbox, a device at 0x8000_0100 whose every read returns the next
       value of a counter, random wait states, an address range with error responses and an
       address that holds HREADY low for good.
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

The plant runs 320 times faster than chip time. It takes a step every 640 cycles, which is
3.2 ms of plant time, and a control period of 20,000 cycles is 0.1 s of plant time. The control
law closes the loop at a natural frequency of about 1 rad/s with damping near 0.9, so a
ten-degree slew settles within about 50 periods (one million cycles).

Every test has a cycle watchdog (``+max_cycles``) that fails it.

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
   * - ``top_isa_mem_ahb_wait_large``
     - The same with 0 to 7 random AHB wait states.
     - Back-to-back AHB transfers with waits.
   * - ``top_control_large``, ``top_control_small``
     - The control law holds the plant through sixty periods of a ten-degree slew about z and
       ends within 0.5 degrees of the target. No wheel frame has a bad CRC, every wheel is
       commanded, and no torquer shoots through.
     - Tick interrupt entry, device loads of the voted rates and tracker frame, wheel commands
       and release, watchdog kick and deadline report.

Not yet run
-----------

The top-level tests are in the suite but could not be run, because the top did not yet elaborate
with its units. The sensor and actuator register headers did not exist yet, so the control law
uses offsets taken from the unit packages and must be moved onto the headers. The tests named in
the design review, the fault-injection campaigns of the use cases and the transaction-level model
of epoch, retry and escalation are not written yet.

Fault report
============

In the large build the two cores check each other. The checker runs two cycles behind the main
core, the comparator checks every request, retire and CSR state of the pair, the residue checks
flag arithmetic and register upsets, and the recovery unit retries or rolls back what they find.
An upset in a flop of either core is therefore caught before its effect is verified, or it is
masked. The flops outside the cores are another matter. Stores, device writes, wheel frames and
torquer gates pass through the epoch controller, the store buffer, the data router, the
comparator itself, the retry and rollback sequencers, the checkpoint and the actuator unit, and
the comparator does not see their state. Some of those flops carry parity or check bits, most
carry none.

This report gives what the flop-upset campaigns found for both groups of flops, and it names
every flop outside the cores whose upset corrupted an output, with the protection it has.

Small build
-----------

The small build has no checker core and no comparator. Arithmetic and register-file upsets are
still caught by the residue checks and retried, but control-logic upsets in the core are covered
only by the watchdog, which catches them when they stop the program from kicking it. One part
of the control state is an exception. The operation codes of the ALU, the shifter, the
multiplier and the divider carry an even-parity bit that the unit checks, so a single upset of
the code that the instruction in EX uses raises a residue error and is retried like an
arithmetic upset. The shift codes gained their parity bit after the campaigns below were run.
``STATUS.WDOG_ONLY`` reads 1 in that build to record this. An upset that leaves the program
running on a wrong path is not detected until it stops. In the use-case-6 campaign on the small
build (``make campaign-uc6``, 286 core flop upsets in 30 runs) the watchdog expired 34 times,
each time followed by a core reset and a resumed slew. In ten runs the program first ran a wrong
path with no error event, seen only by the testbench's reference model. The use-case-2 and block
campaigns below were run on the large build only, and the use-case-1 campaign on both builds.

How the campaigns run
---------------------

Each campaign is a set of seeds, and each seed is one simulation run. The campaign script
(``dv/campaign/campaign.py``, called by ``make campaign-uc1``, ``campaign-uc2``,
``campaign-block``, ``campaign-sweep`` and ``campaign-uc6``) draws every flip of a run before
the run starts: the flop, the bit and the cycle of each flop flip, or the unit, bit, register
and cycle of each injected arithmetic or register upset. It passes them to the testbench as
plusargs (``+uc1_flipN``, ``+uc2_flipN``, ``+uc6_upsetN``), and the testbench then draws nothing
of its own. The simulator seed is fixed at 1 for every run. The script's ``plan`` command prints
a seed's plusargs without running it, and the CI tests ``top_uc6_large`` and ``top_uc6_small``
call it when they run and take the plan of seed 1 from it, so they run the same upsets as that
seed of ``make campaign-uc6``.

The script's generator is its own. Draw number k of seed N of campaign C is taken from the
SHA-256 digest of the text ``C:N:k``, so a seed plans the same flips whatever the testbench,
the simulator or the Python version. The earlier campaigns, whose tables follow, drew their
flips in the testbench, and their seeds depended on its process structure, so they do not
replay on the current testbench. The escapes among them that needed a closer look were rebuilt
as directed tests, which the replays below describe.

A seed of ``campaign-uc2``, ``campaign-block`` or ``campaign-sweep`` picks its flops by position
in the flop list, so it plans the same flips as long as the list is the same. Every run records
the list's hash together with its plan. ``make campaign-replay CAMPAIGN=block SEED=16`` runs a
seed again, and ``FLIP=3`` applies only flip 3 of it while keeping every wait of the run (in
``uc6``, only upset 3 at its cycle). ``BUILD=small`` selects the build of ``uc1`` and ``uc6``.
The replay prints whether its plan is the one that the campaign run recorded.

The runs go ``JOBS`` at a time, by default one per core of the machine. Each run writes
``result.json`` into its folder (``build/campaign/NAME/BUILD/run_SEED``) when it ends, with the
commit it ran on, its plan, the flop list's hash and its verdict, and that file marks the run as
finished. A campaign that is stopped and started again skips the finished runs and goes on with
the rest, and ``commits.txt`` in the campaign folder lists the commit of every start. The summary
names the commits of the runs it counts, and ``make campaign-summary CAMPAIGN=NAME`` prints it
for the runs finished so far. A commit with changes to ``rtl``, ``dv`` or ``sw`` that
were not committed is recorded with ``+changes``. The script refuses to resume a folder whose
runs used another flop list, because its seeds would then draw other flips.

The block campaign draws bits by weight, so a register of a few bits is rarely hit (the reset
generator's three synchronizer bits never were). ``campaign-sweep`` flips every register outside
the cores instead. A register is an instance and register name of the flop list, and a
triplicated register counts once, through its first copy (``copy_a_q``). The registers are dealt
over the runs in the order of the list, register i (counted from 0) to run i mod R + 1, where R
is the fewest runs that take them at most eight to a run. A run therefore holds registers of
several units. The flop list of 4ee498f has 475 such registers, which gives 60 runs. Seed N
draws the bit of each of its registers and the offset into its control step from the generator
above (campaign ``sweep``), and the flips are spaced as in ``campaign-block``. The number of
runs follows the flop list, so ``make campaign-sweep`` runs all of them unless ``SWEEP_RUNS``
names some, and a seed past the last one is refused.

A run stops flipping at its first difference, so the flips after it are never applied there. For
the sweep, the script therefore replays alone every flip of a run that failed, whether by a
difference, a stop, a design assertion or a final check of the testbench (an APB transfer that
never completes, for example), and every flip of a run that reported fewer flips than it
planned. The replays charge each difference to its own flop, and they apply the flips that the
run never reached. The sweep summary adds the registers of each unit and how many of them were
flipped, in the run or alone. It lists every flop that fails the pass with what it did in the
run and alone and the command that replays it
(``make campaign-replay CAMPAIGN=sweep SEED=12 FLIP=5``, for example), and apart from them the
flops that were charged a difference in the run but pass alone. It fails when a planned register
was not flipped.

One bit of a register leaves its other bits untried, and a multi-bit register can fail for some
of its bits only (a counter whose top bit alone matters, for example). A further pass
(``make campaign-sweep SWEEP_PASS=2``) flips the same registers in the same runs with bits and
offsets drawn under its own generator key (``sweep2``), and keeps its runs in a folder of its
own (``build/campaign/sweep_pass2``). Its replays take the same ``SWEEP_PASS``.

The flop list
~~~~~~~~~~~~~

The flops are listed from the elaborated design. ``dv/campaign/flop_list.py`` has the synthesis
front end read the large build, keeps the flip-flops that remain after process lowering and a
clean-up of unused logic, and assigns each to its unit by instance. It writes the register table
of the testbench, ``dv/tb/tb_uc2_flops.svh``, and the same list as text for the campaign script,
``dv/campaign/flops_large.tsv``. Both files say in their first line that they are generated and
by what. A struct register is flipped through its whole variable, and the list keeps the name of
the field each bit belongs to. Bits that synthesis removes (two bits of each fetch unit's
pending-fetch queue) are not in the list. Only the SRAM arrays of the TCMs are left out, because
synthesis reads the macros as empty boxes. A flop outside the cores that belongs to no unit of
the list stops the generator, so a new unit must be named before a campaign can run.

``make flop-list`` writes both files, and the test ``top_uc2_flop_list`` fails when they differ
from what the design gives. ``campaign-uc2``, ``campaign-block`` and ``campaign-sweep`` also
generate the list from the RTL as it is when they start and compare it with the files in the
tree. Where the two differ, the script prints the units whose bit counts changed and replaces
the files in the tree, so a campaign never runs on a stale list. The replaced files must then be
committed with the results.

.. list-table:: Flip populations, large build, commit 074db9e
   :header-rows: 1

   * - Unit
     - Instance
     - Flop bits
     - Registers
   * - core, main
     - ``u_core_main``
     - 3,084
     - 66
   * - core, checker
     - ``gen_checker.u_core_checker``
     - 3,084
     - 66
   * - epoch controller
     - ``u_epoch_unit.u_epoch_ctrl``
     - 321
     - 33
   * - store buffer
     - ``u_epoch_unit.u_store_buffer``
     - 1,937
     - 49
   * - lockstep comparator
     - ``u_lockstep``
     - 2,456
     - 21
   * - retry sequencer
     - ``u_recovery_unit.u_retry``
     - 257
     - 7
   * - rollback sequencer
     - ``u_recovery_unit.u_rollback``
     - 68
     - 10
   * - checkpoint
     - ``u_recovery_unit.u_checkpoint``
     - 3,499
     - 16
   * - data router
     - ``u_epoch_unit.u_data_router``
     - 459
     - 46
   * - actuator unit
     - ``u_actuator_unit``
     - 1,259
     - 149
   * - replay log
     - ``u_epoch_unit.u_io_log``
     - 2,522
     - 8
   * - ITCM control and scrubber
     - ``u_itcm``
     - 220
     - 28
   * - DTCM control and scrubber
     - ``u_dtcm``
     - 219
     - 27
   * - AHB manager
     - ``u_ahb_mgr``
     - 292
     - 18
   * - APB subordinate
     - ``u_apb_sub``
     - 106
     - 8
   * - register bus
     - ``u_regbus``
     - 13
     - 6
   * - SYS registers
     - ``u_sys_regs``
     - 217
     - 11
   * - VIC
     - ``u_vic``
     - 500
     - 7
   * - interrupt synchronizers
     - ``u_irq_sync``
     - 32
     - 2
   * - timer
     - ``u_cycle_timer``
     - 196
     - 8
   * - safety manager
     - ``u_safety_unit``
     - 2,789
     - 48
   * - error merge, correctable
     - ``u_merge_ce``
     - 131
     - 2
   * - error merge, scrub uncorrectable
     - ``u_merge_scrub_ue``
     - 131
     - 2
   * - error merge, load uncorrectable
     - ``u_merge_ue_load``
     - 34
     - 2
   * - sensor unit
     - ``u_sensor_unit``
     - 5,019
     - 157
   * - reset generator
     - ``u_rst_gen``
     - 3
     - 3
   * - outside the cores
     -
     - 22,680
     - 668

The units outside the cores now include the store buffer's data words, the checkpoint's two
register images and the replay log, which the earlier block campaigns left out, and every unit
that they did not flip at all.

The table gives the instances of the RTL it was measured on. The APB subordinate, register bus,
SYS registers, VIC, interrupt synchronizers, timer, safety manager and sensor and actuator units
have since moved into ``dor_periph``, so the current flop list names them under ``u_periph`` (for
example ``u_periph.u_sensor_unit``). The current list also holds the epoch unit's triplicated
entry-open flag (``u_epoch_unit.u_entry_open``, 3 bits) as a unit of its own.

The flop flips
~~~~~~~~~~~~~~

Each run of ``campaign-uc2``, ``campaign-block`` and ``campaign-sweep`` executes
``control_short`` with fixed sensor inputs and flips one bit per control step, at a point drawn
from the first 800 cycles after the sample-set interrupt. The testbench writes the flipped value
at the falling edge, so the flop keeps it until the next rising edge loads it again. After a
window of 3,000 cycles, or when commits have resumed, the wheel frames and AHB writes seen so
far are compared with the fault-free run, and the verified retire stream is compared with the
reference model throughout. The first difference is an escape, and the run stops flipping there.
``campaign-uc2`` draws ten bits a run uniformly from the 6,168 bits of both cores.

``campaign-block`` draws eight bits a run uniformly from the 22,680 bits outside the cores, so
each unit gets flips in proportion to its size. Besides the wheel frames and AHB writes it
compares the magnetorquer gates with the fault-free run, as the sequence of pulse widths of each
gate line with repeats of one width taken once, so that a recovery that moves a release by some
cycles is not counted as a difference. ``control_short`` commands no torquer, so any gate pulse
differs.

A run passes when every output stream equals the fault-free run, no core is reset or stopped,
no design assertion fires, and every flip gets the response that the safety manager's
description gives its class. The class of a flip is the highest class of the events raised in
its window. A log-class event is only logged. For example, the checkpoint walker's
``ERR_CKPT_WALK`` closes the epoch and the next commit rewrites the entry, the actuator's
``ERR_ACT_CHECK`` zeroes or cuts the command and sends it again, and the scrubber's error queue
reports ``ERR_SCRUB_UE``. None of these is followed by a rewind, and none should be. A
retry-class event must be retried, a rollback-class event rolled back, and a reset-class event
must reset the core, which fails the campaign all the same. The testbench checks the response
against the recovery model's classes, and the script checks it again against its own copy of
the minimum classes, which also catches a class printed below the minimum of the first event's source. The
simulator's exit status and the assertion lines are read as well, because the testbench prints
its pass line after a design assertion too.

The summary gives per unit the flop bits, the flips and their outcomes (no error event,
retried, rolled back, core reset, an event whose class asks for no rewind, and a response that
departs from the class), the differences and stops charged by the campaign line, and the flips
that give a difference, stop or design assertion when replayed alone. It lists every core
reset, including one outside every flip's window, every departure and stop, and every design
assertion that fired, once with its first cycle and the number of times it fired.

A difference that shows only at a later control step is first charged to the flip that was last
planted. At the end of ``campaign-block`` and ``campaign-uc2`` the script therefore replays every
flip of each run with a difference, stop or design assertion alone, up to the flip that the
campaign line names or the last one planted before the assertion,
and the summary lists which of them give a difference or stop on their own, each with the
``make campaign-replay`` command that shows it. The replays resume in the same way as the runs.

The other campaigns
~~~~~~~~~~~~~~~~~~~

``campaign-uc1`` plants ten arithmetic or register-file upsets a run through the injection port,
one per control step at a point drawn from its first 200 cycles, each with a unit (ALU,
multiplier, divider or register file), a bit of value or residue and a register drawn by the
script, in both builds. ``campaign-uc6`` draws the gaps between upsets (1 to 19,999 cycles), the
core and the kind of each upset, as the use-case-6 test describes, from cycle 10,000 to
cycle 640,000, and the testbench leaves out the upsets that come after the program has ended.
Its plusargs are those of the directed use-case-6 replays, and seed 1 is the plan of the CI tests.

Short runs of the method
~~~~~~~~~~~~~~~~~~~~~~~~

Before the campaigns on 4ee498f below, a few seeds of each were run to check the method, two at
a time (``JOBS=2``) on the shared machine. They give no figure for any target:

* ``make campaign-block BLOCK_RUNS=3`` and then ``BLOCK_RUNS=4`` on 074db9e: the second call ran
  seed 4 only and kept seeds 1 to 3. The 32 flips hit nine of the 24 units. Seed 1 failed on
  the actuator assertion ``ErrorOnlyOnRelease_A``, two cycles after its flip 2 set wheel 2's
  ``u_limit.check_err_q``, the very flag that the assertion checks. No wheel frame, AHB write or
  gate pulse differed, and no core was reset.
* ``make campaign-uc2 UC2_RUNS=3`` on 074db9e: 30 flips, 12 with an error event, all recovered
  (3 retried, 9 rolled back), no difference.
* ``make campaign-uc1 UC1_CAMPAIGN_RUNS=2`` on 64ffce2: 20 flips in each build, 19 retried and
  one register-file flip without a flag in each, no rollback.
* ``make campaign-uc6 UC6_CAMPAIGN_RUNS=2`` on 7254fe4: 119 upsets in each build. Both large
  runs ended 0.000000 degree from the fault-free run (83 retries, 2 rollbacks). In the small
  build seed 1 ended 0.000459 degree off, and seed 2 failed at 0.105754 degree, ten times the
  0.01-degree target. Its upset 41, a flip of bit 1 of the main core's ``rsp_count_q`` at cycle
  400,354, raises no error event, the verified stream leaves the reference model, and the
  watchdog expires at cycle 420,700 and resets the core. The reboot loses a control step, so
  wheel 0 frame 38 sends 2,658 for 640 and wheel 1 frame 38 sends 530 for 0. The replay of that
  upset alone (``make campaign-replay CAMPAIGN=uc6 SEED=2 BUILD=small FLIP=41``) ends at the
  same 0.105754 degree. In the same run upset 58 (bit 6 of the main core's ``tag_q`` at cycle
  570,181) is followed 84 cycles later by the epoch controller's assertions
  ``VerifiedInOrder_A`` and ``ClosedRetired_A``. On that RTL the upset alone gave a late commit
  at cycle 570,229 of a shape that no top-level test had reached, fired ``VerifiedInOrder_A`` at
  cycle 570,265 and ended in a watchdog expiry at cycle 580,657 and a core reset, within the
  target (0.000934 degree). Both upsets come from the small build's lack of a detector for core
  control upsets, which the known issues name. The epoch controller now checks the tag order of
  the verified stream (*Epoch unit*, section "Tag order"), which covers upsets of the core's tag.
  In ``top_core_tag_upset_small``, which replays upset 58 alone, the first verified retire with
  the moved tag raises ``ERR_LOCKSTEP`` at cycle 570,229 with detail 0x313B_53F5 (tag 949
  expected, 1013 received). The ladder rolls back once, and the run ends 0.000000 degree from
  the fault-free run with no watchdog expiry and no core reset. In the large build the same
  upset (``top_core_tag_upset_large``) is reported first by the comparator, as a signature
  difference held for 64 cycles (detail 0x3000_02F0 at cycle 570,250), and rolled back the same
  way with no tag-order event. The campaign run of seed 2 has not been repeated on this RTL.
  ``top_core_rsp_count_upset_small`` replays upset 41, which the small build's requirements
  allow, and passes.
* ``make campaign-uc6 UC6_CAMPAIGN_RUNS=1`` and ``make test-top_uc6_large``, ``test-top_uc6_small``
  on 26d8e81 (the campaign on the same files before they were committed): seed 1 plans 63 upsets, of which 57 come before the program's end (15 ALU, 7
  shifter, 8 multiplier, 8 divider, 8 register file, 11 core flops). The plans that the tests
  read equal those recorded by the campaign runs, and each test logged the same upsets and
  figures as the campaign run of its build: 40 retries, no rollback, watchdog expiry or core
  reset, 0.000000 degree off in the large build and 0.000459 degree in the small build, without
  the watchdog allowance.

``make campaign-replay CAMPAIGN=block SEED=2`` was run twice after the campaign run of that
seed. Both replays planned the flips that the campaign run recorded, and their logs were equal to
each other and, in every flip outcome, the scoreboard and the fault log, to the campaign run's.
Seed 3 of the same campaign, run on 074db9e, was replayed on 91f2753, after two changes to the
testbench, with the same result in each of those lines.
The single-flip replays of a run with a difference were checked on a copy of seed 2 with a
difference line added to its log, since none of the short runs had a real one.

The gate comparison was checked with two planned flips of torquer 0's PWM stage in the first
control step. A flip of bit 0 of ``u_pwm.high_on_q`` drove gate 0 for one cycle with no error
event, and the run reported it as a difference (a pulse of 1 cycle where the fault-free run has
none). A flip of a ``u_pwm.duty_q`` value bit raised ``ERR_ACT_CHECK`` 3 cycles later, and no gate
moved.

Core flops
----------

``make campaign-uc2`` draws from every flop bit of both cores. The table gives the outcome per
module of the core, both cores together. A flip without an error event was masked, or is still
latent when its window ends (a register-file entry that is read later, for example). The latency
runs from the first error event to the first epoch commit after the rewind.

Campaign on 2d3969c
~~~~~~~~~~~~~~~~~~~

``make campaign-uc2`` ran all 520 runs on commit 2d3969c of main, which holds the data router
change of review row R10-2, with that commit's flop list (6,180 bits in the two cores, hash
fa2e1ad63d29). The runs went in five calls of the campaign, side by side on separate cores and
on disjoint seeds (``commits.txt`` lists them, all on 2d3969c), and every run is finished.

.. list-table:: Use-case-2 figures, 2d3969c, 520 runs
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Flips
     - at least 5,000
     - 5,200 in 520 runs
   * - Recoveries (retried, rolled back, core reset)
     -
     - 2,002 (565, 1,437, 0)
   * - Detection to resumed commit, median
     - under 200 cycles
     - 116
   * - Detection to resumed commit, worst
     - under 400 cycles
     - 238
   * - Wheel frames or AHB writes that differ, or verified retires that differ from the
       reference model
     - zero
     - 0
   * - Runs that stopped or fired a design assertion
     - zero
     - 0

Every flip that raised an error event was recovered within its window, and no flip reset a
core. The five flips of the halt flag's copies were each counted once in ``TMR_CORRECTIONS``, and
``TMR_STUCK`` stayed clear in every run.

.. list-table:: Core flips by module, both cores, 2d3969c
   :header-rows: 1

   * - Module
     - Flop bits
     - Flips
     - No error event
     - Retried
     - Rolled back
   * - core top level (tag counter, sleep and serial flags)
     - 158
     - 142
     - 108
     - 12
     - 22
   * - CSR and PMP
     - 1,110
     - 958
     - 1
     - 1
     - 956
   * - execute stage with the multiplier and divider
     - 1,342
     - 1,109
     - 994
     - 82
     - 33
   * - fetch
     - 446
     - 403
     - 117
     - 1
     - 285
   * - halt flag copies
     - 6
     - 5
     - 5
     - 0
     - 0
   * - register file
     - 2,108
     - 1,761
     - 1,309
     - 444
     - 8
   * - writeback stage and response queue
     - 1,010
     - 822
     - 664
     - 25
     - 133
   * - all
     - 6,180
     - 5,200
     - 3,198
     - 565
     - 1,437

Campaign on d9437f6
~~~~~~~~~~~~~~~~~~~

The last run of ``make campaign-uc2`` before 2d3969c was on commit d9437f6, the design of this release with
the multiplier and divider checks, whose flop list adds 30 bits to the cores. It was stopped
after 290 of its 520 runs (2,898 flips), because the shared machine ran about two runs a minute.
Runs 267 to 290 were made through their own targets (``make uc2-run-N``) after a pause. The
5,000 flips of the target were therefore not reached, again. Runs cut short by a stop are not
counted.

.. list-table:: Use-case-2 figures, d9437f6
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Flips
     - at least 5,000
     - 2,898 in 290 runs
   * - Recoveries (retried, rolled back, core reset)
     -
     - 1,150 (350, 798, 2)
   * - Detection to resumed commit, median
     - under 200 cycles
     - 127
   * - Detection to resumed commit, worst
     - under 400 cycles
     - 238
   * - Wheel frames or AHB writes that differ, or verified retires that differ from the
       reference model
     - zero
     - 2 wheel frames, each after a core reset that two upsets caused; no single upset
   * - Runs that stopped
     - zero
     - 0

Retries took 108 cycles at the median and 235 at worst, rollbacks 187 and 238, and the two core
resets 68 cycles each. Every flip that raised an error event was recovered within its window.
Three runs failed: seeds 148 and 263 on a wheel frame and seed 138 on a design assertion.

.. list-table:: Core flips by module, both cores, d9437f6
   :header-rows: 1

   * - Module
     - Flop bits
     - Flips
     - No error event
     - Retried
     - Rolled back
     - Core reset
     - Not resumed
     - Escapes
     - Stops
   * - pipeline and sequencing
     - 1,822
     - 843
     - 670
     - 65
     - 107
     - 1
     - 0
     - 1
     - 0
   * - CSR and PMP
     - 1,110
     - 543
     - 1
     - 0
     - 541
     - 1
     - 0
     - 0
     - 0
   * - divider
     - 456
     - 205
     - 187
     - 13
     - 5
     - 0
     - 0
     - 0
     - 0
   * - fetch
     - 446
     - 218
     - 75
     - 1
     - 142
     - 0
     - 0
     - 0
     - 0
   * - multiplier
     - 226
     - 110
     - 106
     - 3
     - 1
     - 0
     - 0
     - 0
     - 0
   * - register file
     - 2,108
     - 979
     - 709
     - 268
     - 2
     - 0
     - 0
     - 1
     - 0
   * - all
     - 6,168
     - 2,898
     - 1,748
     - 350
     - 798
     - 2
     - 0
     - 2
     - 0

The table charges each escape to the flip that its campaign line names. Neither is a single
upset. Each flip of the two runs that matter was replayed alone (``make uc2-replay``) and
passes alone:

* Seed 148: flip 8 (checker x26, bit 856) lies latent until the next control step reads x26,
  and the lockstep mismatch at cycle 76,219 is rolled back. Flip 9 (checker ``u_wb.mem_q``,
  field ``npc``) lands 105 cycles later, before the first commit after that rollback, so its
  mismatch becomes ``ERR_ROLLBACK_FAIL`` and a core reset. The reboot sends wheel 0 frame 10
  as 3,410 where the fault-free run sends 6,945. Alone, flip 8 is rolled back at the same
  cycle and flip 9 within 187 cycles.
* Seed 263: flip 4 (checker x25, bit 821) is caught at the next step's read of x25 (cycle
  52,220) and rolled back. Flip 5 (main ``mtvec``) lands 184 cycles later and ends in a core
  reset in the same way, and the reboot sends wheel 0 frame 6 as 4,840 for 5,250. The campaign
  line names flip 7 (main x31), which is retried and passes alone.

Both are the ladder's rule for a second rollback-class error before the first commit after a
rollback, which ``top_replay_minstret_rollback_large`` already shows. A register upset stays
latent until the next step reads the register, and the next flip is planted at most 800 cycles
into that same step, so this campaign meets the rule more often than single upsets at the
required rate would. The latent detection falls outside every flip's window, so the table
counts flips 8 and 4 under "no error event", and those two recoveries are in no latency figure.

Seed 138 failed on the I/O log's assertion ``MarkOneYounger_A``. Flip 3, the top bit of the main
core's retire tag (``tag_q`` bit 9), is caught as a lockstep mismatch and rolled back, and every
stream equals the fault-free run, but the assertion fails on the nine cycles before the rewind.
The replay of that flip alone fails the same way, and ``top_replay_tag_large`` plants it at its
cycle. That test fails on d9437f6 and passes on main 1437e21, which guards the retire tag.

Campaign on main af03475
~~~~~~~~~~~~~~~~~~~~~~~~

The campaign was run on main commit af03475, the design with the lockstep fixes ES-1 to ES-5
of the design review and the late commit (LC-1), for 371 of its 520 runs (3,699 flips). The
remaining runs did not fit in the time the shared machine left, so the 5,000 flips of the target
were not reached.

.. list-table:: Use-case-2 figures, main af03475
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Flips
     - at least 5,000
     - 3,699 in 371 runs
   * - Recoveries (retried, rolled back, core reset)
     -
     - 1,394 (410, 984, 0)
   * - Detection to resumed commit, median
     - under 200 cycles
     - 122
   * - Detection to resumed commit, worst
     - under 400 cycles
     - 238
   * - Wheel frames or AHB writes that differ, or verified retires that differ from the
       reference model
     - zero
     - 1
   * - Runs that stopped
     - zero
     - 1

Retries took 91 cycles at the median and 235 at worst, rollbacks 187 and 238. Every flip that
raised an error event was recovered within its window. No run failed on a design assertion. Two
runs failed, seeds 250 and 322 below.

.. list-table:: Core flips by module, both cores, main af03475
   :header-rows: 1

   * - Module
     - Flop bits
     - Flips
     - No error event
     - Retried
     - Rolled back
     - Core reset
     - Not resumed
     - Escapes
     - Stops
   * - pipeline and sequencing
     - 1,822
     - 1,074
     - 869
     - 75
     - 130
     - 0
     - 0
     - 0
     - 1
   * - CSR and PMP
     - 1,110
     - 644
     - 0
     - 0
     - 644
     - 0
     - 0
     - 1
     - 0
   * - divider
     - 436
     - 287
     - 274
     - 9
     - 4
     - 0
     - 0
     - 0
     - 0
   * - fetch
     - 446
     - 263
     - 60
     - 2
     - 201
     - 0
     - 0
     - 0
     - 0
   * - multiplier
     - 216
     - 146
     - 139
     - 7
     - 0
     - 0
     - 0
     - 0
     - 0
   * - register file
     - 2,108
     - 1,285
     - 963
     - 317
     - 5
     - 0
     - 0
     - 0
     - 0
   * - all
     - 6,138
     - 3,699
     - 2,305
     - 410
     - 984
     - 0
     - 0
     - 1
     - 1

Every CSR flip was rolled back, because the CSR compare sees the two cores differ within a few
cycles. The campaign draws bits uniformly, so many one-bit and two-bit registers drew no flip in
these runs.

The one escape is seed 250. Its campaign line names flip 2, but the replay of each flip alone
(``make uc2-replay``) puts it on flip 0, also a ``pmpaddr[7]`` bit of the checker, so the table
is right as it stands. That flip lands one cycle after the verified interrupt entry of control
step 2. The lockstep mismatch follows 2 cycles later and is rolled back within 31 cycles, but
step 2's control work never runs afterwards: its five device reads are missing from the verified
stream, and the wheel commands fall one step behind (wheel 0 frame 1 sends 2,955, the
fault-free frame 2, for 1,935). The reference model follows the verified stream and sees no
difference. ``top_replay_pmpaddr_large`` plants the flip alone at its cycle and fails the same
way.

The one run that stopped is seed 322. Its campaign line charges the stop to its last flip, a
``state_sig_q`` bit of the main core, so the table counts it under pipeline and sequencing. Flip 4
of that run is the checker x25 flip of the replays below (bit 816, at cycle 46,159, before the
step's read of x25), and its replay alone stops the same way, so the stop belongs to the register
file.

Replays of the earlier escapes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two results of the earlier 5,163-flip campaign (below) had not been run on the current design:
the core reset of seed 517 and the stop after a checker x25 flip. Campaign seeds do not repeat
their flips after a testbench change, so each was rebuilt as a directed test
(``dv/top/tests_replay.mk``) that plants the same core, register and bit at the cycle of the
campaign run, counted from the verified entry of the same control step. The earlier runs were
first repeated on their own commits, which gave the flips' exact cycles and showed that the core
reset of seed 517 needed two of its flips.

.. list-table:: Directed replays on main af03475
   :header-rows: 1
   :widths: 24 28 36 12

   * - Test
     - Flips
     - What the design did
     - Result
   * - ``top_replay_minstret_large``
     - main ``minstret`` bit 16, cycle 40,271
     - ``ERR_LOCKSTEP`` 4 cycles later, rolled back, commit 187 cycles after detection, streams
       equal to the fault-free run
     - passes
   * - ``top_replay_minstret_rollback_large``
     - checker x26 bit 862 at cycle 34,259, then the flip above
     - The x26 flip is caught at the next step's first device load and rolled back. The
       ``minstret`` mismatch comes before the first commit after that rollback, so
       ``ERR_ROLLBACK_FAIL`` resets the core complex, and the reboot sends wheel 0 frame 4 as
       6,810 for 6,200.
     - fails, known failure
   * - ``top_replay_x25_bit0_large``
     - checker x25 bit 816 (residue bit 0) at cycle 70,380
     - No error event. Both cores stop before the load from x25 at the start of the next step,
       and wheel 0 gets 10 of its 12 frames. With the ``addr_ok`` compare (review row HG-1)
       ``ERR_LOCKSTEP`` follows 64 cycles after the load and the pair is rolled back.
     - passes since HG-1
   * - ``top_replay_x25_bit1_large``
     - checker x25 bit 817 (residue bit 1) at cycle 76,729
     - The same stop one step later, 11 of 12 frames, before HG-1.
     - passes since HG-1

Seed 517's core reset is therefore no single-upset escape. It is the ladder's rule for a second
rollback-class error before the first commit after a rollback, reached here by upsets 6,000
cycles apart, because the x26 upset lies latent until the next step reads the register. The x25
stop was a single-upset escape. x25 holds the address of a sensor register that the program reads
once a step, and neither core retired that load, because the checker's request failed its
operand check and was never matched. The comparator now holds such a request as a mismatch
(review row HG-1), and both replays end in a rollback. The campaign above ran before that change.

Earlier runs
~~~~~~~~~~~~

The campaign was run again for 160 runs (1,600 flips) on the design with the lockstep fixes
ES-1 to ES-5 of the design review, just before the late commit (LC-1) was added. It gave no
escape and no hang: 599 flips raised an error event, 188 were retried (latency median 84 cycles,
worst 235) and 411 rolled back (median 187, worst 238), 109 and 238 cycles over all recoveries.
Nine runs failed on design assertions: seven of the upset core's own fetch, CSR or response
logic after an upset of that logic, and two on ``CommitAligned`` after a retried register-file
flip, the late commit that LC-1 fixes. Every CSR flip was rolled back. The figures below are
from the earlier, longer campaign on the design before those fixes.

353 runs ran on the design of main commit 3ee70bd and 167 more on main 5e640ff, whose
changes (data router split, TCM arbiter, checkpoint entry check, fetch PMP check at the top) leave
the cores untouched. Together the 520 runs planted 5,163 flips.

.. list-table:: Use-case-2 figures
   :header-rows: 1

   * - Figure
     - Target
     - 3ee70bd, 353 runs
     - 5e640ff, 167 runs
     - Both
   * - Flips
     - at least 5,000
     - 3,497
     - 1,666
     - 5,163
   * - Recoveries (retried, rolled back)
     -
     - 1,272 (407, 865)
     - 599 (191, 407, one core reset)
     - 1,871 (598, 1,272)
   * - Detection to resumed commit, median
     - under 200 cycles
     - 146
     - 161
     - 146
   * - Detection to resumed commit, worst
     - under 400 cycles
     - 238
     - 238
     - 238
   * - Wheel frames or AHB writes that differ
     - zero
     - 0 wrong, 3 runs stopped
     - 1, after a core reset
     - 1, and 3 stops
   * - Verified retires that differ from the reference model
     - zero
     - 4
     - 0
     - 4

One flip ended in a core reset (68 cycles). Retries took 103 cycles at the median and
235 at worst, rollbacks 187 and 238.

.. list-table:: Core flips by module, both cores, 3ee70bd and 5e640ff
   :header-rows: 1

   * - Module
     - Flop bits
     - Flips
     - No error event
     - Retried
     - Rolled back
     - Core reset
     - Escapes
     - Stops
   * - pipeline and sequencing
     - 1,758
     - 1,500
     - 1,202
     - 129
     - 169
     - 0
     - 1
     - 2
   * - CSR and PMP
     - 1,110
     - 950
     - 1
     - 0
     - 948
     - 1
     - 0
     - 0
   * - divider
     - 436
     - 376
     - 359
     - 15
     - 2
     - 0
     - 0
     - 0
   * - fetch
     - 446
     - 343
     - 218
     - 3
     - 122
     - 0
     - 4
     - 0
   * - multiplier
     - 216
     - 188
     - 182
     - 6
     - 0
     - 0
     - 0
     - 0
   * - register file
     - 2,108
     - 1,806
     - 1,330
     - 445
     - 31
     - 0
     - 0
     - 1
   * - all
     - 6,074
     - 5,163
     - 3,292
     - 598
     - 1,272
     - 1
     - 5
     - 3

The stops in the table are charged to each run's last flip. For seed 63 the replay moved it from
the pipeline to the register file (see below), so one stop counted under "pipeline and
sequencing" belongs to the register file.

Escapes of the core population:

* A flip of the main core's ``u_fetch.fetch_addr_q`` (bit 14 in seed 7, bit 3 in seed 40) lets
  instructions from the wrong address be verified: the verified stream jumps to the interrupt
  vector (0x138) where the reference model goes on, and only 69 cycles later a lockstep mismatch
  rolls back. The flip is the same as the known escape of seed 49 on the earlier list.
* The same escape in seeds 321 (bit 8) and 349 (bit 10).
* A flip of the checker's register-file entry x25 (seed 63, bit 816) stops verification with no
  error event, and the program never ends. The replay of that flip alone stops the same way. The
  run's last flip, which the campaign line names, passes alone. Seed 263 (x25, bit 817) stops in
  the same way. Seed 283 stops after a checker ``ex_q`` flip (``op.rs1``), which was not replayed.
* Seed 517: a main-core ``minstret`` flip is caught as a lockstep mismatch and ends in a core
  reset, and the rebooted program's wheel 0 frame 4 sends 6,810 where the fault-free run sends
  6,200. The difference comes from the reboot, which the pass criterion does not allow for. The
  replay above shows that the core reset needs the run's earlier checker x26 flip as well.
* The checkpoint assertion ``CommitAligned`` fires after retried flips of the main core's x28
  (seeds 1, 62, 82, 124, 160 and others), and the main core's ``RestoreWithLoadsIdle`` after flips
  of the checker's x26. These runs fail on the assertion, and no output differed in them.

Flops outside the cores
-----------------------

Campaigns on 4ee498f
~~~~~~~~~~~~~~~~~~~~

``make campaign-block`` and ``make campaign-sweep`` were run in full on commit 4ee498f, this
release's RTL, three runs at a time on the shared machine. Both generated the flop list from the
RTL and found it equal to the one in the tree: 39,558 bits outside the cores in 27 units (list
hash dc968a9767e1), among them the two stages of the copy reports (``tmr_report`` and
``periph_tmr_report``, 10 bits each).

.. list-table:: Block and sweep figures, 4ee498f
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - ``campaign-block``
     - ``campaign-sweep``
   * - Runs and flips
     - 80 runs, at least 500 flips; every register
     - 80 runs, 640 flips
     - 60 runs, 475 of 475 registers
   * - Wheel frames, AHB writes or gate pulses that differ, verified retires that differ
       from the model
     - zero
     - 0
     - 0
   * - Core resets, stops, design assertions
     - zero
     - 0
     - 0
   * - Flips with an error event (rolled back, corrected without a rewind)
     -
     - 78 (50, 28)
     - 6 (5, 1)
   * - Event to resumed commit, median and worst
     -
     - 61 and 238 cycles
     - 192 and 197 cycles
   * - Runs whose ``TMR_CORRECTIONS`` equals their flips of triplicated copies, ``TMR_STUCK``
       clear
     - every run
     - 80 of 80 (373 copy flips, 373 counted)
     - 56 of 60 (317 copy flips, 336 counted)

Every rollback came from the comparator (``ERR_LOCKSTEP``) or the checkpoint
(``ERR_VCOPY_PARITY``), and every event without a rewind was the checkpoint walker's
``ERR_CKPT_WALK``, whose entry the next commit rewrites. The other 25 units raised no event in
either campaign.

.. list-table:: Outcome per unit, ``make campaign-block`` on 4ee498f
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Unit
     - Bits
     - Flips
     - No event
     - Rolled back
     - No rewind
     - Differences
   * - sensor
     - 10,119
     - 160
     - 160
     - 0
     - 0
     - 0
   * - actuator
     - 3,808
     - 79
     - 79
     - 0
     - 0
     - 0
   * - safety manager
     - 4,480
     - 66
     - 66
     - 0
     - 0
     - 0
   * - store buffer
     - 4,341
     - 65
     - 65
     - 0
     - 0
     - 0
   * - checkpoint
     - 4,324
     - 61
     - 8
     - 25
     - 28
     - 0
   * - replay log
     - 3,216
     - 53
     - 53
     - 0
     - 0
     - 0
   * - comparator
     - 2,465
     - 33
     - 8
     - 25
     - 0
     - 0
   * - the 20 other units
     - 6,805
     - 123
     - 123
     - 0
     - 0
     - 0
   * - all
     - 39,558
     - 640
     - 562
     - 50
     - 28
     - 0

In the sweep the four comparator flips that rolled back hit the verified retire and its parity
bit, the delay line and the checker core's delayed reset (``crst_q``). The last of these, which
the protection table marks as not tested, raised ``ERR_LOCKSTEP`` three cycles after the flip and
was rolled back in 31 cycles with no output difference.

Four sweep runs fail the copy-count rule, and the campaign's status is therefore a failure. In
each of them one flip hit a register of the copy reports themselves, and its replay alone gives
the whole surplus with no copy flipped:

.. list-table:: Sweep runs whose count exceeds their copy flips, 4ee498f
   :header-rows: 1
   :widths: 10 14 14 36 26

   * - Seed
     - Copy flips
     - Counted
     - Flip of a report register
     - Alone
   * - 12
     - 7
     - 23
     - 4: SYS ``corrections_q`` bit 4, the counter itself
     - ``TMR_CORRECTIONS`` 16
   * - 17
     - 4
     - 5
     - 4: SYS ``sample_q`` bit 9 (safety unit)
     - 1
   * - 54
     - 6
     - 7
     - 7: ``u_tmr_report.unit_q`` bit 8 (actuator unit)
     - 1
   * - 55
     - 5
     - 6
     - 7: ``u_periph.u_tmr_report.unit_q`` bit 9 (safety unit)
     - 1

No output changed and ``TMR_STUCK`` stayed clear in all four. The counter's own upset is a limit
that the *System blocks* chapter states ("Copy mismatch reports"). That a lone upset of a
sample or stage register adds one count is written only in the protection table
(``dv/campaign/protection.tsv``), not among the chapter's limits, and the campaign script counts
only flips of ``dor_tmr_reg`` copies, so it fails these runs. Seed 17's other flip of a register
that is not a copy, a star-tracker line synchronizer stage, added nothing alone. The replays are
``make campaign-replay CAMPAIGN=sweep SEED=17 FLIP=4`` and likewise for the other three.

Campaigns on 7ed584b
~~~~~~~~~~~~~~~~~~~~

Commit 7ed584b holds every fix of the sections below. The design adds one change after it, the
store drop count at the core reset request (review row R9A-1, three more flop bits in the ladder's
triplicated control word), on which the campaigns were not run again. The flop list of 7ed584b has
38,959 bits outside the cores in 1,100 registers, and ``make test-top_flop_protection`` gives each
register its protection: 22,164 bits in triplicated registers, 11,002 in SECDED words, 117 in
voted synchronizer and reset chains, 2,012 compared with the other core, 193 parity-checked, 2,574
in error details, 64 in the last stages before the AHB and APB pins, 656 in counters that software
only reads, and 177 single bits, each with its reason in ``dv/campaign/protection.tsv``.

``make campaign-sweep`` flipped one bit of each of the 470 registers (one copy of a triplicated
register) in 59 runs. No run failed: 465 flips raised no event, 4 (in the comparator's delay
lines and in the checkpoint) rolled back with a median of 197 and a worst of 238 cycles from
the event to the resumed commit, and none changed a wheel frame, PWM output or AHB write, reset
the core complex or stopped the run. The same sweep on 9d1ceaf, before the fixes, failed on 17
flops in each of two passes (star-tracker receiver and parser state and line synchronizer, every
wheel's applied value and safe-frame flag, the APB subordinate's state, both TCMs' clearing
flags and arbiter wait counters, and the three flops of the reset generator).

``make campaign-block`` ran its 80 runs on the same commit: 640 flips drawn by bit over the
38,959 bits, eight a run. No run failed. 81 flips raised an error event, 49 recoveries (all
rollbacks, 20 from the comparator and 29 from the checkpoint) took 31 cycles at the median and
238 at worst, and 32 checkpoint events were corrected in place without a rewind. No flip
changed an output, reset the core complex or stopped the run.

.. list-table:: Outcome per unit, ``make campaign-block`` on 7ed584b
   :header-rows: 1
   :widths: 22 13 11 13 13 14 14

   * - Unit
     - Bits
     - Flips
     - No event
     - Rolled back
     - No rewind
     - Differences
   * - sensor
     - 10,119
     - 161
     - 161
     - 0
     - 0
     - 0
   * - store buffer
     - 4,341
     - 79
     - 79
     - 0
     - 0
     - 0
   * - checkpoint
     - 4,324
     - 66
     - 5
     - 29
     - 32
     - 0
   * - safety manager
     - 4,029
     - 65
     - 65
     - 0
     - 0
     - 0
   * - actuator
     - 3,808
     - 59
     - 59
     - 0
     - 0
     - 0
   * - replay log
     - 3,216
     - 58
     - 58
     - 0
     - 0
     - 0
   * - comparator
     - 2,465
     - 32
     - 12
     - 20
     - 0
     - 0
   * - the 18 other units
     - 6,657
     - 120
     - 120
     - 0
     - 0
     - 0
   * - all
     - 38,959
     - 640
     - 559
     - 49
     - 32
     - 0

A campaign of 640 flips hits a given bit with a chance of under 2 %, so it says little about a
small register on its own. The sweep reaches every register once but only one of its bits, at
one time in the control step. The two together, the directed tests of each fixed group and the
protection table are the evidence for the pass; none of them is a proof that no single flop
remains.

Campaign on fc25151
~~~~~~~~~~~~~~~~~~~

``make campaign-block`` ran all 80 runs on commit fc25151, whose RTL is this release's, with the
flop list generated from it (36,589 bits outside the cores, grown from 28,318 by the new
protection), eight flips a run drawn by bit, and the rule that judges each event by the
response of its class. The summary counts 635 flips. 101 flips raised an error event, and 59
recoveries took 192 cycles at the median and 238 at worst from the event to the resumed
commit. No run stopped. Four runs failed, and each flip of them was replayed alone:

* Seed 3: bit 8 of the star-tracker receiver's bit counter (``gen_uart[0].u_rx.count_q``). The
  receiver loses its frames for a while, the program computes another command (7,825 against
  5,025), and the receiver's assertion ``CountBelowBitTime_A`` fires 3,815 times.
* Seed 10: the valid bit of the replay log's error event register (``err_replay_o``) raises a
  false ``ERR_REPLAY_DIV``. Its class is reset, so the core complex is reset, and the wheel
  then receives one frame more than the fault-free run.
* Seeds 67 and 71: an applied wheel command that fails its check (``u_limit.applied_q``) is
  zeroed by design (review row WT-5), so the wheel gets a zero command until software writes
  it again.

The first two are single upsets that the requirements forbid to change an output. Both have
a directed test and a fix now: the star-tracker receivers and parsers are triplicated (review
row SN-5, ``top_uart_count_upset_<build>``), and so are the replay log's event valid bits
(section "Error events and status flags of the epoch, recovery and memory units"). The table
counts each flip where the campaign line charges it. The flips of seeds 67 and 71 were fixed
afterwards by holding every staged, applied and held command in three copies (review row WT-6).
``top_applied_upset_<build>`` and ``top_staged_upset_<build>`` flip those registers in the short
control law. Every one of these tests fails on the design before its change, in both builds, and
passes after it.

.. list-table:: Outcome per unit, fc25151
   :header-rows: 1

   * - Unit
     - Flop bits
     - Flips
     - No event
     - Retried
     - Rolled back
     - Core reset
     - Logged, no rewind
     - Differences
   * - ``epoch_ctrl``
     - 360
     - 7
     - 7
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``store_buffer``
     - 4,341
     - 86
     - 86
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``lockstep``
     - 2,457
     - 32
     - 9
     - 0
     - 23
     - 0
     - 0
     - 0
   * - ``retry``
     - 260
     - 5
     - 5
     - 0
     - 0
     - 0
     - 0
     - 1
   * - ``rollback``
     - 69
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``checkpoint``
     - 4,320
     - 74
     - 10
     - 0
     - 35
     - 0
     - 29
     - 0
   * - ``data_router``
     - 1,260
     - 18
     - 18
     - 0
     - 0
     - 0
     - 0
     - 1
   * - ``epoch_entry``
     - 3
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``actuator``
     - 2,452
     - 44
     - 32
     - 0
     - 0
     - 0
     - 12
     - 0
   * - ``replay_log``
     - 3,212
     - 51
     - 50
     - 0
     - 0
     - 1
     - 0
     - 0
   * - ``itcm``
     - 516
     - 7
     - 7
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``dtcm``
     - 516
     - 4
     - 4
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``ahb_manager``
     - 685
     - 11
     - 11
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``apb``
     - 106
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``regbus``
     - 27
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``sys_regs``
     - 395
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``vic``
     - 1,080
     - 24
     - 24
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``irq_sync``
     - 32
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``timer``
     - 588
     - 16
     - 16
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``safety``
     - 3,879
     - 69
     - 69
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``merge_ce``
     - 135
     - 2
     - 1
     - 0
     - 0
     - 0
     - 1
     - 0
   * - ``merge_scrub_ue``
     - 135
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``merge_ue_load``
     - 35
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ``sensor``
     - 9,723
     - 177
     - 177
     - 0
     - 0
     - 0
     - 0
     - 2
   * - ``reset_gen``
     - 3
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - all
     - 36,589
     - 635
     - 534
     - 0
     - 58
     - 1
     - 42
     - 4

Campaign on 716e9bb
~~~~~~~~~~~~~~~~~~~

``make campaign-block`` ran all 80 runs on commit 716e9bb, with
the flop list of every unit outside the cores (28,318 bits in 25 units), eight flips a run drawn
by bit. The summary counts 636 flips.

.. list-table:: Outcome per unit
   :header-rows: 1

   * - Unit
     - Bits
     - Flips
     - No event
     - Rolled back
     - No rewind
     - Differences
     - Charged alone
   * - store buffer
     - 2,135
     - 45
     - 43
     - 2
     - 0
     - 0
     - 0
   * - lockstep
     - 2,457
     - 55
     - 17
     - 38
     - 0
     - 1
     - 0
   * - checkpoint
     - 3,501
     - 80
     - 10
     - 36
     - 34
     - 0
     - 0
   * - actuator
     - 2,190
     - 54
     - 45
     - 0
     - 9
     - 2
     - 2
   * - replay log
     - 3,212
     - 68
     - 68
     - 0
     - 0
     - 1
     - 0
   * - AHB manager
     - 685
     - 16
     - 16
     - 0
     - 0
     - 1
     - 0
   * - timer
     - 262
     - 6
     - 6
     - 0
     - 0
     - 0
     - 2
   * - sensor
     - 5,823
     - 126
     - 126
     - 0
     - 0
     - 0
     - 2
   * - scrub error merge
     - 135
     - 5
     - 3
     - 0
     - 2
     - 0
     - 0
   * - the 16 other units
     - 7,918
     - 181
     - 181
     - 0
     - 0
     - 0
     - 0
   * - all
     - 28,318
     - 636
     - 515
     - 76
     - 45
     - 5
     - 6

No flip ended in a core reset or a stop. The 76 recoveries took 61 cycles median and 238 worst
from the error event to the resumed commit. Five runs sent a wheel command that the fault-free
run does not send, and each flip of those runs was replayed alone. The difference is charged to
the flip that gives it alone:

* An applied wheel command that fails its check is zeroed by design (review row WT-5), so one
  upset of ``gen_wheel[2].u_limit.applied_q`` sends a zero command until software writes the
  wheel again (seed 22).
* An upset of the timer's ``phase_q`` (bits 18 and 20, seeds 37 and 77) moves the control tick.
  The program then samples the sensors at another time and computes another command (4,920
  against 4,840). The phase counter was single and is now triplicated (review row SN-1).
* An upset of the star-tracker receiver's frame registers (``gen_uart[0].u_frame.work_q`` bit
  31, seed 41, and ``frame_q`` bit 22, seed 71) after the CRC check changes the attitude that
  software reads as good, and the command follows (5,480 against 4,840, and 32,767 against
  5,250). These registers carried no check after the CRC. Their words now carry SECDED check
  bits from the arriving byte to the read (review row SN-2).

That campaign still counted a run as failed when a flip was detected but no rewind followed, so
34 runs failed without a difference on events of the log class (``ERR_CKPT_WALK``,
``ERR_ACT_CHECK`` and the scrubber's ``ERR_SCRUB_UE``), whose specified response is no rewind.
The rule has changed since, as "The flop flips" describes, and the 80 runs have not been run
again under it.

Two runs fired design assertions. Both were replayed on the same flop list, each flip alone, and
each assertion comes from one flip:

* Run 74, flip 1, bit 3 of the fault log's ``u_periph.u_safety_unit.u_log.write_index_q`` at
  cycle 28,841. ``FillTracksIndex`` fires two cycles later and then in every cycle to the end of
  the run. The summary of the campaign charged it to the last flip before its last firing, a
  wheel sequence number 25,000 cycles earlier, which the script no longer does. No event is
  raised and no output changes. The log is not protected, and at the end of the run entries 0
  to 5, below ``LOG_FILL``, read as X in simulation, so none of the run's six events can be read
  back. ``top_log_index_upset_large`` plants the flip. The log's index, fill, wraps, lost count
  and sequence number are now triplicated, with the valid bits and lost count of the collector
  that feeds the log. The test plants the same bit in the first copy of the write index at the
  same point of the program, and passes.
* Run 76, flip 7, the valid bit of the sensor unit's response register
  (``u_periph.u_sensor_unit.u_regs.u_reg_rsp.rsp_q`` bit 33) at cycle 64,770, with no request
  in flight. The register fabric's ``a_block_rsp_timing`` and the sensor unit's
  ``NoResponseWithoutRequest_A`` and ``NoResponseUnasked`` fire four cycles later. No event is
  raised and no output changes, so the fabric drops the response, but a block must answer only
  a request. ``top_sensor_rsp_upset_large`` plants the flip.

Short runs of the new rule, two at a time, checked it. ``make campaign-block BLOCK_RUNS=74:76``
counted the log-class events of seeds 74 and 76 (``ERR_SCRUB_UE``, ``ERR_ACT_CHECK`` and
``ERR_CKPT_WALK``) as specified, passed seed 75, and failed seeds 74 and 76 on their assertions
only. The fault log compare of the testbench has since been made four-state, and a replay of
seed 74 now fails on the log as well, whose six entries read back as X. ``make campaign-block
BLOCK_RUNS=2`` on f9976fa passed both runs (16 flips, one ``ERR_VCOPY_PARITY`` rolled back and one
``ERR_SCRUB_UE`` logged without a rewind).

Since that campaign the two checkpoint copies carry SECDED check bits in place of their parity
bits (review row WR-2). A flip of an epoch-checkpoint bit is now corrected in place two cycles
after it shows and raises ``ERR_CKPT_WALK`` (log class) without closing the epoch, and the
use-case-2 flip check accepts a corrected ``ERR_CKPT_WALK`` without a rewind. A flip of a
verified-copy bit still ends in one rollback, or in none when the program writes the entry
first. The campaign has not been run again on this RTL.

.. list-table:: Checkpoint registers
   :header-rows: 1

   * - Register
     - Bits
     - Protection
   * - ``u_checkpoint.ckpt_q``
     - 2,022
     - SECDED per entry, corrected in place (WR-2, R8-5)
   * - ``u_checkpoint.vcopy_q``
     - 1,958
     - SECDED per entry, checked every cycle, a bad copy ends in a rollback
   * - ``u_checkpoint.u_vcopy_count`` (``minstret`` of the verified copy)
     - 3 × 64
     - triplicated (R8-3)
   * - ``u_checkpoint.u_src_bad``, ``u_ckpt_lost``, ``u_walk_valid``
     - 3 × 3
     - triplicated (RH-6, R8-1)
   * - repair pick, repaired entries, pending repair, walker confirm, restore samples
     - 64
     - single, an upset decodes a clean entry or samples a good copy

Partial campaign on main 1437e21
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make campaign-block`` was started on commit 1437e21 of main, which carries triplicated control
registers in the epoch and recovery units, with its own flop list (``make flop-list`` gave the
list already committed). It was stopped after 42 of its 80 runs (324 flips), short of the 500
flips asked for, and only one of its differences was replayed alone. The table therefore gives
each difference where the campaign line charges it, which for a difference after the last window
is only the run's last flip.

.. list-table:: Flips outside the cores by unit, main 1437e21, 42 runs, not replayed
   :header-rows: 1

   * - Unit
     - Flop bits
     - Flips
     - No error event
     - Rolled back or reset
     - Error event, no rewind
     - Differences charged
   * - epoch controller
     - 321
     - 44
     - 44
     - 0
     - 0
     - 1 (after the last window)
   * - store buffer
     - 1,313
     - 38
     - 31
     - 6
     - 1
     - 1
   * - lockstep comparator
     - 2,456
     - 43
     - 13
     - 28
     - 2
     - 0
   * - retry sequencer
     - 257
     - 43
     - 43
     - 0
     - 0
     - 0
   * - rollback sequencer
     - 68
     - 43
     - 43
     - 0
     - 0
     - 2 (one after the last window)
   * - checkpoint
     - 55
     - 36
     - 34
     - 2
     - 0
     - 0
   * - data router
     - 459
     - 31
     - 31
     - 0
     - 0
     - 0
   * - actuator unit
     - 1,259
     - 46
     - 34
     - 0
     - 12
     - 1

Two store-buffer ``meta_q`` flips took over 1,000 cycles from detection to the resumed commit: a
``waddr`` flip (``ERR_SB_UNCOMMIT``, rolled back, 1,096 cycles, seed 26) and a ``tag`` flip
(``ERR_SB_COMMIT``, core reset, 1,090 cycles, seed 38, whose reboot then sent wheel 0 frame 4 as
0). Seed 39's flip of the rollback sequencer's ``restore_detail_q`` was followed by wheel 1
frame 1 as 0. Seed 2's difference after the last window belongs to its flip 6, a wheel 2
``frame_seq_q`` upset: replayed alone, it raises ``ERR_ACT_CHECK``, the frame is cut, and wheel 2
frame 8 differs, because the program does not resend a cut frame. Seed 26's extra wheel 0 frame
and the other differences need their single-flip replays before any is charged to a flop.

Campaign before the split of the data router
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make campaign-block`` ran 80 runs with 554 flips, on the design before the data router was
split into its issue and match modules (``ahb_rd_q`` below is now ``u_issue.ahb_rd_q``). Most flips in these units meet an idle or
empty structure and change nothing. The table counts, per unit, the flips whose own effect, in a
replay with no other flip, changed what left the block: a wheel frame or AHB write that differs
from the fault-free run, a verified retire that differs from the reference model, or a program
that stopped.

.. list-table:: Flips outside the cores, by unit
   :header-rows: 1

   * - Unit
     - Flips
     - No error event
     - Retried, rolled back or reset
     - Error event, no rewind
     - Output changed by the flip alone
   * - epoch controller
     - 84
     - 83
     - 0
     - 1
     - 14 (the program stops)
   * - store buffer
     - 66
     - 52
     - 12
     - 2
     - 7
   * - lockstep comparator
     - 70
     - 23
     - 47
     - 0
     - 1
   * - retry sequencer
     - 71
     - 67
     - 1
     - 3
     - 0
   * - rollback sequencer
     - 54
     - 51
     - 1
     - 2
     - 4
   * - checkpoint
     - 63
     - 61
     - 1
     - 1
     - 0
   * - data router
     - 81
     - 81
     - 0
     - 0
     - 1 (the program stops)
   * - actuator unit (rerun)
     - 73
     - 51
     - 0
     - 22
     - 8, each with ``ERR_ACT_CHECK``

The actuator row comes from a rerun of ``make campaign-block`` (80 runs, 569 flips in all) on the
design with the wheel transmitter's state checks. In the earlier run the unit drew 65 flips, 55
without an error event, 10 with one, and 7 changed an output on their own, three of them with no
error event (the transmitter rows below). Seeds do not draw the same flips in the two runs,
because the flop list changed.

"Error event, no rewind" is an event that the recovery unit does not act on, such as
``ERR_ACT_CHECK`` from the actuator unit, or a flip of the ``valid`` bit of an error register,
which reports an error that never happened. The lockstep comparator's own delay lines are
compared, so most of its flips end in a rollback, as they should.

Every flop whose flip changed an output on its own in the earlier runs, and in the campaign on
this release's RTL for the timer and the sensor unit, is listed below with the protection it had
then and the one it has now.
"Silent" means that no error event was raised in the block. The program of the campaign does not
enable the watchdog, so a stopped program ran into the testbench's cycle limit. With the watchdog
enabled it would be expected to end in a late-kick event and a core reset, which was not run.

.. list-table:: Flops outside the cores whose flip changed an output
   :header-rows: 1
   :widths: 26 8 30 36

   * - Flop (field)
     - Flips
     - What left the block
     - Protection
   * - ``u_epoch_ctrl.outstanding_q``
     - 13
     - Silent. The program stops after 4 to 7 of its 12 control steps (three flips replayed alone).
     - None in that run. Every control register of the controller is now triplicated with
       majority feedback (review row EH-1, ``top_hardep_outstanding_*``).
   * - ``u_epoch_ctrl.open_first_q``
     - 1
     - Silent. The program stops after 7 control steps.
     - None in that run. Triplicated now, with the rest of the controller (EH-2,
       ``top_hardep_open_first_*``).
   * - ``u_data_router.ahb_rd_q``
     - 1
     - Silent. A flip of the AHB queue's read pointer, and the program stops before its mailbox
       write.
     - None in that run. The AHB queue's pointers and entries and the issue stage's flags are
       triplicated now (EH-6, ``top_hardep_ahb_rd_*``).
   * - ``u_store_buffer.head_q``
     - 3
     - Silent. Twice the program stops, once a wheel command is lost and the following frames
       are one step late (wheel 0 frame 4 sends 6,810 for 6,200).
     - None in that run. The pointers and the entry flags are triplicated now (EH-3,
       ``top_hardep_sb_head_*``).
   * - ``u_store_buffer.meta_q`` (``tag``)
     - 1
     - Silent. The program stops.
     - Address parity, which the decisions did not test. The meta of every entry is triplicated
       now, and every decision reads the vote (EH-5, ``top_hardep_sb_tag_*``).
   * - ``u_store_buffer.meta_q`` (``strb``)
     - 1
     - ``ERR_SB_COMMIT`` at the drain, core reset, and the rebooted program's commands differ
       from the fault-free run.
     - Address parity, which caught it. The meta is triplicated now, so the flip is outvoted with
       no event (EH-5, ``epoch_sb_meta_released``, ``top_path_sb_meta_large``).
   * - ``u_store_buffer.bad_q``, ``u_store_buffer.err_commit_o`` (``valid``)
     - 2
     - A false ``ERR_SB_COMMIT`` and a core reset, then the rebooted program's commands.
     - None in that run. The valid bits are triplicated now (EH-4,
       ``top_hardep_sb_err_valid_*``).
   * - ``u_rollback.state_q``
     - 3
     - Silent. The cores are reloaded from the checkpoint without a rewind of the epoch unit, so
       the verified stream repeats older instructions and device reads (twice), or the program
       stops (once).
     - None in that run. The state and the wait count are triplicated now (RH-1,
       ``top_hardrec_rollback_state_*``).
   * - ``u_rollback.err_restore_o`` (``valid``)
     - 1
     - A false ``ERR_CKPT_RESTORE`` and a core reset, then the rebooted program's commands.
     - None in that run. The valid bit is triplicated now, and the detail word stays single
       (RH-2, ``top_hardrec_rollback_valid_*``).
   * - ``u_lockstep.vret_q`` (``npc``)
     - 1
     - Silent. A verified retire carries a wrong next PC, which the verified copy takes. No
       rollback followed in the run, so the pins were not affected.
     - None in that run. Even parity is now tested as the retire leaves the comparator; a bad
       bundle is withheld and raises ``ERR_LOCKSTEP``, and the rollback undoes it (RH-3,
       ``top_hardrec_vret_npc_large``).
   * - ``u_io_log.err_replay_o`` (``valid``)
     - 1
     - A false ``ERR_REPLAY_DIV`` and a core reset, and the wheel received one frame more than in
       the fault-free run (campaign on fc25151, seed 10).
     - None in that run. The valid bits of both replay-log events are triplicated now, and the
       details keep their parity bits (EV-1, ``top_replay_event_upset_*``).
   * - ``u_actuator_unit`` ``u_limit.applied_q``
     - 4
     - ``ERR_ACT_CHECK``, then a frame with command 0 at the next release, as designed.
     - Two check bits, one parity bit per byte, tested at the release.
   * - ``u_actuator_unit`` ``u_tx.shift_q``
     - 1
     - Silent. The wheel drops the frame of 170 (a bad CRC or a framing error), and the
       comparison by position then read the next frame (-2,805) in its place. The wheel never
       accepted a wrong command (design review WT-1).
     - None in that run. A parity bit tested every cycle now cuts the frame and raises
       ``ERR_ACT_CHECK`` (``top_wheeltx_shift_*_large``).
   * - ``u_actuator_unit`` ``u_tx.crc_q``
     - 1
     - Silent in the block. The wheel rejects the frame for its CRC, so one command is lost.
     - The CRC itself, checked only by the wheel, in that run. A parity bit now cuts the frame
       and raises ``ERR_ACT_CHECK`` (WT-2, ``top_wheeltx_crc_large``).
   * - ``u_actuator_unit`` ``u_tx.pending_q``
     - 1
     - Silent. The wheel gets one frame twice, and the frames after it wait behind it.
     - None in that run. An inverted copy now drops the extra frame and raises
       ``ERR_ACT_CHECK`` (WT-3, ``top_wheeltx_pending_large``).
   * - ``u_cycle_timer.phase_q``
     - 2
     - Silent. The control tick moves, and the program computes another command (4,920 for
       4,840).
     - None in that run. Every register of the timer and the response stage of every register
       block is triplicated now, 588 bits in the timer against 262 (SN-1,
       ``top_timer_phase_upset_*``).
   * - ``gen_uart[0].u_frame.work_q``, ``gen_uart[0].u_frame.frame_q``
     - 2
     - Silent. Software reads a wrong attitude as good (5,480 for 4,840, and 32,767 for 5,250).
     - None in that run. Payload and stamp words carry SECDED (39,32) check bits from the
       arriving byte through the frame buffer and snapshot to the read, 2,184 bits with both
       UARTs, and the length, flags and counters are triplicated (SN-2,
       ``top_tracker_frame_upset_*``). The SPI transfer settings and state, the checked samples,
       the check state, the vote and their snapshots are protected the same way (SN-3, SN-4).
   * - ``gen_uart[0].u_rx.count_q``
     - 1
     - Silent. Bit 8 set in the middle of a character takes the count past the bit time, and it
       runs round the counter. Frames are dropped and counted, and the program computes another
       command (7,825 for 5,025) from the older attitude. ``CountBelowBitTime_A`` fires 3,815
       times.
     - The CRC, which drops the frame, in that run. Every register of the receivers and frame
       parsers is triplicated now, the line passes three voted synchronizer chains, and a bit
       ends at or past the end of the bit time (SN-5, ``top_uart_count_upset_*``,
       ``top_uart_state_upset_*``). No flop of the sensor unit is left without three copies or
       SECDED check bits, and it holds 10,119 bits against 5,823.

In the rerun with the transmitter checks, 22 actuator flips raised ``ERR_ACT_CHECK``, and no
actuator flip without an event was followed by a difference on the pins. The 14 flips with an
event that concern a wheel were replayed alone:

* Seven transmitter upsets (shift register, CRC, bit counter, frame copies of the command and
  of the sequence number) cut a frame, which the wheel then lacks.
* Five hit the frame state when it did not matter and were reported with nothing lost.
* An upset of a wheel's applied command gave that wheel command 0 at the next release, as
  designed.
* An upset of wheel 3's staged command was reported at each of the five releases left, because
  the program never writes that command.

The other eight flips with an event hit staged, applied and held torquer duties, which act on
the gates, and the campaign does not compare the gates. Two escapes of the rerun are charged to
actuator flips. Seed 30's flip 4 (a staged command that the program then overwrote) changes
nothing alone, and the frame that its escape names was cut by flip 2 (``crc_q``) with
``ERR_ACT_CHECK``. Seed 45's flip 7 (the bit counter) cut one of wheel 2's frames with
``ERR_ACT_CHECK``. The campaign fails every run with an event that no rewind follows, so these
runs fail by its rule.

One difference was not reproduced by any single flip that was replayed: a verified retire that
differs from the reference model in run 76, whose flips 2, 5 and 7 pass alone. It is not in the
table, and flips 0, 1, 3, 4 and 6 of that run were not replayed.

From the verified commit to the pins
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A store or device read that has passed the lockstep compare is no longer covered by it, so every
register that holds one, or the state that routes it, is now either triplicated or covered by
check bits that correct a single upset where the value is read (review rows EH-7 to EH-10). The
``top_path_*`` tests flip one copy or bit of each group, eleven flips a run, and compare the
wheel and AHB streams with the fault-free run of the same build. They pass in both builds with
no error event, rollback or core reset. On the design before these changes the same flips in
the large build stopped the program or changed a
stream in the router, match queue, log pointer and output stage tests. The log entry, AHB,
register fabric and TCM tests pass on both designs, because their flips met idle registers or
entries that were no longer read. The unit tests ``epoch_upset_log``, ``ahb_upset``,
``apb_upset`` and ``tcm_upset`` flip those registers while they hold a transfer, and fail on the
design before the changes.

Only these registers between the commit and the pins of the block's own paths stay single:

.. list-table:: Single registers after the verified commit
   :header-rows: 1

   * - Register
     - Bits
     - Reason
   * - ``u_ahb_mgr.data_addr_q``, ``u_ahb_mgr.event_addr_q``
     - 64
     - detail words of the AHB error events only

The write data of the AHB data phase (``u_ahb_mgr.hwdata_q``, 32 bits) was the last stage before
``HWDATA`` and stood in this table. An upset of it while a write was in its data phase changed
the word on the bus with no error event, which use case 2 forbids. It is now triplicated
(``u_ahb_mgr.u_hwdata``) and drives ``HWDATA`` through its vote, as the address phase drives
``HADDR`` (*Buses and register fabric*, "Upset protection"). ``top_ahb_wdata_upset_<build>`` flips
one copy in the data phase of the mailbox write, the one AHB write of ``control_short``. The
wheel and AHB streams equal the fault-free run and ``TMR_CORRECTIONS`` reads 1. On a copy of
the design before the change (4ee498f) with the new testbench, ``make
test-top_ahb_wdata_upset_large`` with the flip given as ``hwdata_q`` failed: ``HWDATA`` moved,
the mailbox took 0x0000_2001 for 1 and ``TMR_CORRECTIONS`` read 0. ``make test-ahb_upset``,
which flips a copy at every falling edge of a write's data phase, failed there as well (11,706
flips moved ``HWDATA``, and 4,539 writes reached the subordinate with a wrong word).

The store buffer's entry meta (address, strobes, size, target, device flag and tag, 52 bits per
entry) was on this list with one parity bit, so an upset in a released entry ended in
``ERR_SB_COMMIT`` and a core reset. It is now triplicated, 2,496 flops for the 16 entries in
place of 848. The entry data keeps its SECDED check bits and is decoded only after the vote of
the triplicated output stage or forward stage, which hold the raw word and its check bits. With
these changes the flop list gives the store buffer 4,341 bits in 110 registers (2,135 bits in 56
registers before).

The pins of the APB, SPI, UART and PWM ports belong to the register blocks, the sensor unit and
the actuator unit, which were not part of this work.

Safety manager and actuator unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Nothing compares the safety manager or the actuator unit with a second copy, so a single upset
of one of their flops was seen by no check at all. The ladder's state and timers, the watchdog
count, the deadline monitor's flags, the collector's class event and the output valid bits of
both units were single flops. Every flop whose upset could change an output (wheel frame,
torquer gate, inhibit, safe mode, core reset, fault pin, interrupt) or raise an event that the
ladder answers is now triplicated with majority feedback, or carries check bits that are tested
before the value acts.

The tests ``top_ladder_state_upset``, ``top_wdog_count_upset`` and ``top_act_report_upset``, in
both builds, run the short control law with the watchdog and the deadline monitor on and with
``ERR_DEADLINE`` and ``ERR_ACT_CHECK`` raised to rollback class, so that a false event of either
costs a rollback. Each plants one upset per control step, 150 cycles after the step's interrupt
entry (3,000 for the deadline report flag, which is set only late in a period), and requires the
wheel and AHB streams of the fault-free run with the same settings, no error event, no rollback,
no core reset, no safe mode and a low fault pin. They pass in both builds on the changed design.
On the design before the change, each upset was replayed alone in the large build
(``+safeupset_only=N``) on the single flop it replaces. The ladder and watchdog upsets gave the
same outcomes in the small build, whose actuator upsets were not replayed.

.. list-table:: The same upsets on the design before the change, large build
   :header-rows: 1
   :widths: 34 66

   * - Upset
     - What followed
   * - ladder state, RUN to SAFE
     - safe mode at once, the program stopped, zero frames from then on
   * - rollback request
     - a rollback that no error ordered, which the reference model flags
   * - ``ERR_ROLLBACK_FAIL`` valid bit
     - core reset, and the rebooted program's commands differ (wheel 0 frame 4 sends 6,810 for
       6,200)
   * - class event valid bit, with class 0 (log)
     - nothing, because the ladder ignores a log-class event. An upset of a class bit in the
       cycle of a real event was not planted.
   * - fault summary
     - fault pin high until the end of the run (30,423 cycles)
   * - safety interrupt
     - nothing seen, because the program does not enable the safety interrupt in the VIC
   * - watchdog count, bit 31
     - ``ERR_WDOG`` at once, core reset, wheel 0 frame 2 sends 7,790 for 2,955
   * - ``ERR_WDOG`` valid bit
     - core reset, wheel 0 frame 4 sends 6,810 for 6,200
   * - deadline report flag
     - ``ERR_DEADLINE`` at the next tick and a rollback, fault pin high
   * - ``ERR_DEADLINE`` valid bit
     - a rollback, and the monitor's assertion ``MissOnlyOnTick`` failed
   * - wheel 0 applied-error flag
     - an extra frame, so wheel 0 received 13 frames for 12 releases and every later frame was
       one step late; the assertions ``AppliedIsError_A`` and ``AppliedErrorIsError_A`` failed
   * - wheel 1 check-error flag
     - ``ERR_ACT_CHECK`` and a rollback; ``ErrorOnRelease_A`` failed
   * - ``ERR_ACT_CHECK`` valid bit, wheel 0 pending report, wheel 0 transmitter check error,
       torquer 0 check error
     - ``ERR_ACT_CHECK`` and a rollback each
   * - frame-done interrupt
     - nothing seen, the interrupt is not enabled in the VIC

The unit tests ``safety_ctrl_upset`` and ``act_report_upset`` flip one copy of each new group
every few cycles while the units work, each copy in turn, and require the voted value to stay
still and the outcome of the same run without upsets. The large build's flop list now holds
3,569 bits of the safety manager (3,299 before) and 2,384 of the actuator unit (2,190 before).
The fault log's control state followed later, with ``safety_log_upset`` as its unit test, and
brings the safety manager to 3,811 bits. The actuator's commands and the wheel transmitters'
registers followed after the campaign on fc25151 (review rows WT-6 and WT-7), which brings the
actuator unit to 3,808 bits (2,452 before), of which 49 stay single: the release count, the
event detail and its parity bit.

.. list-table:: Flops of the safety manager and the actuator unit, large build
   :header-rows: 1
   :widths: 40 18 12 30

   * - Group
     - Protection
     - Bits
     - Response to one upset
   * - ladder state, timers and output valid bits, rollback budget, class event, sticky bits,
       fault and interrupt summary, watchdog count and valid bit, deadline flags and valid bit
     - TMR
     - 3 x 138
     - outvoted, no event
   * - safety settings: lock and key, classes, drain bound and reboot window, watchdog,
       injection, interrupt and deadline enables
     - TMR
     - 3 x 237
     - outvoted, no event
   * - fault log index, fill, wraps, lost count and sequence number, the collector's holding
       valid bits, write-stage valid bit and source, and lost count of the cycle
     - TMR
     - 3 x 126
     - outvoted, no event, the log reads back exactly
   * - fault log words: the collector's holding and write-stage detail and class words, the
       log's source, detail and class arrays (64 words each)
     - SECDED
     - 1,886 + 6,976
     - corrected when the entry is read, the log reads back exactly
   * - injector request register and ``ERR_INJECT`` valid bit
     - TMR
     - 3 x 75
     - outvoted, nothing planted, no event, with injection on as well
   * - event details and their parity bits (ladder, watchdog, deadline monitor, actuator)
     - parity
     - 165
     - logged with the detail-bad flag. The actuator's detail is written in every cycle, so an
       upset outside the cycle of an event is overwritten unseen.
   * - actuator settings, ``CHECK_ERR``, release pulse, transmitter queue flags, PWM period
       and gate flops
     - TMR
     - 3 x 444
     - outvoted, no event
   * - actuator report groups: limiter flags, report queue, transmitter reports, torquer
       checks, ``CLAMP``
     - TMR
     - 3 x 97
     - outvoted, no event
   * - staged and applied commands and duties, held duties, each copy with its two check bits
     - TMR
     - 3 x 306
     - outvoted, no event. A voted value that fails its check gives a zero command and
       ``ERR_ACT_CHECK``.
   * - transmitter registers: shift register, CRC, frame state, frame command, sequence
       numbers, each copy with its parity bits
     - TMR
     - 3 x 372
     - outvoted, no event. A voted value that fails its check cuts the frame, which is
       resent once, and raises ``ERR_ACT_CHECK``.

These flops stay single, because their upset only changes what software reads or what the log
holds, and no action follows:

.. list-table:: Single flops of the safety manager and the actuator unit
   :header-rows: 1
   :widths: 50 12 38

   * - Register
     - Bits
     - Reason
   * - ``u_collect.count_q``, the deadline monitor's ``misses_q``, ``cycles_q``, ``elapsed_q``,
       ``last_q``, the actuator's ``release_count_q``
     - 496
     - read back only. An upset of ``release_count_q`` changes the count that ``RELEASE``
       reads until the next reset, and no program of this release reads it.
   * - ``u_inject.err_detail_q``, ``u_inject.err_parity_q``
     - 33
     - the detail of ``ERR_INJECT``, logged with the detail-bad flag after an upset
   * - ``u_regs.u_reg_rsp.rsp_q`` of each unit
     - 2 x 34
     - the register response of the fabric's responder, outside these units' own RTL

Note that the register response can change a value that software reads, and a program that
decides on a read (the watchdog kick of a program with a watchdog window reads ``WDOG_COUNT``)
can then act differently. It is listed here as open, not as harmless.

Reset generator, synchronizers, buses and the injector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the campaign on fc25151 the last single flops of the reset generator, the interrupt
synchronizers, the APB subordinate, the register fabric's arbitration and the error injector
were triplicated. That campaign's 635 flips drew each of these bits with a chance of about 2 %
and made only two flips in these units (in the APB subordinate, neither with a difference), so
each group was planted on purpose in a directed test first. Every
top-level test failed on the design before the change in both builds, with the same outcomes in
the small build as in the large one, and passes after it in both. The bit counts are those of a
flop list generated from the changed RTL of the large build.

.. list-table:: Groups triplicated after fc25151, large build
   :header-rows: 1
   :widths: 34 12 10 44

   * - Group
     - Bits before
     - Bits now
     - A single upset before the change
   * - ``u_rst_gen``: power-on synchronizer (two stages) and core-complex reset stage, each
       copy voted by ``dor_rst_vote``
     - 3
     - 9
     - reset the whole block or the core complex for a cycle
   * - ``u_periph.u_irq_sync``: two stages per line, three chains of 16 lines
     - 32
     - 96
     - a one-cycle pulse, which an edge source took as one more interrupt
   * - ``u_periph.u_apb_sub``: state, target and PSLVERR flag, and the captured write flag,
       address, write data and strobes
     - 74
     - 222
     - a wrong word or address written, or a transfer ended early or at another target
   * - ``u_periph.u_regbus``: ready flag after reset and APB wait count
     - 6
     - 18
     - the APB write landed before a data-side write that met it on one register
   * - ``u_periph.u_safety_unit.u_inject``: request register and ``ERR_INJECT`` valid bit,
       with injection on
     - 75
     - 225
     - a flip planted that software did not fire, or a false ``ERR_INJECT``

One single register remains in these units, the injector's event detail with its parity bit
(33 bits), which is flagged when it is logged. The APB subordinate's read data
(``u_apb_sub.rdata_q``, 32 bits), the last stage before ``PRDATA``, was single too, and an upset
in the cycle of ``PREADY`` gave the host a wrong word. It is now triplicated
(``u_apb_sub.u_rdata``) and drives ``PRDATA`` through its vote with the same timing.
``top_apb_rdata_upset_<build>`` flips one copy in the last cycle of a host read of ``SYS.ID``
during ``control_short``, and the host reads 0x444F_5201 with ``TMR_CORRECTIONS`` at 1. On the
same copy of 4ee498f, ``make test-top_apb_rdata_upset_large`` with the flip given as
``rdata_q`` read 0x440F_5201, and ``make test-apb_upset`` failed with 463 wrong reads out of
798 flipped ones. The collector's held class per source and the class in its write stage were
planned for the vote, but they stay without one (review row R9-5): the response comes from the
triplicated class event, and these only go into the log entry. The collector's holding
registers and write stage and the log entries were made SECDED codewords after this campaign,
and the source in the write stage was triplicated (*Safety manager*, "Fault log").

.. list-table:: Directed tests of these groups, on the design before the change (large build)
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What the flips gave
   * - ``top_reset_sync_upset_<build>``
     - The first flip, of the power-on synchronizer's last stage at cycle 28,222, reset the
       whole block. ``CoreResetFollowsPor`` fired, the program never ended (the cycle watchdog
       stopped the run at 300,000 cycles) and wheel 0 received 2 of its 12 frames. The
       second-stage and core-reset flips were not reached in that run.
   * - ``top_irq_sync_upset_<build>``
     - Four flips of line 0's synchronizer, three with the line low and one while a long pulse
       held it high: the handler ran 12 times for 8 rises, and wheel 0 received more frames than
       the fault-free run.
   * - ``top_apb_capture_upset_<build>``
     - Seven host transfers during the control law, each with one flip in the first cycle of its
       access phase (write data, address, strobes, write flag, state and target). Every one left
       or read a wrong word, for example 0x5EA1_C0FE read back for 0x5EA1_C0DE written, and
       ``INJ_SEL`` 0x0025_2413 for 0x0025_2513.
   * - ``top_inject_event_upset_<build>``
     - With injection on and nothing fired, the event valid bit raised ``ERR_INJECT``, and the
       checkpoint request planted a flip that gave ``ERR_CKPT_WALK`` and fired
       ``InjectOnlyOnFire``; the fault log held two entries for none.
   * - ``apb_order_upset`` (bus unit test)
     - The APB wait count set to the hold-off limit as an APB write and a data-side write met on
       one register: the APB went first in all 20 rounds.

The top-level tests compare the wheel, PWM and AHB streams with the fault-free run of the same
build and require no error event (the safety manager's own sources included), no rollback and no
core reset. The interrupt test runs ``irq_fifo`` against a fault-free run of its own and also
requires one handler run per rise. The capture test reads every word back against what the host
wrote.

Error events and status flags of the epoch, recovery and memory units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replay-log escape of seed 10 was one of a kind. Every error event register outside the
cores whose valid bit was a single flop could raise its event on its own, and so could the
status flags that start a response. These flops of the replay log, the TCMs, their event
queues, the checkpoint and the comparator are now triplicated, and every detail word keeps its
parity bit. The store buffer's, the epoch controller's and the two sequencers' event valid bits
were already triplicated (review rows EH-4, RH-2 and the retry's ``u_control``).

The top-level tests ``top_replay_event_upset``, ``top_tcm_init_upset``, ``top_tcm_event_upset``
and ``top_recovery_event_upset``, in both builds, flip one of these flops 150 cycles after the
verified interrupt entry of a control step of the short control law, one flop per step, and
require the fault-free run's wheel and AHB streams, no error event, no rollback and no core
reset. On the design before the change they flipped the single flop and all eight failed:

.. list-table:: The same upsets on the design before the change
   :header-rows: 1
   :widths: 34 66

   * - Upset
     - What followed
   * - replay log, ``err_replay_o`` valid bit
     - ``ERR_REPLAY_DIV`` in the next cycle and a core reset (the seed-10 escape)
   * - replay log, ``err_parity_o`` valid bit, later in the same run
     - ``ERR_LOG_PARITY`` and a second core reset inside the reboot window, so safe mode. Wheel 0
       frame 2 sent 7,790 (large) and -6,935 (small) for 2,955.
   * - ITCM ``init_busy_q``
     - the ITCM was cleared again under the running program, the cores ran on zero words, the
       testbench saw a core reset with no error event, and wheel 0 received 2 of its 12 frames
       (both builds)
   * - ``count_q`` of the corrected, scrub and load event queues
     - a false ``ERR_TCM_CE`` and ``ERR_SCRUB_UE`` (log class, each with a stale detail) and a
       false ``ERR_DTCM_UE_LOAD`` with a rollback
   * - ITCM and DTCM ``inj_pending_q``
     - no event in the run. The armed flip waits for the next write and is corrected when the
       word is read, as ``ERR_TCM_CE``.
   * - checkpoint ``vcopy_bad_q``
     - ``ERR_VCOPY_PARITY`` and a rollback (both builds)
   * - comparator ``mismatch_q`` valid bit, ``inj_pend_q``
     - ``ERR_LOCKSTEP`` and a rollback each. The first also failed the assertion ``OneOutcome``.
   * - comparator ``pend_valid_q``
     - ``ERR_LOCKSTEP`` with detail 0 and a rollback when the false hold expired 64 cycles later
   * - comparator ``sig_pend_q``
     - nothing, because no retire met the false hold in its one cycle

On the changed design the tests flip one copy of each and pass in both builds. The unit tests
``tcm_upset``, ``tcm_init_upset``, ``tcm_err_merge``, ``epoch_upset_router``, ``recovery`` and
``lockstep`` flip copies of the new groups while the units work.

.. list-table:: Event registers and status flags of the epoch, recovery and memory units, large build
   :header-rows: 1
   :widths: 34 14 12 40

   * - Group
     - Protection
     - Bits
     - Response to one upset
   * - replay log, valid bits of ``ERR_REPLAY_DIV`` and ``ERR_LOG_PARITY``
     - TMR (was single)
     - 3 x 2
     - outvoted, no event
   * - ITCM and DTCM clearing flag and row
     - TMR (was single)
     - 3 x 28
     - outvoted, the array is not cleared again
   * - ITCM and DTCM armed injection flag
     - TMR (was single)
     - 3 x 2
     - outvoted, no planted error
   * - ITCM and DTCM hold-off counters (drain, APB, scrubber)
     - TMR (was single)
     - 3 x 42
     - outvoted, the bounds hold
   * - ITCM and DTCM scrub position
     - TMR (was single)
     - 3 x 28
     - outvoted, no word skipped (review row R9-4)
   * - counts of the three TCM event queues
     - TMR (was single)
     - 3 x 8
     - outvoted, no event invented or lost
   * - checkpoint, bad verified copy and its report flag
     - TMR (was single)
     - 3 x 2
     - outvoted, no event
   * - comparator, ``ERR_LOCKSTEP`` valid bit, held request and signature differences, armed
       comparator fault
     - TMR (was single)
     - 3 x 4
     - outvoted, no event
   * - the details of all these events and of the queued TCM events
     - parity
     - 429
     - logged with the detail-bad flag
   * - already triplicated before: store-buffer and tag-order valid bits, retry and rollback
       valid bits, walker report, lost checkpoint, restore source check
     - TMR
     - 3 x 10
     - outvoted, no event

These flops of the same units stay single:

.. list-table:: Single flops of the event paths of the epoch, recovery and memory units
   :header-rows: 1
   :widths: 50 12 38

   * - Register
     - Bits
     - Reason
   * - ``u_itcm.inj_bit_q``, ``u_dtcm.inj_bit_q``
     - 12
     - read only while the triplicated armed flag is set, which needs a software request with
       injection enabled
   * - ``u_itcm.u_scrubber.count_q``, ``u_dtcm.u_scrubber.count_q``
     - 32
     - moves the next scrub read by at most one period
   * - comparator held-difference tags, wait counts and details (``pend_tag_q``,
       ``pend_fetch_q``, ``pend_wait_q``, ``pend_detail_q``, ``sig_tag_q``, ``sig_wait_q``,
       ``sig_detail_q``), the flagged PC in the comparator and the retry (``flag_pc_q``),
       checkpoint ``found_q``
     - 164
     - read only while their triplicated valid bit is set, or they pick only a detail. An
       upset of a detail taken into an event is logged without the detail-bad flag.
   * - checkpoint repair pick, repaired entries, pending repair, walker index and confirm,
       restore sample flags
     - 70
     - a clean entry decodes clean, so an upset writes nothing and raises nothing. A false
       pending repair lengthens the rollback's wait by a cycle.
   * - comparator delay lines (``in_q``, ``out_q``, ``sig_q``) and the checker's reset release
       (``crst_q``)
     - 1,982
     - the cores then differ, ``ERR_LOCKSTEP`` rolls back, and the rollback changes no output
       (23 such rollbacks in the campaign on fc25151, no difference). The ``crst_q`` case has
       no directed test.

With these changes the flop list gives the replay log 3,216 bits (3,212 before), each TCM 616
(516), the event queues 141, 141 and 39 (135, 135 and 35), the checkpoint 4,324 (4,320) and the
comparator 2,465 (2,457), 36,821 bits outside the cores in all. Only the testbench's register
table was regenerated from the changed design, not the campaign's text list, and no campaign
has been run on the change.

Arithmetic and register upsets
------------------------------

Use case 1 asks that at least 99 % of arithmetic and register-file upsets be recovered without
rollback. ``make campaign-uc1`` plants ten such upsets per run through the injection port, 200
runs on each build.

Campaign on 4ee498f
~~~~~~~~~~~~~~~~~~~

``make campaign-uc1`` ran all 200 runs of each build on the RTL of 4ee498f, two or three runs at
a time. The campaign was started in four steps (``UC1_CAMPAIGN_RUNS=50``, 100, 150 and 200), each
of which resumed the finished runs, so that both builds advanced together. Runs 1 to 50 of each
build recorded commit 4ee498f and runs 51 to 200 commit e875e0a, which adds only the block and
sweep sections of this report to 4ee498f, so every run used the same RTL, testbench and
programs. Each build took the same plan: 524 ALU, 489 multiplier, 471 divider and 516
register-file upsets.

.. list-table:: Use-case-1 figures, 4ee498f, ``make campaign-uc1``, 200 runs per build
   :header-rows: 1

   * - Build
     - Flips
     - Retried
     - No flag
     - Rolled back or reset
     - Without rollback (target at least 99 %)
   * - large
     - 2,000
     - 1,685
     - 315
     - 0
     - 100 %
   * - small
     - 2,000
     - 1,689
     - 311
     - 0
     - 100 %

All 400 runs passed, with wheel streams equal to the fault-free run and fault logs equal to the
model's. No run has an escape. Every flip without a flag was a register-file upset (315 and 311
of the 516), and since no stream differed we take these registers to have been written again
before the program read them.

Campaign on d9437f6
~~~~~~~~~~~~~~~~~~~

On commit d9437f6 runs 1 to 50 of each build were run (the make targets
``uc1-run-large-N`` and ``uc1-run-small-N``, one at a time, alternating between the builds),
and the remaining 150 per build did not fit beside the use-case-2 campaign.

.. list-table:: Use-case-1 figures, d9437f6, runs 1 to 50 of ``make campaign-uc1``
   :header-rows: 1

   * - Build
     - Flips
     - Retried
     - No flag
     - Rolled back or reset
     - Without rollback
   * - large
     - 500
     - 431
     - 69
     - 0
     - 100 %
   * - small
     - 500
     - 430
     - 70
     - 0
     - 100 %

Every flip without a flag was a register-file upset, and no stream differed from the fault-free
run, so we take these entries to have been written again before any read. All 100 runs passed,
with wheel streams equal to the fault-free run and fault logs equal to the model's.

The slew under upsets
---------------------

Use case 6 asks that the ten-degree slew of ``control_slew``, with one upset per 10,000 cycles on
average, end within 0.01 degree of the fault-free attitude. ``make campaign-uc6`` runs 30 seeds
in each build, each with its own plan of arithmetic, register-file and core flop upsets drawn by
the campaign script.

Campaign on 4ee498f
~~~~~~~~~~~~~~~~~~~

All 30 runs of each build were run on the RTL of 4ee498f, one or two at a time, in steps of
``UC6_CAMPAIGN_RUNS`` from 2 to 30. Seeds 1 and 2 recorded commit 4ee498f and seeds 3 to 30
commit e875e0a, whose RTL, testbench and programs are those of 4ee498f.

.. list-table:: Use-case-6 figures, 4ee498f, ``make campaign-uc6``, 30 runs per build
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - Large build
     - Small build
   * - Upsets (ALU, shifter, multiplier, divider, register file, core flops)
     - 1,754 (322, 290, 282, 292, 275, 293)
     - 1,769 (326, 292, 283, 296, 277, 295)
   * - Retries, rollbacks, core resets, watchdog expiries
     - 1,325, 102, 0, 0
     - 1,158, 6, 21, 21
   * - Runs that reached the end attitude
     - 30
     - 25 (5 ended in safe mode)
   * - End attitude from the fault-free run, mean and worst (target 0.01 degree)
     - 0.000096 and 0.000714 degree
     - 0.005194 and 0.105754 degree over the 25
   * - Runs within 0.01 degree
     - 30 of 30
     - 23 of 30
   * - Runs that passed every check of the testbench
     - 30 of 30
     - 16 of 30

The large build meets the target in every run, with no core reset and no watchdog expiry, so it
has no escape.

The small build has no checker core, so a core control upset is seen only by the watchdog, as
its requirements allow. The campaign runs it without the watchdog allowance of the directed
test (``+uc6_watchdog_only``), so a run fails on any wrong path that the reference model sees.
Fourteen runs failed. For each of them the upset before the first scoreboard difference or
watchdog expiry was replayed alone (``make campaign-replay CAMPAIGN=uc6 BUILD=small SEED=N
FLIP=K``), and every failure comes from a core flop:

.. list-table:: Failed small-build runs of use case 6, 4ee498f
   :header-rows: 1
   :widths: 14 30 56

   * - Seeds
     - Upset replayed alone
     - Outcome alone
   * - 2, 5
     - bit 1 of ``rsp_count_q`` (seed 2 upset 41, seed 5 upset 1)
     - no event, wrong path until the watchdog's core reset, 0.105754 (seed 2, the case of
       ``top_core_rsp_count_upset_small``) and 0.010455 degree (seed 5), both over the target
   * - 12, 13, 22
     - bits 30, 28 and 5 of the fetch PC (``u_fetch.pc_q``)
     - no event, wrong path, one watchdog expiry and core reset, within 0.01 degree
   * - 8, 29
     - ``discard_q`` bit 0 (seed 8) and ``u_fetch.count_q`` bit 0 (seed 29)
     - the same, within 0.01 degree. Seed 29's ``discard_q`` flip alone passes.
   * - 16, 27
     - bits 9 and 0 of the fetch PC (seed 16 upset 3, seed 27 upset 27)
     - no event and no watchdog expiry. The program runs on from another address, the verified
       stream leaves the reference model, and the slew still ends 0.000000 degree off.
       ``top_fetch_pc_upset_small`` plants the seed-16 flip and fails.
   * - 11, 15, 17, 18, 24
     - ``halted_q``
     - two watchdog expiries, safe mode, the program never ends. This is an artefact of the
       campaign's flop list (below), not a design escape.

The upsets of the core flops are drawn from a fixed list of 50 register names, and the halt
flag in that list is ``halted_q``, which the core now drives from the vote of its triplicated
``u_halted`` (*Core*, "Flush, restore and restart"). The testbench writes the value of the
voted signal, and the write holds until one of the three copies changes. In the large build the comparator sees
the halted core, and the rollback's flush and restart move the copies, so the run recovers
(seeds 11, 15 and others). In the small build the watchdog resets the core, whose copies already
read 0 and do not change, so the core stays halted through both resets and the block enters
safe mode. No single flop upset can do this, since an upset of one copy is outvoted at the next
edge. The list should name a copy (``u_halted.copy_a_q``), which the use-case-2 flop list already
does. It was left as it is, because it also sets the legacy population of the CI tests
``top_uc2_legacy*``.

Stuck-at faults of the arithmetic units
---------------------------------------

Use case 7 asks that at least 97 % of the output-visible stuck-at faults of each arithmetic unit
be flagged before commit. ``make faultsim`` was run once on commit 2d3969c of main, which
changes the epoch unit's data router but none of the four units, with two fault-simulation jobs.
The flow synthesized the four netlists, traced the operands of ``control_law`` in the large
build and simulated every stuck-at fault of every cell output and input port over them.

.. list-table:: Use-case-7 figures, 2d3969c, ``make faultsim``
   :header-rows: 1

   * - Unit
     - Cells
     - Faults
     - Output-visible
     - Flagged before commit
     - Ratio (target 97 %)
   * - ALU
     - 1,758
     - 3,660
     - 1,713
     - 1,699
     - 99.18 %
   * - shifter
     - 950
     - 1,984
     - 951
     - 937
     - 98.53 %
   * - multiplier
     - 5,427
     - 11,004
     - 6,134
     - 6,091
     - 99.30 %
   * - divider
     - 3,061
     - 6,270
     - 2,587
     - 2,573
     - 99.46 %

Every unit meets the target, and the figures equal those of the earlier run. Ten of the
shifter's 14 unflagged faults are stuck-at faults of ``shamt_i``, which has no residue check. The
run also counted five divider faults that hang the division.

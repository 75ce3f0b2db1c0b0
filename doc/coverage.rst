Coverage
========

The simulator that runs the test suite counts no line or branch coverage, so ``make coverage``
runs tests of the suite a second time under Verilator 5.052. The run measures line and branch
coverage of the RTL for each build and counts the cover points of the test plan. It fails when a
build or a test fails, when either build is under 90 % of its lines or of its branches, or when a
cover point of the test plan is not hit. Tests listed as known failures are left out, as in
``make test``, so they stay known failures under Verilator too.

CI runs ``make coverage``, which takes a named subset of the unit and top-level tests (section
"Test subset"). ``make coverage-all`` runs the whole suite the same way. It is run
before each release and whenever a change touches testbench code that the two simulators may
schedule differently (section "Testbench code for both simulators").

How the run works
-----------------

``make coverage`` takes the tests of ``COV_TESTS``, and ``make coverage-all`` every test of
``TESTS``. Each test target is made twice with its own
recipe, so the file list, top module, seed and plusargs are exactly those of ``make test``. In
the first pass every target only records which Verilator build it needs (file list, top and
parameter overrides such as ``-GLockstep=0``) and its cycle limit, and the programs that the
tests load are compiled once. The builds then run in parallel, the top-level ones first because
they take longest. The second pass starts together with the builds, and every target runs its
test as soon as its own build is done. The unit tests go first, so they run while the two
top-level models still compile, and then the top-level tests, those with the highest cycle limit
first. A test passes as in the suite, on exit 0 and a line beginning ``TEST PASSED``, and only
the data of passing tests is merged.

The random-state tests (``top_random_init_<build>`` and their seeds) get Verilator's random
reset of every variable in place of the simulator's option, with the seed of the test. The tests
of the reference model alone (``iss_*``) contain no RTL, so only ``make coverage-all`` runs them.

Coverage is reported for each build on its own. The points of a build are the line and branch
points of its top-level model, so code that a build does not elaborate is not counted against
it. A point is hit when a top-level test of that build or a unit test reaches the same line of
the same RTL file. The unit testbenches instantiate the units with their own parameters, and a
unit test that reaches a line proves the line works, whichever build the line is later used in.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Output under ``build/coverage``
     - Contents
   * - ``report.txt``
     - Line and branch coverage per RTL file and folder for each build, the exclusions applied,
       the hits of the test plan's cover points and of the cover properties in the RTL.
   * - ``report_large.txt``, ``report_small.txt``
     - The coverage of one build. The line beginning ``Target`` gives the verdict.
   * - ``annotated/``
     - Every RTL source with the count of each line over all tests; a line that was never
       reached is marked with ``%``.
   * - ``merged.dat``, ``large.dat``, ``small.dat``, ``unit.dat`` and their ``.info`` files
     - The merged data of all tests, of the top-level tests of each build and of the unit
       tests, in Verilator's format and as lcov files.
   * - ``runs.txt``, ``tests/``
     - The pass or fail line of every test, and each test's log, data, build key and CPU time.
   * - ``times.txt``, ``cpu.txt``
     - The time of the test pass, the CPU time of all runs and the slowest runs, and the CPU
       time of every run.
   * - ``obj/<build>/build.log``
     - The log of each Verilator build.

The scripts are in ``dv/coverage``. The variables ``COV_TESTS`` (the tests to run), ``JOBS``
(parallel builds and runs, the number of cores by default), ``VL_JOBS`` (compile jobs of one
build, half of ``JOBS`` by default) and ``COV_TIMEOUT`` (wall-clock limit of one test, 3,600 s by default) can
be set on the make command line, for example ``make coverage COV_TESTS="tcm_random tcm_race"``.
With ``COV_KEEP=1`` the builds of the last run are kept, and a build is made again only when one
of its files, or a file in one of its include folders, has changed since that build started. With ccache, a top-level
model that is made again takes the unchanged files from the cache, which lies in ``build/ccache``.
A run of a few tests still fails at the end, because one build then has no top-level data, but
the results of those tests are in ``runs.txt``.

Test subset
-----------

The whole suite under Verilator needs every unit build and all top-level tests, several times
what CI can spend on coverage, so CI measures coverage over a subset. It holds the unit tests and the top-level tests of the
families in ``COV_TOP_FAMILIES`` (``dv/coverage/unit.mk``), in each build that has them. A new
test joins the subset by its name: a unit test unless ``COV_UNIT_SKIP`` names its prefix, and a
top-level test of a listed family. The unit testbenches instantiate almost every unit on its own, and their hits count for both builds (see above), so the top-level
tests are needed for the parts that only the whole block has: the top itself, the data router
between the cores, the TCMs and the AHB manager, the recovery path across units, and the cover
points that are bound into ``dor_dcls_top``. Each family is in the subset for the paths below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Family (``top_<family>_<build>``)
     - Paths at the top
   * - ``isa_mem_ahb_wait``
     - Loads and stores of every width through the data router to both TCMs and to the AHB
       pins, with wait states.
   * - ``ahb_errors``, ``hready``
     - AHB error responses to loads and stores, and a stuck ``HREADY`` up to the AHB timeout.
   * - ``apb_race``
     - Host and core on the register bus in the same cycles.
   * - ``uc5_itcm_ue``
     - An uncorrectable ITCM error on fetch through rollback failure, core reset and reboot.
   * - ``div``, ``irq_reexec``, ``ckpt_restore``, ``sb_full``
     - The corner cases of the recovery path that carry cover points of the test plan: a
       mismatch during a division, an interrupt during re-execution, a parity error in the
       shadow copy, and a full store buffer while the checker lags.

The list was cut from 18 families to these 9 after a run of the old subset on 9d1ceaf. We
merged the data of that run again without one family at a time, from the most expensive down,
and left a family out when the rest still hit every line, branch and cover point that it hit.
``uc5_dtcm_ue``, ``wdog``, ``reset_por``, ``replay_read``, ``rb_second``, ``safe_frame``,
``uc3``, ``exc_traps`` and ``isa_mem`` went, 337 CPU s of the run's 690 CPU s of runs. The
figures are in section "Results". Leaving out ``uc5_itcm_ue``, ``ahb_errors`` or
``isa_mem_ahb_wait`` as well would have cost one to twelve branches, so they stay. The tests
that left the subset still run in ``make test`` and in ``make coverage-all``.

``COV_UNIT_SKIP`` leaves out the unit tests of the arithmetic units, the VIC and the SYS block,
the small-build variants of the unit testbenches and the reference model's own tests. Each of
their builds costs 10 to 90 CPU s, 470 CPU s together. In a run of the subset with them,
merging the data without them cost each build 0.1 point of its lines, 0.4 of its branches and no
cover point (section "Results"). Their tests still run in ``make test`` and in ``make
coverage-all``.

Build and run options
---------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Option
     - Reason
   * - ``--cc --exe --main --timing --assert``
     - The testbenches are timed SystemVerilog with their own clocks, and every concurrent
       assertion stays on, as in the suite. Verilator only writes the model, and
       ``compile.sh`` runs its make with the options below.
   * - ``--coverage-line --coverage-user``
     - Line and branch points, and the cover properties. Toggle coverage is not collected.
   * - ``coverage_off`` for the testbench folders
     - Only the RTL is measured, so a small control file turns line points off in every folder
       of the file list outside ``rtl/`` and ``dv/coverage/``. The testbenches' coroutines then
       carry no counters, which makes them smaller to compile and cheaper to run.
   * - ``--timescale 1ns/1ps``
     - The RTL has no timescale of its own, and the suite runs with the same default.
   * - ``-Wno-fatal``
     - Lint of the RTL is the job of ``make lint`` with ``-Wall``. Here the testbenches are
       compiled too, and they write design registers from outside to plant faults, which
       Verilator reports as MULTIDRIVEN.
   * - C++ at ``-O1``, testbench coroutines at ``-O0``
     - Verilator turns the timed processes of a testbench into coroutines, and the top-level
       scenarios end up in one of about 88,000 lines, which takes six minutes to compile at
       ``-O1`` and half a minute at ``-O0``. A generated file that holds coroutines and no part
       of the model's evaluation is therefore compiled at ``-O0``, like the run-once code. The
       rest stays at ``-O1``, because the model runs four times slower at ``-O0``.
   * - ``--output-groups 0``
     - Verilator would otherwise paste the generated files together in groups, and a group
       would mix testbench coroutines with the model's evaluation.
   * - ``-j`` and ``VL_JOBS``
     - Compile jobs of one build, half of ``JOBS`` by default, so the two top-level models
       build side by side on all cores.
   * - ccache
     - Used when it is installed (Debian package ccache, which ``.ci/run`` installs). The cache
       lies in the build folder, because CI runs with an empty home folder. Verilator's run-time
       library (about 27 CPU s) is the same for every build, so the run compiles it once into
       the cache from a one-line model before the builds start, and every build takes it from
       there. A build that ``COV_KEEP=1`` makes again after a testbench change takes the
       unchanged files from the cache too.
   * - ``+verilator+rand+reset+1``
     - Top-level testbench only. Four-state variables start at all ones in place of X
       (two-state ones start at zero, as the language requires). The unit testbenches start at
       zero, because some of their models misbehave when they start at all ones.
   * - ``+verilator+seed+<seed>``
     - The seed of the test target.

The C sources in a file list (the reference model and its DPI-C layer) are compiled as C
objects first and linked into the model, because Verilator would compile them as C++.

Testbench code for both simulators
----------------------------------

Verilator schedules and resolves a few constructs differently from the simulator. Each case
below made a test fail under Verilator only, and each was fixed in the testbench. New testbench
code should avoid them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Construct
     - What happens under Verilator, and the fix
   * - ``wait`` on a function call, such as ``wait (ahb_write_index(addr, data) >= 0)``
     - The wait is sensitive only to the variables named in its expression, not to those the
       function reads, so it never wakes. ``top_apb_race_<build>`` and ``top_overhead_<build>``
       waited for the program's first marker write for ever. The scenarios now poll once a
       cycle (``wait_ahb_write``).
   * - A tristate variable written by several processes
     - The SPI sensor model set ``miso_o`` to ``z`` and to data from three ``always`` blocks.
       Verilator treats each block as a driver of its own and ORs them, so a one put out at
       chip select stuck, and every gyro read all ones. The unit judged every sample dead, so
       ``top_uc4_<build>`` saw no vote and the control law in ``top_control_<build>`` flew
       without rates (8.9 and 21.4 degrees off). MISO now has one continuous assignment from a
       data bit and an enable.
   * - ``sort()`` of a queue of ``int``
     - Verilator 5.052 orders negative values after positive ones. The median vote of the
       sensor model was wrong whenever the three gyros differed in sign, and
       ``top_uc4_large`` failed at sample set 16. The median is now picked by compares.
   * - Variables without an initial value
     - Four-state variables of the testbench start at all ones instead of X. Two-state ones
       start at zero in both simulators.
   * - ``$isunknown`` on memory entries that ``$readmemh`` did not write
     - They are never X under Verilator. The top-level testbench took the last entry that was
       not X as the end of the program image, so under Verilator every top-level test wrote the
       whole ITCM (16,384 words, about 64,000 cycles) over APB before the program started. The
       testbench now counts the words in the image file.

Two earlier changes serve the same purpose. ``tb_tcm`` starts its reset high and lowers it at
time zero, so the reset has a falling edge in a two-state simulator. ``tb_arith`` pulses its
reset between two clock edges, and Verilator evaluates ``disable iff`` only at clock edges, so
under Verilator only the pulse kills the assertion attempts under way with ``$assertkill`` and
turns the assertions back on after the next edge.

None of these differences came from the RTL, and no RTL file was changed. The 18 random-state
tests of both builds pass under Verilator's random reset.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, followed by the reason.
An exclusion names code, never a line number, so it survives edits of the file. It is a whole
file, the lines of a file that match a pattern (``file:/pattern/``), or the lines from one that
matches a first pattern through the next one that matches a second
(``file:/from/,/to/``). A line that cannot be read, or an exclusion that matches no line of its
file, fails the report. The report counts the excluded lines and branches of each build and
lists every exclusion with its reason.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - ``rtl/mem/dor_sram_model.sv``
     - Behavioural SRAM model for simulation only. Synthesis places the PDK macros instead.

Assertions and cover properties create no line or branch points, so no exclusion is needed for
them.

Cover points of the test plan
-----------------------------

The cover points that the test plan in the verification document gives for the recovery path
are written as ``cover property`` statements in small modules under ``dv/coverage/cover``. They are bound into
the RTL (``dor_cov_bind.sv``), so no RTL file changes, and only the coverage builds read them.
Every build reads the bind file, and a bind whose target module is not in a build is ignored, so
a unit test of the safety manager or the epoch unit counts as well as a top-level test. The
bound modules import the RTL packages, so a unit build gets every RTL package ahead of its own
files (``with_covers.sh``).

``dv/coverage/cover/points.txt`` lists every cover point that must be hit, with what it stands
for. The report sums the hits of each over instances and tests, and a point that is missing from
the data or has no hit fails the target by name.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Group
     - Bound into
     - Points
   * - Error sources
     - ``dor_err_collect``
     - An event of each of the 23 sources at the safety manager's input.
   * - Ladder steps
     - ``dor_escalation``
     - Run to rollback, rollback done, rollback refused or failed, run to drain, drain bound
       reached with a drop, drain to hold, hold released, safe mode entered, keyed release.
   * - Recovery kinds
     - ``dor_dcls_top``
     - Retry and rollback on the rewind stream, the start of a core reset, the rise of safe
       mode.
   * - Upset during rollback
     - ``dor_escalation``
     - An error event while the ladder waits for a rollback to finish.
   * - Parity error in the shadow copy
     - ``dor_checkpoint``
     - A parity error in the epoch checkpoint, found by the walker or by a restore from it.
   * - I/O read re-executed after rollback
     - ``dor_io_log``
     - A logged device value taken by a replayed load while the last rewind was a rollback.
   * - Interrupt during re-execution
     - ``dor_dcls_top``
     - An interrupt request raised between a rollback and the first commit after it, and its
       verified entry. The VIC holds requests back while a rollback budget is in use, so the
       entry comes after that commit and never inside the re-execution.
   * - Mismatch mid-division
     - ``dor_dcls_top``
     - A lockstep mismatch while the main core's divider is busy.
   * - Store-buffer-full close while the checker lags
     - ``dor_epoch_ctrl``
     - A store that reaches the store-buffer watermark while an older closed epoch still waits
       for its verification, so the close is deferred.
   * - Full and empty buffers
     - ``dor_store_buffer``, ``dor_io_log``
     - Store buffer full, store buffer drained empty, replay log full, replay log emptied.

The cover properties in the RTL (``DOR_COVER``) are listed in the report too, for information.
They do not fail the target.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - Large build, lines and branches
     - Small build, lines and branches
     - Cover points of the test plan
   * - This subset's 149 tests, merged from the run below and from runs of ``top_div_*``,
       ``top_irq_reexec_*`` and ``top_ckpt_restore_*`` on the shortened corner-case program
     - 97.6 % (3,853 of 3,948) and 97.3 % (1,754 of 1,803)
     - 97.8 % (3,674 of 3,755) and 97.4 % (1,498 of 1,538)
     - 45 of 45
   * - ``make coverage JOBS=2`` on 9d1ceaf, the old subset's 167 tests
     - 97.6 % (3,853 of 3,948) and 97.3 % (1,754 of 1,803)
     - 97.8 % (3,674 of 3,755) and 97.4 % (1,498 of 1,538)
     - 45 of 45
   * - ``make coverage`` in the CI rehearsal on fc25151, the subset's 167 tests
     - 97.6 % and 97.3 %
     - 97.8 % and 97.4 %
     - 45 of 45
   * - ``make coverage`` in the CI rehearsal on 716e9bb, the subset's 157 tests
     - 97.7 % and 97.5 %
     - 97.9 % and 97.7 %
     - 45 of 45
   * - ``make coverage``, CI subset of 140 tests, before this release's RTL changes
     - 98.0 % (3,884 of 3,964) and 97.6 % (1,786 of 1,829)
     - 98.2 % (3,698 of 3,765) and 97.8 % (1,524 of 1,558)
     - 45 of 45
   * - ``make coverage`` with the 33 unit tests of ``COV_UNIT_SKIP`` (173 tests)
     - 98.1 % (3,888 of 3,964) and 98.0 % (1,792 of 1,829)
     - 98.3 % (3,702 of 3,765) and 98.2 % (1,530 of 1,558)
     - 45 of 45
   * - Whole suite (354 tests), the last run before the subset
     - 98.5 % and 98.6 %
     - 98.4 % and 98.4 %
     - 45 of 45

Every test passed in each of these runs. The first five rows are subsets. The first row
is not a run of ``make coverage`` of its own: it merges the data of the 143 tests of the second
row's run that the new subset keeps unchanged with that of six runs of the three families on the
shortened corner-case program, made with ``dv/coverage/coverage.sh`` on the same models. Merged
that way, the old subset with all twelve of its tests on the shortened corner-case and traffic
programs gives the same counts as well. Before this
release's RTL changes the CI subset was run once in full with ``JOBS=4`` on
the shared eight-core machine at a load of 30 to 50: 140 tests passed in 1,617 s, and the run
took 2,209 CPU s. It reaches 0.2 to 1.0 point less than the whole suite, so it stays far above
the 90 % target. Left out on their own, the unit benches of
the epoch unit, the safety manager, the recovery units, the lockstep, the core, the sensors, the
actuators and the TCM each cost between 0.1 and 1.7 points. The safety manager's bench is the
only one that hits nine of the error-source and ladder points, and the recovery bench the only
one that hits ``ShadowParity_C``. Of the cover properties in
the RTL, ``EarlyStall_C``, ``DrainCorrected_C``, ``ForwardCorrected_C`` and
``RollbackTimedOut`` were not hit, as in the whole suite, and neither was ``CoreTagDiffers_C``
(a retire whose tag differs from the epoch unit's own count), which no test of the subset
provokes. No exclusion was added. The largest
holes are the branches of the escalation ladder's rollback wait for a reset-class, safe-class or
second rollback-class error and for the rollback timeout (``dor_escalation``), and the two
failure exits of the rollback sequencer (``dor_rollback_ctrl``).

Run time
--------

Most of the CPU time of a subset run goes into the builds, not the runs. The figures below are
from a run of the subset before ``COV_UNIT_SKIP`` left ten unit builds out (173 tests, 25
builds), with ``JOBS=4`` on the shared eight-core machine while other jobs kept its
load between 10 and 60. The CPU times are user plus system time.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Step (``make coverage``)
     - CPU time
   * - Top-level model, large and small build
     - 547 and 366 CPU s (about 70 s of each in Verilator itself)
   * - Unit-test models, 23 builds
     - 1,103 CPU s, 6 to 123 CPU s each; the epoch unit, both core benches and the recovery
       bench take longest
   * - Verilator's run-time library, compiled once into the cache
     - about 25 CPU s, where each build compiled it again for 27 CPU s before
   * - 36 top-level runs
     - 634 CPU s, 3 to 49 CPU s each (``top_uc5_dtcm_ue_large`` longest)
   * - 137 unit-test runs
     - 161 CPU s
   * - Whole run, with the plan and the reports
     - 2,896 CPU s (48 CPU minutes), 2,125 s on the loaded machine

Verilator inlines every task and function that the testbench's scenario fork calls into one
coroutine, because they read the design by hierarchical name and so cannot stay separate
functions. Code that many scenarios share is therefore copied once for each caller. The flop
list of the upset tests (``tb_uc2_flops.svh``, about 950 registers) was the largest case. It is
now generated as constant tables for its lookups and one function of no time for the flip, in
which each register is written at its own width. The only caller of that function is the flip
server at the end of ``tb_dcls_top.sv``, which the upset tasks hand their register and bit to
and which takes the 1 ps of a flip once. The server is declared after every other process,
because static processes take their random seeds in declaration order, and every seed still
draws the same flips. The C++ of the large build's model went from 1.36 million lines to 650,000,
and its scenario coroutine from 810,000 lines to 85,000. Turning line points off in the
testbench had cut it by 15 % before.

The top-level runs are cheap compared with the builds. The same tests take about as much CPU
time under Verilator as in the simulator of ``make test`` (``top_div_large`` 33 CPU s against 24,
``top_reset_por_large`` 41 against 33, the ISA programs 3 to 6 CPU s against 4 to 11). The
simulator compiles the design again for every test, which costs it a few CPU seconds a test.

The testbench used to plant upsets with ``force`` and ``release``. Verilator reads every
variable that is forced anywhere in the testbench through its force table, in every evaluation
of every test, and the campaigns' flop list names about 250 registers of both cores. Every
upset is now a plain write of the flop at the falling edge, which holds until the next rising
edge as the released force did. The campaigns draw and wait exactly as before, and the six
``top_uc2_*`` tests flip the same bits at the same cycles in the simulator of ``make test``.

The model code was also compiled at ``-O2`` instead of ``-O1`` and left at ``-O1``, because
``top_isa_alu_large`` and ``top_div_large`` then ran 4 to 9 % slower. In a profile of
``top_isa_alu_large`` the model spends about 10 % of its time in Verilator's assertion control
(``assertOnMask``), which the ``$assertoff`` calls of the testbenches bring in, and the rest in
the model's own evaluation.

Two ways to build faster were looked at and not taken. Hierarchical verilation of the core
would compile it once for both cores of the large build, but the testbench writes about 250
core flops by hierarchical name to plant upsets, and Verilator allows no reference into a
hierarchical block. A control-file ``no_inline`` for tasks is not supported by Verilator 5.052,
and ``-fno-inline-funcs`` refuses tasks that reach other modules' variables.

CI
--

``.ci/run`` starts ``make formal`` and ``make coverage`` right after ``make lint`` and ``make
gate-lint``, both in the background and coverage at ``nice`` 10, and then runs ``make test``,
``make elab`` and ``make mutants``. The proofs start first because the TCM proof alone takes
about eleven minutes on one core, and coverage builds its models on the cores that the other
targets leave idle. CI waits for both at the end, prints their logs and fails when either
failed. Every target runs even when an earlier one fails, so one CI run reports them all.

CI is limited in wall time. A machine of this project can have two cores, and CI stops at two
hours, so ``.ci/run`` must pass within 100 minutes pinned to two cores (``taskset -c 0,1``). It
aims at half an hour on eight. The CPU-minute budget of earlier releases is withdrawn. The
rehearsals of this release are described at the end of this chapter, and the older ones below.

The whole ``.ci/run`` was rehearsed once on a clean clone of commit 716e9bb with an empty
``HOME``, on the eight-core machine while a synthesis run and, for its last 20 minutes, a fault
campaign used the same cores. It passed. It took 63 minutes and 254 CPU minutes (14,362 s user
and 909 s system), and its largest process, the C++ compile of the large build's top-level
model, reached 10 GB.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Part of ``.ci/run`` on 716e9bb
     - Figure
   * - ``make test``
     - 422 tests, 419 passed, the 3 listed known failures failed
   * - ``make coverage``, the subset
     - 157 tests passed; 61 CPU minutes (15 builds 2,768 CPU s, of which the large top-level
       model 1,384 and the small one 629; 157 runs 877 CPU s); 3,745 s from start to end at
       ``nice`` 10
   * - the other targets and ``make test``
     - about 193 CPU minutes, the rest of the total

Both budgets were missed: the half-hour aim by the coverage run, whose large top-level model
alone took 3,586 s to build at low priority, and the 200 CPU minutes by about 54. On two cores
the CPU time alone would take about two hours, which is CI's limit. The cost had grown with
this release: the scenario coroutine held the flop table of every unit outside the cores (948
registers, each arm with a 4,096-bit write and a 1 ps delay) inlined at every upset task that
called it, and ``make test`` has about 65 more top-level tests than when the parts were first
measured.

Four changes since then address the largest items. The flop table is called from one process
(section "Run time"). Built alone with four jobs and an empty cache, the large build's
top-level model then took 498 CPU s and at most 1.1 GB in one process, against 1,384 CPU s and
10 GB in the rehearsal, and the small build's took 543 CPU s against 629. The test and mutant
runners ask the simulator for one thread a test (``SIM_SHARED``, ``tools/tools.mk``), because
with a test on every core its extra threads only spin. The test runner makes the reference runs
that two or more tests read (the fault-free streams of ``top_uc2_large``, which 66 tests compare
against, and six others) once before the tests start, where every test that found none made its
own copy. The proofs now run beside the tests instead of after the mutants.

``.ci/run`` was rehearsed twice more with these changes, on clean clones with an empty
``HOME``. Neither run is a clean measurement of the budget.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rehearsal
     - Figure
   * - on 21be4e5, alone
     - 23 minutes and 175 CPU minutes (10,075 s user, 420 s system). ``make test`` passed (471
       tests, the 3 listed known failures failed), and so did lint, elab and formal. Both
       top-level coverage models failed to build, because two flip records left out fields
       that Verilator requires, so their compiles and the 27 top-level coverage runs are
       missing from the figure. One planted bug survived, which a lockstep test now kills.
   * - on fc25151, with a second copy of ``.ci/run`` on the same commit running beside it for
       its first 53 minutes
     - 58 minutes and 216 CPU minutes (12,470 s user, 510 s system). Everything passed but
       ``make formal``, whose TCM proof reached its 30-minute timeout on the doubly loaded
       machine (it now has 60 minutes). Coverage: 167 tests passed, 45 of 45 cover points,
       builds 1,872 CPU s, runs 985 CPU s, 3,445 s from start to end at ``nice`` 10.
       ``make test``: 471 passed, the 3 listed known failures failed. Mutants: 28 killed, 2
       proved equivalent.

The CPU budget is missed: the second rehearsal took 216 CPU minutes against 200, with its
formal run cut short by the timeout and every process slowed by the second run beside it, and
the first would have needed the top-level coverage models (about 940 CPU s to build, from the
second) and their runs on top of its 175. ``make test`` is the largest part, at about 140 CPU
minutes (what is left of the total after the other parts), then the coverage builds (31) and
runs (16) and the proofs (24 in the rehearsal on 716e9bb). The half-hour
aim is missed as well: the alone run would have lasted longer than its 23 minutes with the
top-level coverage models, which build at low priority after the tests.

We timed ``make test`` on a sample before this release, because the shared machine could not
spare a whole run: 45 top-level runs of 44 tests took 1,025 CPU s in the simulator, 22.8 CPU s
on average. The most expensive are the long use-case runs (``top_uc4_random_s1_large`` 64
CPU s, ``top_control_large`` 59, ``top_uc5_scrub_large`` 50, ``top_late_commit_large`` 41), then
the upset tests on ``control_short`` at 19 to 31 CPU s each, which make up most of the suite. The
ISA programs take 4 to 11 CPU s. None of the long tests can be shortened without changing what
it checks: the closed loop needs its 60 control periods to settle, and the use-case-4 and -5
runs measure over every sample set and scrub pass that their figures name.

CPU time of make test by family
-------------------------------

The test runner prints the CPU time of every test (user plus system time of the test's whole
process tree) beside its wall time, and closes with their sum and the time of the shared
reference runs. We measured ``make test`` family by family with it on 9d1ceaf, because the
shared machine could not take the whole suite at once. A family is the tests of one make file,
run as ``TESTS="<its tests>" JOBS=4 bash dv/run_tests.sh`` with ``SIM_SHARED=1``, one family after
another, at a load of 25 to 50 on the eight cores. These are measurements of partial runs. A
reference run is counted in the first family that needed it, and a test's CPU time on the
loaded machine moved by up to a fifth between two runs (``top_hardep_outstanding_small`` took
15.8 and 18.6 CPU s with the same program and streams). The "after" figures are runs of only
the changed tests, with ``JOBS=2``. The other tests were not run again.

.. list-table::
   :header-rows: 1
   :widths: 40 10 25 25

   * - Family (make file)
     - Tests
     - CPU s before (9d1ceaf)
     - CPU s after
   * - ``dv/top/unit.mk``
     - 52
     - 767
     - 665 (traffic program, use case 1)
   * - ``dv/top/tests_corner.mk``
     - 32
     - 713
     - 560 (corner-case program)
   * - ``dv/top/tests_vcopy.mk``
     - 6
     - 190
     - 125 (corner-case program)
   * - ``dv/top/tests_recovery.mk``
     - 9
     - 309
     - 219 (flag-fault program)
   * - ``dv/top/tests_budget.mk``, ``dv/top/tests_hardep.mk``
     - 36
     - 842
     - 841 (tests not changed)
   * - 29 other families, 22 of them top-level
     - 339
     - 4,410
     - not run again
   * - Shared reference runs
     - 10 runs
     - 320
     - about 240 (four runs fewer, estimated from the runs they replace)
   * - ``make test``
     - 474
     - 7,553 (126 CPU minutes)
     - about 7,060 (118 CPU minutes)

The unit tests of all unit testbenches together took 176 CPU s. The top-level tests take the
rest, 20 to 50 CPU s each on the short control law and up to 115 CPU s for the use-case-4 and -6
runs. The simulator compiles the model for each test, about 2.7 CPU s of a top-level test. Its
compile cache stored nothing for the top-level testbench, and its batch mode took more CPU time
for two top-level tests than two separate runs, so neither is used.

The cuts, each with the reason that the checks stay the same:

- The traffic program runs 400 rounds instead of 2,000. Its three tests make their reset or
  mismatch 1,500 to 3,000 cycles in, about a fifth of the way through, and then only need the
  program to pass after its restart. Each fails if the program ends before its event.
- The corner-case program runs 64 rounds instead of 200. Its 31 tests plant all their cases in
  the first rounds and fail when the program ends before every planned case was reached. Every
  case, retry, rollback, core reset and log entry is as before; only the count of device reads
  follows the rounds.
- The flag-fault program's two loops run 1,000 rounds instead of 4,000. The upset comes 500
  cycles into a loop and is retried within a few cycles, and the program still checks the
  stored word and the sum of the loads. The counts are as before; the log entry's tag moved by
  two, because the shorter count loads in one instruction.
- The small build's epoch upset tests, the use-case-1 tests and the rollback budget tests on the
  short control law made fault-free runs of their own, whose wheel and AHB streams were the same
  byte for byte as those of the use-case-2 run with no flips of the same build. They now read
  that run, so four reference runs are gone. The safety-manager and settings upset tests keep
  their own fault-free runs, which are also the same byte for byte, because those runs have the
  watchdog and the raised classes of the upset runs on purpose.
- Coverage runs 9 top-level families instead of 18 (section "Test subset"). In the run of the
  old subset on 9d1ceaf (``make coverage JOBS=2``: 15 builds 1,924 CPU s, 167 runs 690 CPU s) the
  families left out took 337 CPU s.

Every changed test passed in the simulator: the 43 tests on the three shortened programs, the
three use-case-1 tests and the 31 upset and budget tests that now read the use-case-2 streams,
the last with the same log as before line for line. Under Verilator the 43 tests on the shortened
programs, the use-case-1 tests, the eight budget tests and two of the small build's epoch and
path upset tests passed (``COV_KEEP=1 dv/coverage/coverage.sh`` with these 56 tests on the models
of the coverage run, 1,364 CPU s). ccache is used by the coverage builds with ``CCACHE_DIR`` in the build folder,
so it works with an empty ``HOME``; on a clean clone it only saves the run-time library's
compiles. No proof is run twice: the tasks of each ``.sby`` file check disjoint sets of
properties.

Together the cuts save about 500 CPU s of ``make test`` and about 340 CPU s of ``make coverage``,
14 CPU minutes. From the 216 CPU minutes of the rehearsal on fc25151 that gives about 202.

``.ci/run`` was then rehearsed on 4756df7, which holds these cuts and 38 more tests, on a clean
clone with an empty ``HOME``. A few test and proof runs shared the machine with it for part of the
time. It took 32 minutes and 200.6 CPU minutes (11,441 s user, 594 s system), so the budget of 200
is missed by 0.6 minute and the half-hour aim by two. ``make test`` ran 512 tests in 8,029 CPU s
(134 CPU minutes, 228 s of them in the shared reference runs), and coverage ran 153 tests with
2,244 CPU s of builds and 353 of runs, and met its figures (large build 97.6 % lines and 97.5 %
branches, small build 97.8 % and 97.5 %, 45 of 45 cover points). Every target passed but one test,
``top_uc6_small``, whose upsets were then drawn in the testbench and had changed with its processes
(the test now takes the campaign script's plan of seed 1). The builds of the coverage models are
now the largest item after ``make test``.

A second rehearsal on aa85bc5, after that test was mended and with the store drop count change,
ran alone on the machine. It passed every target in 30 minutes and took 216.7 CPU minutes
(12,406 s user, 596 s system): ``make test`` 513 tests in 8,838 CPU s, coverage 154 tests with
2,321 CPU s of builds and 336 of runs, at the same figures. The same work took 16 CPU minutes
more than on the shared machine, mostly in ``make test``, probably because the simulator's extra
threads spin on idle cores; this was not examined further. The budget of 200 CPU minutes is missed.

Rehearsals of this release
~~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` was rehearsed on a clean clone of 2d3969c with an empty ``HOME``, pinned to two cores
(``taskset -c 0,1``), while fault campaigns and layouts used the other six cores for most of its
time. It took 1 hour 43 minutes (11,708 s user, 468 s system) and failed. Lint, ``make test``
(540 of 541 tests passed, the other a listed known failure), ``make elab``, ``make mutants`` (28
killed, M05 and M23 proved equivalent) and ``make formal`` passed. ``make coverage`` failed
because two actuator unit tests gave up waiting for their Verilator build after 3,600 s. On two
cores the unit builds queue behind the two top-level builds, and those run at low priority
beside the test suite, so they finished only after 5,135 and 5,223 s for 662 and 752 CPU s. A
coverage run now waits for its build until every build has ended, with no time limit of its own.
The 152 coverage runs that did run passed, and the large build reached 96.5 % lines and 95.0 %
branches with the two actuator tests missing. The two-core figure was not measured again after
that change, and the 100 minutes were not shown to hold.

On eight cores, on c56158e, the rehearsal took 38 minutes (14,601 s user, 620 s system), with a
coverage build of four tests beside it for its last 20 minutes. Lint, ``make test`` (540 of 542
passed, the other two listed known failures), ``make elab``, ``make mutants`` and ``make formal``
passed. ``make coverage`` met its figures (large build 96.7 % lines and 95.2 % branches, small
build 96.8 % and 94.8 %) but hit 45 of its 46 cover points. ``IrqInReexecution_C`` asked for a
verified interrupt entry between a rollback and its first commit, which the VIC's mask (a request
is held back while a rollback budget is in use) no longer allows. It now asks for a request raised
during the re-execution and its entry after the commit, and ``top_irq_reexec_<build>`` hit it
three times in each build in a coverage run of those tests.

On eight cores, on e347039, which holds both changes, the rehearsal ran alone on the machine. It
passed every target in 38 minutes (15,380 s user, 671 s system): ``make test`` 540 of 542 tests
(the other two listed known failures), 28 planted bugs killed and M05 and M23 proved equivalent,
the three proof folders, and coverage at the figures above with 46 of 46 cover points.

Known issues
------------

The whole suite under Verilator (``make coverage-all``) was last run before this change: 354
tests passed in 3,224 s on the shared machine.

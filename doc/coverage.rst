Coverage
========

The simulator that runs the test suite counts no line or branch coverage, so ``make coverage``
runs the same tests a second time under Verilator 5.052 and measures line and branch coverage of
the RTL there. The target is 90 % of the lines and of the branches under ``rtl/``, merged over
every test. Testbench code is not counted.

How the run works
-----------------

``make coverage`` takes every test of ``TESTS`` except the few listed under `Tests not run`_.
Each test target is made twice with its own recipe, so the file list, top module, seed and
plusargs are exactly those of ``make test``. In the first pass every target only records which
Verilator build it needs (file list, top and parameter overrides such as ``-GLockstep=0``), and
the programs that the tests load are compiled once. The builds then run in parallel, the
top-level ones first because they take longest. In the second pass every target runs its test on
its build. A test passes as in the suite, on exit 0 and a line beginning ``TEST PASSED``, and only
the data of passing tests is merged.

The target fails when a build fails, a test fails or its pass line is missing. It prints the
totals against the 90 % target and does not fail on a miss.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Output under ``build/coverage``
     - Contents
   * - ``report.txt``
     - Line and branch coverage per RTL file, per folder and in total, the exclusions applied and
       the hits of every cover property in the RTL.
   * - ``annotated/``
     - Every RTL source with the count of each line; a line that was never reached is marked
       with ``%``.
   * - ``merged.dat``, ``merged.info``
     - The merged data, in Verilator's format and as an lcov file.
   * - ``runs.txt``, ``tests/``
     - The pass or fail line of every test, and each test's log and data.
   * - ``obj/<build>/build.log``
     - The log of each Verilator build.

The scripts are in ``dv/coverage``. The variables ``COV_TESTS`` (the tests to run) and ``JOBS``
(parallel builds and runs, the number of cores by default) can be set on the make command line,
for example ``make coverage COV_TESTS="tcm_random tcm_race"``.

Build and run options
---------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Option
     - Reason
   * - ``--binary --timing --assert``
     - The testbenches are timed SystemVerilog with their own clocks, and every concurrent
       assertion stays on, as in the suite.
   * - ``--coverage-line --coverage-user``
     - Line and branch points, and the cover properties. Toggle coverage is not collected.
   * - ``--timescale 1ns/1ps``
     - The RTL has no timescale of its own, and the suite runs with the same default.
   * - ``-Wno-fatal``
     - Lint of the RTL is the job of ``make lint`` with ``-Wall``. Here the testbenches are
       compiled too, and they write design registers from outside to plant faults, which
       Verilator reports as MULTIDRIVEN.
   * - C++ at ``-O1``
     - The top-level testbench's scenario tasks become large coroutines that take about six
       minutes to compile at Verilator's default ``-Os``. At ``-O0`` the model runs four times
       slower.
   * - ``+verilator+rand+reset+1``
     - Top-level testbench only. Four-state variables start at all ones in place of X. The
       TCMs and peripherals are reset through the reset synchronizer, and with Verilator's
       default zeros its output would be low from time zero without ever falling, so those
       flops would not be reset before the first clock edge and the assertions that check the
       ports in reset would fail on that edge. The unit testbenches drive their reset directly
       and start at zero, because some of their models misbehave when they start at all ones.
   * - ``+verilator+seed+<seed>``
     - The seed of the test target.

The C sources in a file list (the reference model and its DPI-C layer) are compiled as C
objects first and linked into the model, because Verilator would compile them as C++.

Two testbenches were changed so that they run under Verilator and still pass in the simulator:

* ``tb_tcm`` declared its reset low, so it never had a falling edge in a two-state simulator.
  It now starts high and falls at time zero.
* ``tb_arith`` pulses the reset between two clock edges. Verilator evaluates ``disable iff``
  only at clock edges, so an assertion attempt that started before the pulse was checked
  against the state after it (``HoldKeepsResult`` of the multiplier). Under Verilator only,
  the pulse kills the attempts under way with ``$assertkill`` and turns the assertions back on
  just after the next clock edge.

Tests not run
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``iss_isa``, ``iss_rollback_mem``, ``iss_rollback_traps``
     - They run the reference model alone and contain no RTL.
   * - ``top_random_init_large``, ``top_random_init_small``
     - They start from a random state through the simulator's own option, which has no
       counterpart in this run. Their program is the one of ``top_isa_alu_<build>``.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as a file or a file and
a line range, followed by the reason. The report counts the excluded lines and branches and
names any exclusion that no longer matches a point.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Excluded
     - Reason
   * - ``rtl/mem/dor_sram_model.sv``
     - Behavioural SRAM model for simulation only. Synthesis places the PDK macros instead.

Assertions and cover properties create no line or branch points, so no exclusion is needed for
them.

Results
-------

The figures below are from the last complete run of ``make coverage``. In that run every test
started at all ones, and the unit tests of the actuator, the AHB manager and the APB subordinate
failed under that start. They now start at zero, as in the table above. The ``tb_arith`` build
also failed in that run, before its fix. The data of the 140 passing tests was merged, and the
target failed because of the failing tests.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - RTL folder
     - Lines
     - Branches
   * - ``rtl/actuator``
     - 277 of 333 (83.2 %)
     - 281 of 344 (81.7 %)
   * - ``rtl/bus``
     - 408 of 421 (96.9 %)
     - 388 of 406 (95.6 %)
   * - ``rtl/core``
     - 939 of 945 (99.4 %)
     - 1,090 of 1,099 (99.2 %)
   * - ``rtl/epoch``
     - 573 of 587 (97.6 %)
     - 665 of 684 (97.2 %)
   * - ``rtl/mem``
     - 150 of 155 (96.8 %)
     - 187 of 195 (95.9 %)
   * - ``rtl/recovery``
     - 405 of 414 (97.8 %)
     - 464 of 478 (97.1 %)
   * - ``rtl/safety``
     - 405 of 417 (97.1 %)
     - 476 of 489 (97.3 %)
   * - ``rtl/sensor``
     - 550 of 559 (98.4 %)
     - 626 of 641 (97.7 %)
   * - ``rtl/top``
     - 34 of 34 (100 %)
     - 5 of 6 (83.3 %)
   * - Total
     - 3,741 of 3,865 (96.8 %)
     - 4,182 of 4,342 (96.3 %)

Both totals meet the 90 % target. The actuator folder is low because its unit tests were missing
from that run.

Known issues
------------

Under Verilator these top-level tests fail although they pass in the simulator, so
``make coverage`` fails. Each needs a look at the testbench's scheduling under Verilator before
it is listed elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Seen under Verilator
   * - ``top_apb_race_<build>``
     - The testbench reports that the host made no transfer while the core ran.
   * - ``top_control_<build>``
     - The attitude error at the end is 8.7 degrees in the large build (limit 0.5).
   * - ``top_overhead_<build>``
     - The cycle watchdog expires after 400,000 cycles with no result.
   * - ``top_uc3_large``
     - ``ResponseOnTime`` of the checker core's fetch unit fails.
   * - ``top_uc4_<build>``
     - The voted rate of the first tick does not match the model (kind 0 against 3).

``top_exc_traps_<build>`` fails in the simulator as well, with scoreboard mismatches on the
access-fault traps, and fails here in the same way.

Cover points
------------

The test plan in the verification document names its cover points in words. Those that exist in
the RTL as cover properties (``DOR_COVER``) are counted by this run, and their hits are listed at
the end of ``report.txt``. No testbench has a covergroup yet.

Four of the 29 cover properties were not hit in that run: ``EarlyStall_C`` of the epoch
controller, ``DrainCorrected_C`` and ``ForwardCorrected_C`` of the store buffer (a corrected
single-bit error in a buffered store while it drains or forwards), and ``RollbackTimedOut`` of the
escalation ladder. The cover points of the test plan that are not written as cover properties
(instruction classes, trap causes, vote kinds and the like) are checked by the tests themselves
and are not counted here.

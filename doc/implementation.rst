Implementation
==============

Doric-DCLS is implemented on IHP SG13G2 with one 64 MHz clock (15.625 ns). Setup is timed at the
slow corner (1.08 V, 125 C) and hold at the fast corner (1.32 V, -40 C), and layout reports both
at both corners. Both TCMs are built from the PDK's SRAM macros ``RM_IHPSG13_1P_8192x32_c4``
(data) and ``RM_IHPSG13_1P_4096x8_c3_bm_bist`` (check bits), which ``dor_sram_wrap`` selects
when ``SYNTHESIS`` is defined. The README in ``tools/`` lists the tool behind each step and its
version.

Sign-off of this release ran on ``0c0c390``, the first commit with both the timed reset release
of every unit (section "Constraints") and the RTL of the VIC, lockstep, recovery, epoch and
safety changes. There the lockstep, recovery, epoch and safety units of both builds were
synthesized, laid out and proved, both the synthesized and the routed netlist, both whole tops
were synthesized with the copy check, and every gate-level test was run on both netlists. The
core, TCM, sensor and actuator units were laid out and proved on ``ab88895``, and their netlists
on ``0c0c390`` are the same files, byte for byte. The whole tops and the gate-level tests were
also run on ``ab88895``, ``2d3969c`` and ``4ee498f``, and all of them passed there too.

Synthesis
---------

How to run it
~~~~~~~~~~~~~

``make synth`` synthesizes ``dor_dcls_top`` of the large build against the slow-corner Liberty of
the standard cells and both macros, with the technology and cell LEF for the wire estimate.
``make synth BUILD=small`` does the same for the small build. ``make synth-units`` synthesizes
every design unit on its own, and ``make synth-dor_core`` (or any other unit name) one unit.
The units and the small build's parameters are listed in ``syn/units.mk``. Each run writes into
``build/synth/<build>/<module>/``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``netlist.v``
     - Flat gate-level netlist
   * - ``summary.txt``
     - Cells, registers, area, the ten worst paths (start, end, slack, cells on the path) and
       the layout estimate
   * - ``timing.rpt``
     - The ten worst setup paths in full
   * - ``estimate.txt``
     - The latest paths of each kind by the layout estimate, and the largest operators
   * - ``cells.txt``, ``endpoints.txt``
     - Cell usage, and the 200 worst endpoints
   * - ``groups.txt``
     - Whole top only: the worst path of each group of ``syn/path_groups.txt`` in full
   * - ``copy_check.txt``
     - Whole top only: the copies of the triplicated registers and the reset voter terms found
       in the netlist against those of the RTL (section "Triplicated registers")

Constraints
~~~~~~~~~~~

All runs read one constraint file, ``syn/dor_dcls_top.sdc``. It sets the 15.625 ns clock with
0.25 ns of uncertainty, gives every input and output other than the clock a maximum external
delay of 40 % of the period (6.25 ns) and a separate minimum of 0.5 ns, loads every output with
20 fF and drives every data input from ``sg13g2_buf_4``.

The reset input is treated by design name. In ``dor_dcls_top``, ``rst_ni`` only feeds the reset
synchronizers of ``dor_rst_gen``, so it is the one false path of the file, and the release is
timed from the synchronizer registers onwards. A unit's ``rst_ni`` is driven at the top from a
register, either the synchronized power-on reset or the voted core-complex reset that the
escalation ladder and the watchdog assert and release while the clock runs. A unit run
therefore gives ``rst_ni`` the same budget as a data input (6.25 ns late, 0.5 ns early, driven
from ``sg13g2_buf_4``), and every recovery and removal check behind it is timed. These checks
form the ``asynchronous`` path group of the layout summary, next to ``clk``.

Unit runs apply the same budget to every port of the unit. A unit port is therefore given 40 %
of the period outside the unit, whatever sits behind it at the top level. This is pessimistic
where the neighbour drives or samples the port from a register, and it cannot see a path that
runs combinationally through two units. Those paths are timed only by the top-level run.

Reading the slack figures
~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis gives two setup figures, and they differ a lot on large blocks.

* The layout estimate places the netlist roughly and adds wires, a clock tree and port buffers.
  Synthesis sizes the logic against it, so this is the figure we judge a netlist by.
* The netlist slack in ``summary.txt`` and ``timing.rpt`` times the netlist as written, with an
  ideal clock, wire loads from fan-out alone and no repair. It is useful to find deep logic, but it
  is pessimistic. On the large top of ``2d3969c`` it reports -4.99 ns inside the checker core,
  from its writeback stage into its CSR state (``u_wb.discard_q[0]`` to ``u_csr.state_q[63]``,
  55 cells). On the small top it reports -4.65 ns inside the main core's CSR state
  (``state_q[0]`` to ``state_q[63]``, 55 cells). The core's layout meets setup with 0.54 ns
  (large) and 0.53 ns (small) to spare.

Layout (below) is the sign-off figure.

Whole top
~~~~~~~~~

The figures below were taken with ``make synth`` and ``make synth BUILD=small`` on commit
``0c0c390``, this release's RTL, and before on ``2d3969c`` and ``4ee498f``. On ``ab88895``,
which changes only the constraints of the units, both tops gave the figures of ``2d3969c``.
Both tops meet 64 MHz by the layout estimate on every commit, and synthesis did not relax the
clock. Synthesis uses time left
over to save area, so the estimated slack of a top stays small. The netlist slack is taken with an
ideal clock and fan-out wires and is not a sign-off figure. Each run took two to five minutes with
three threads.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 18 16 16

   * - Build (commit)
     - Cells
     - Registers
     - Area (um2, with macros)
     - Estimated slack (ns)
     - Netlist slack (ns)
   * - large (``0c0c390``)
     - 329,315
     - 52,270
     - 10,084,174
     - 0.15
     - -3.75
   * - small (``0c0c390``)
     - 248,845
     - 40,234
     - 6,372,012
     - 0.44
     - -4.29
   * - large (``2d3969c``)
     - 328,737
     - 52,152
     - 10,057,121
     - 0.17
     - -4.99
   * - small (``2d3969c``)
     - 249,248
     - 40,180
     - 6,368,772
     - 0.22
     - -4.65
   * - large (``4ee498f``)
     - 326,509
     - 51,894
     - 10,042,366
     - 0.14
     - -4.01
   * - small (``4ee498f``)
     - 247,785
     - 39,923
     - 6,346,484
     - 0.39
     - -4.99

On ``0c0c390`` the latest path of each top still runs from the data router's head pointer into
the main core's writeback (0.154 ns large, 0.437 ns small by the estimate), and the worst path
of the limiter group has -3.75 ns (large) and -1.98 ns (small) with the netlist timing. The
rest of this section gives the figures of ``2d3969c``, which were not taken again.

The estimate reports the four latest register-to-register paths of each top of ``2d3969c``:

.. list-table::
   :header-rows: 1
   :widths: 10 40 38 12

   * - Build
     - Start
     - End
     - Slack (ns)
   * - large
     - ``u_epoch_unit.u_data_router.u_head.copy_b_q``
     - ``u_core_main.u_wb.mem_q[0]``
     - 0.169
   * - large
     - ``u_epoch_unit.u_data_router.u_head.copy_b_q``
     - ``u_lockstep.gen_lockstep.mismatch_parity_q``
     - 0.214
   * - large
     - ``u_epoch_unit.u_store_buffer.u_ostage.copy_b_q[15]``
     - ``u_periph.u_safety_unit.u_regs.u_reg_rsp.u_rsp.copy_a_q[16]``
     - 0.232
   * - large
     - ``gen_checker.u_core_checker.u_wb.rsp_count_q[1]``
     - ``gen_checker.u_core_checker.u_ex.u_mul.partial_low_q[48]``
     - 0.267
   * - small
     - ``u_epoch_unit.u_data_router.u_head.copy_b_q``
     - ``u_core_main.u_wb.mem_q[0]``
     - 0.217
   * - small
     - ``u_epoch_unit.u_store_buffer.u_ostage.copy_b_q[12]``
     - ``u_periph.u_vic.u_state.copy_c_q[0]``
     - 0.229
   * - small
     - ``u_epoch_unit.u_data_router.u_head.copy_b_q``
     - ``u_core_main.u_ex.ex_q[37]``
     - 0.310
   * - small
     - ``u_epoch_unit.u_data_router.g_slot[0].u_slot.copy_a_q[135]``
     - ``u_core_main.u_ex.u_mul.partial_low_q[35]``
     - 0.370

In both tops the data router's triplicated head pointer starts the latest path, into the main
core's writeback, and the store buffer's output stage starts a path into a register response or
the VIC. Where such a path crosses from one unit into another, the unit layouts cannot see it
and the top-level estimate is its only timing. The worst input path is ``hready_i`` into the AHB
manager's triplicated state (5.20 ns large, 4.95 ns small). The worst output path runs from the
escalation ladder's state to ``mtq_gate_o`` in the large top (2.90 ns) and to ``wheel_tx_o`` in
the small one (4.41 ns). On ``4ee498f`` the latest paths had 0.140 ns (large, in the checker
core's multiplier) and 0.394 ns (small, from the register fabric's route into the main core).

The estimate names only four paths of each kind, so the paths that matter for the actuators and
the safety manager are also reported by group (``syn/path_groups.txt``, written to ``groups.txt``
and to the end of ``summary.txt``). A group gives the worst path into its end registers from its
start registers and ports, with the netlist timing. None of these paths is among the four of the
estimate, so each has at least 0.26 ns (large) and 0.37 ns (small) by the estimate on
``2d3969c``.

.. list-table::
   :header-rows: 1
   :widths: 14 26 40 10 10

   * - Group
     - Start, large top
     - End, large top
     - Netlist slack, large (ns)
     - Netlist slack, small (ns)
   * - Actuator limiter
     - ``gen_mtq[2].u_limit.u_applied.copy_c_q[3]``
     - ``gen_mtq[2].u_limit.u_applied.copy_b_q[1]``
     - -3.14
     - -2.54
   * - Escalation ladder, any start
     - ``u_core_main.u_csr.state_q[256]``
     - ``u_escalation.u_state.copy_a_q[63]``
     - -1.26
     - -1.12
   * - ITCM drain ready into the ladder
     - ``u_itcm.u_scrubber.count_q[0]``
     - ``u_escalation.u_state.copy_a_q[63]``
     - 6.75
     - 7.18
   * - DTCM drain ready into the ladder
     - ``u_dtcm.u_scrubber.count_q[1]``
     - ``u_escalation.u_state.copy_a_q[63]``
     - 6.58
     - 7.34
   * - Register fabric ready into the ladder
     - ``u_periph.u_apb_sub.u_ctrl.copy_b_q[1]``
     - ``u_escalation.u_state.copy_a_q[63]``
     - 5.60
     - 4.37
   * - AHB ready into the ladder
     - ``u_ahb_mgr.u_state.copy_a_q[196]``
     - ``u_escalation.u_state.copy_a_q[63]``
     - 9.47
     - 9.68

The limiter and ladder names are shortened. Their full prefixes are ``u_periph.u_actuator_unit``
and ``u_periph.u_safety_unit``. In the large top the limiter's worst path stays inside one
magnetorquer's limiter, from its applied command back into it through the slew and magnitude
limits (62 cells). In the small top, which has no magnetorquers, it starts at a wheel's limit
setting (``u_regs.gen_wheel_limit[0].u_limit``, 72 cells). On ``4ee498f`` the large top's worst
limiter path ran from a magnetorquer's limit setting into its flags, at -4.01 ns. Every limiter
path starts and ends inside the actuator unit, so its layout times them in full, and every
register-to-register path of that layout has at least 2.88 ns (large) and 2.87 ns (small) to
spare at the slow corner (section "Layout"). The ladder's worst path starts in the main core's
CSR state in both tops, crosses into the safety unit and is timed only by the top-level estimate.
The drop count that the ladder takes at a reset request puts the drain targets' ready signals on
a path into its state, and these paths have more than 4.3 ns to spare even with the netlist
timing. ``hready_i`` itself reaches the ladder by no combinational path in either netlist.

The peripheral paths carry the ``u_periph`` prefix of ``dor_periph``, which is not listed in
``syn/units.mk``. Its safety, sensor and actuator units are, and the smaller blocks beside them
are synthesized only as part of the top.

Units
~~~~~

Every unit by its own run, with the same constraints. The figures are those of the synthesis
that ``make equiv`` runs, on ``0c0c390`` for the lockstep, recovery, epoch and safety units and
on ``ab88895`` for the others. For every unit its netlist is the same file, byte for
byte, as that of ``make synth-<unit>`` on the same commit, which layout takes. Area is in square
micrometres and includes the SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 14 17 17

   * - Module, large build
     - Cells
     - Registers
     - Area
     - Estimated slack (ns)
     - Netlist slack (ns)
   * - ``dor_core``
     - 36,528
     - 3,077
     - 467,814
     - 0.03
     - -0.93
   * - ``dor_lockstep``
     - 6,443
     - 2,516
     - 166,319
     - 0.06
     - -0.58
   * - ``dor_recovery_unit``
     - 49,228
     - 4,565
     - 675,461
     - 0.13
     - -1.49
   * - ``dor_epoch_unit``
     - 49,204
     - 9,294
     - 830,038
     - 0.14
     - -0.87
   * - ``dor_tcm`` (64 KiB, six macros)
     - 3,510
     - 616
     - 2,523,616
     - 0.10
     - -0.06
   * - ``dor_safety_unit``
     - 51,913
     - 11,360
     - 934,690
     - 0.15
     - -2.25
   * - ``dor_sensor_unit``
     - 49,812
     - 10,119
     - 870,429
     - 0.15
     - -0.87
   * - ``dor_actuator_unit``
     - 21,798
     - 3,781
     - 353,080
     - 0.14
     - -1.33

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 14 17 17

   * - Module, small build
     - Cells
     - Registers
     - Area
     - Estimated slack (ns)
     - Netlist slack (ns)
   * - ``dor_core``
     - 36,671
     - 3,077
     - 470,177
     - 0.15
     - -0.95
   * - ``dor_lockstep`` (no comparator)
     - 1,477
     - 345
     - 29,144
     - 3.67
     - 4.53
   * - ``dor_recovery_unit``
     - 49,228
     - 4,565
     - 675,461
     - 0.13
     - -1.49
   * - ``dor_epoch_unit``
     - 49,445
     - 9,294
     - 830,579
     - 0.17
     - -1.10
   * - ``dor_tcm`` (32 KiB, three macros)
     - 3,380
     - 607
     - 1,289,521
     - 0.08
     - 0.08
   * - ``dor_safety_unit``
     - 51,873
     - 11,360
     - 935,507
     - 0.13
     - -2.10
   * - ``dor_sensor_unit``
     - 25,962
     - 5,487
     - 462,459
     - 0.14
     - -0.39
   * - ``dor_actuator_unit``
     - 8,179
     - 1,582
     - 139,120
     - 0.07
     - -0.88

The estimate of the large build's core meets the clock with 0.03 ns to spare. Its layout meets
setup with 0.54 ns to spare at the slow corner, on the port path from ``drsp_i`` to
``retire_o`` that the estimate names as its latest.

The hold of a commit over a bad verified copy adds a path that crosses the top twice: from
``vcopy_q`` through the whole-copy parity tree to the recovery unit's ``vcopy_ok_o``, into the epoch
controller's commit, and back to the checkpoint's capture select and to the release of the store
buffer and the log. The unit layouts give its ports 40 % of the period on each side, so only the
top-level estimate times the whole path. It is not among the four latest paths that the estimate
reports in either build on ``2d3969c``, so it has at least 0.26 ns (large) and 0.37 ns (small) to
spare, but it was not reported on its own.

Triplicated registers
~~~~~~~~~~~~~~~~~~~~~

Control state that no compare or check bit watches sits in ``dor_tmr_reg``, three copies that each
load the majority of the three. The copies always hold the same value in a fault-free run, so
synthesis would join them into one flop, which a netlist proof with freely matched registers still
accepts. Each copy therefore carries a keep attribute, and we check its survival by counting flops
rather than by the proof. The reset voter ``dor_rst_vote`` keeps its three NAND pair nets in the
same way, so that no copy of the reset is folded into the term of the other two.

``make synth`` checks both whole tops after synthesis (``syn/check_tmr.py``, report in
``copy_check.txt``). The expected counts come from the RTL and not from the netlist. slang
elaborates the build from the same sources as synthesis, and every ``dor_tmr_reg`` instance in
the hierarchy adds its ``Width`` to each of the three copies, and every voter its three pair
terms. In the netlist the check then wants:

* a flop for every bit of ``copy_a_q``, ``copy_b_q`` and ``copy_c_q`` of every instance, and no
  copy flop that the RTL does not have;
* a cell reading each copy of a bit wherever any copy of that bit is read, because a copy that
  nothing reads has been dropped from the vote;
* for every pair net of every voter, one gate driving it that reads a pair of its own, and at
  least one load.

A missing or unread copy, a missing or shared pair term, and a check that cannot run (no netlist,
an elaboration error, a cell that no library describes) fail the run. A bit whose three copies
no cell reads is only listed, since nothing reads its vote either. On ``2d3969c`` and ``4ee498f``
there is no such bit in either top. On ``c4642f0`` there were 11 in the large top and 33 in the
small one. As a test of the check, the small top of ``c4642f0`` was also synthesized with its
keep attributes ignored. That netlist kept 1,608, 1,734 and 2,018 of the 5,657 bits of the three
copies and none of the six pair terms, and the check failed it.

The unit rows below were counted on ``e78890c`` (lockstep and recovery units) and ``1437e21``
(epoch unit) and were not counted again. The top rows are the check's figures on ``2d3969c``.
Its triplicated bus data registers (two instances, 64 bits) and the data router's state of voided
reads (two instances, 43 bits) add four instances and 107 bits to each top. On ``4ee498f``
the check found every copy of 319 instances and 7,413 bits (large) and 234 and 5,679 (small).
On ``0c0c390`` it found every copy of 323 instances and 7,549 bits (large) and 238 and 5,804
(small). Both voters keep their three pair terms in both tops on every commit.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Netlist
     - Instances
     - Bits
     - Flops of copies a, b and c
   * - ``dor_lockstep``, large
     - 1
     - 38
     - 38, 38, 38
   * - ``dor_recovery_unit``, large
     - 6
     - 57
     - 57, 57, 57
   * - ``dor_epoch_unit``, large
     - 37
     - 236
     - 236, 236, 236
   * - ``dor_lockstep``, small
     - 1
     - 44
     - 44, 44, 44
   * - ``dor_recovery_unit``, small
     - 6
     - 57
     - 57, 57, 57
   * - ``dor_epoch_unit``, small
     - 37
     - 236
     - 236, 236, 236
   * - ``dor_dcls_top``, large
     - 323
     - 7,520
     - 7,520, 7,520, 7,520
   * - ``dor_dcls_top``, small
     - 238
     - 5,786
     - 5,786, 5,786, 5,786

The sizes before and after the triplication are given below. The figures before are the previous
rows of this document, taken on ``01a3072`` and ``898c455``, whose RTL of these units is that of
the commit just ahead of the triplication. The figures after are those of ``e78890c`` for the
lockstep and recovery units and of ``1437e21`` for the epoch unit and the tops. They also include
the parity bit of the verified retire, the store buffer's tag parity tests and the retire
numbering of the epoch controller.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Module
     - Cells before
     - Cells after
     - Registers before
     - Registers after
     - Layout instances before
     - Layout instances after
   * - ``dor_lockstep``, large
     - 5,048
     - 5,642
     - 2,365
     - 2,442
     - 10,839
     - 11,484
   * - ``dor_recovery_unit``, large
     - 38,956
     - 38,277
     - 3,610
     - 3,724
     - 47,050
     - 47,780
   * - ``dor_epoch_unit``, large
     - 31,896
     - 33,265
     - 4,760
     - 5,234
     - 41,102
     - 42,022
   * - ``dor_lockstep``, small
     - 708
     - 1,347
     - 256
     - 345
     - 1,520
     - 2,187
   * - ``dor_recovery_unit``, small
     - 38,956
     - 38,277
     - 3,610
     - 3,724
     - 47,139
     - 46,988
   * - ``dor_epoch_unit``, small
     - 31,998
     - 33,247
     - 4,760
     - 5,234
     - 40,544
     - 42,363
   * - ``dor_dcls_top``, large
     - 236,416
     - 238,807
     - 32,574
     - 33,524
     - not laid out
     - not laid out
   * - ``dor_dcls_top``, small
     - 171,504
     - 174,669
     - 24,238
     - 25,202
     - not laid out
     - not laid out

Every triplicated bit adds two flops and its vote. The recovery unit has fewer cells than before
in spite of its 114 new flops. Its checkpoint now selects the whole restore source with one
multiplexer instead of field by field, which we take to be the reason, but the two netlists were
not compared.

Core paths
~~~~~~~~~~

The first layout of ``dor_core`` missed setup at the slow corner by 1.94 ns, on paths that started
at the load response port. The RTL was changed rather than the clock. A load, store or jalr no
longer takes its base (or store data) from a load in WB but waits one cycle, the load residue is
summed from the residues of the bytes taken from the raw word, the load access fault traps from
the registered response queue, and the PMP result marks a refused fetch when its word returns
instead of gating the request. ``dreq_o``, ``kill_o`` and the trap fields of ``retire_o`` no
longer depend on ``drsp_i``.

``make elab`` fails when an index can pass the end of its array or vector, for a read (where
simulation gives x and the netlist any value) and for a write. The last such places were in
``dor_checkpoint``: the repaired-entry read of the repair pick, whose six-bit index reaches past the
50 entries, and the register writes of the verified copy, the repair and the fault injector,
whose five-bit indexes reach past the 31 registers. The repair now goes by entry masks and the
writes by a compare per register, and both builds elaborate with no such finding.

Layout
------

``make pnr`` takes each unit in ``PNR_UNITS`` (``syn/units.mk``, every unit by default) from a
fresh netlist through OpenROAD-flow-scripts on the ihp-sg13g2 platform, with the router in place
of OpenROAD, to GDS. ``make pnr-dor_tcm`` runs one unit and ``BUILD=small`` the small build. The
large top is about 327,000 cells and the small one 248,000, above the specification's limit of
40,000 cells for one layout run, so the flow runs unit by unit from one configuration
(``syn/orfs/config.mk``) and one constraint file. Results go to ``build/pnr/<build>/<unit>/``,
with ``summary.txt`` holding the figures below. ``make pnr`` is not part of CI.

The set-up follows the platform's defaults, with these additions:

* corners ``slow`` and ``fast``, each with the macros' Liberty of the same corner;
* a hold margin of 0.2 ns, so hold repair works at both corners;
* a macro power grid (``syn/orfs/pdn.tcl``), in which horizontal Metal5 straps cross the vertical
  Metal4 pins of ``VDD!``, ``VDDARRAY!`` and ``VSS!`` and are tied up to the core's TopMetal1
  straps;
* standard-cell rows cut 6 um clear of each macro (``syn/orfs/tapcell.tcl``). With the
  platform's default a rail segment under the 8192x32 macro had no via up to the straps;
* filler cells only, because decap cells break rule M1.b beside the macros;
* for ``dor_tcm``, a fixed die (2,600 by 1,500 um for 64 KiB, 2,100 by 900 um for 32 KiB) with
  20 um macro halos, and the macro placer choosing the macro positions;
* for the small build's ``dor_lockstep``, a fixed die of 600 by 600 um, because its 2,272 ports
  need a longer edge than its 1,500 cells would give.

The per-corner slacks come from a separate static timing run on the final netlist and its
extracted parasitics (``syn/orfs/corner_timing.tcl``). It reports the worst setup and hold
slack of every path group at both corners, and ``syn/orfs/pnr_summary.sh`` fails the layout when
any of them is negative, when the ``clk`` or ``asynchronous`` group is missing at either
corner, or when a line of the report cannot be read. A net counts as routed when the final DEF
gives it wiring, and every net with two or more pins is counted. An unrouted net or a router
DRC violation fails the layout too.

The tables below were taken with ``make pnr-<unit>`` and ``make pnr-<unit> BUILD=small``, on
``0c0c390`` for the lockstep, recovery, epoch and safety units and on ``ab88895`` for the core,
TCM, sensor and actuator units. The netlists of the last four on ``0c0c390`` are the same files,
byte for byte, as those laid out. Every one of these sixteen layouts routes every net, with no
router DRC violation and no antenna violation, and meets setup and hold in both path groups at
both corners. In the ``clk`` group the worst setup slack is 0.366 ns (``dor_epoch_unit``, large,
slow corner) and the worst hold slack 0.140 ns (``dor_core``, large, fast corner).

.. list-table::
   :header-rows: 1
   :widths: 24 10 11 12 10 7 8 8 8 8

   * - Unit, large build
     - Instances
     - Cell area (um2)
     - Core area (um2)
     - Nets routed
     - Router DRC
     - Setup slow (ns)
     - Hold slow (ns)
     - Setup fast (ns)
     - Hold fast (ns)
   * - ``dor_core``
     - 45,929
     - 557,364
     - 1,164,520
     - 47,615 of 47,615
     - 0
     - 0.544
     - 0.439
     - 1.951
     - 0.140
   * - ``dor_lockstep``
     - 12,144
     - 237,763
     - 413,937
     - 14,044 of 14,044
     - 0
     - 0.962
     - 0.175
     - 5.910
     - 0.186
   * - ``dor_recovery_unit``
     - 59,387
     - 753,511
     - 1,684,670
     - 60,118 of 60,118
     - 0
     - 0.925
     - 0.458
     - 2.080
     - 0.183
   * - ``dor_epoch_unit``
     - 60,423
     - 956,719
     - 2,069,110
     - 60,711 of 60,711
     - 0
     - 0.366
     - 0.388
     - 1.846
     - 0.181
   * - ``dor_tcm`` (64 KiB)
     - 4,916
     - 71,945
     - 3,648,000
     - 5,168 of 5,168
     - 0
     - 0.777
     - 0.267
     - 2.047
     - 0.190
   * - ``dor_safety_unit``
     - 70,886
     - 1,155,900
     - 2,333,930
     - 71,607 of 71,607
     - 0
     - 1.857
     - 0.266
     - 2.445
     - 0.178
   * - ``dor_sensor_unit``
     - 59,775
     - 992,909
     - 2,168,930
     - 59,866 of 59,866
     - 0
     - 2.762
     - 0.247
     - 6.649
     - 0.159
   * - ``dor_actuator_unit``
     - 24,458
     - 384,127
     - 880,144
     - 24,510 of 24,510
     - 0
     - 1.444
     - 0.254
     - 2.281
     - 0.180

.. list-table::
   :header-rows: 1
   :widths: 24 10 11 12 10 7 8 8 8 8

   * - Unit, small build
     - Instances
     - Cell area (um2)
     - Core area (um2)
     - Nets routed
     - Router DRC
     - Setup slow (ns)
     - Hold slow (ns)
     - Setup fast (ns)
     - Hold fast (ns)
   * - ``dor_core``
     - 46,212
     - 563,531
     - 1,171,720
     - 47,879 of 47,879
     - 0
     - 0.528
     - 0.436
     - 1.945
     - 0.153
   * - ``dor_lockstep`` (no comparator)
     - 2,283
     - 35,816
     - 289,593
     - 2,491 of 2,491
     - 0
     - 5.264
     - 0.232
     - 7.570
     - 0.200
   * - ``dor_recovery_unit``
     - 60,287
     - 760,528
     - 1,684,670
     - 61,018 of 61,018
     - 0
     - 0.631
     - 0.459
     - 1.961
     - 0.163
   * - ``dor_epoch_unit``
     - 61,235
     - 962,494
     - 2,069,790
     - 61,518 of 61,518
     - 0
     - 0.616
     - 0.389
     - 1.953
     - 0.183
   * - ``dor_tcm`` (32 KiB)
     - 4,404
     - 67,880
     - 1,711,480
     - 4,601 of 4,601
     - 0
     - 1.074
     - 0.210
     - 2.151
     - 0.153
   * - ``dor_safety_unit``
     - 70,760
     - 1,155,460
     - 2,335,390
     - 71,466 of 71,466
     - 0
     - 1.778
     - 0.272
     - 2.414
     - 0.193
   * - ``dor_sensor_unit``
     - 31,362
     - 529,266
     - 1,153,730
     - 31,453 of 31,453
     - 0
     - 3.330
     - 0.200
     - 6.892
     - 0.154
   * - ``dor_actuator_unit``
     - 9,307
     - 152,629
     - 345,353
     - 9,362 of 9,362
     - 0
     - 2.064
     - 0.181
     - 2.542
     - 0.193

The ``asynchronous`` group holds the recovery (setup) and removal (hold) checks from ``rst_ni``
to the reset pins of every flop. Its worst recovery slack is 1.012 ns (``dor_recovery_unit``,
small, slow corner) and its worst removal slack 0.219 ns (``dor_actuator_unit``, small, slow
corner). The router buffers the reset net like any other timed net, so a recovery path runs
through 10 to 45 cells of its tree.

.. list-table::
   :header-rows: 1
   :widths: 28 9 9 9 9 9 9 9 9

   * - Unit
     - Recovery slow, large (ns)
     - Removal slow, large (ns)
     - Recovery fast, large (ns)
     - Removal fast, large (ns)
     - Recovery slow, small (ns)
     - Removal slow, small (ns)
     - Recovery fast, small (ns)
     - Removal fast, small (ns)
   * - ``dor_core``
     - 3.817
     - 1.062
     - 7.070
     - 0.538
     - 5.257
     - 0.611
     - 7.649
     - 0.362
   * - ``dor_lockstep``
     - 4.601
     - 0.868
     - 7.370
     - 0.480
     - 7.106
     - 0.409
     - 8.352
     - 0.298
   * - ``dor_recovery_unit``
     - 2.808
     - 0.562
     - 6.677
     - 0.329
     - 1.012
     - 0.513
     - 5.976
     - 0.309
   * - ``dor_epoch_unit``
     - 4.182
     - 0.699
     - 7.179
     - 0.408
     - 4.709
     - 0.469
     - 7.414
     - 0.307
   * - ``dor_tcm``
     - 4.572
     - 0.241
     - 7.348
     - 0.236
     - 6.383
     - 0.297
     - 8.083
     - 0.235
   * - ``dor_safety_unit``
     - 4.982
     - 0.517
     - 7.540
     - 0.323
     - 5.406
     - 0.431
     - 7.698
     - 0.285
   * - ``dor_sensor_unit``
     - 3.921
     - 0.438
     - 7.102
     - 0.282
     - 5.969
     - 0.406
     - 7.906
     - 0.291
   * - ``dor_actuator_unit``
     - 5.724
     - 0.390
     - 7.783
     - 0.309
     - 2.977
     - 0.219
     - 6.728
     - 0.234

Instances include the buffers, clock tree and tie cells that layout adds, but not fill cells. The
cell area is the standard-cell area that the flow reports, without the macros. Each layout took one
to eight minutes with three threads, two layouts at a time on a shared machine.

We ran the kit's KLayout DRC deck, without its extra rules, on the GDS of the small build's actuator
unit (on ``af03475``). It reports the six global minimum-density rules alone (AFil.g and M1.j to
M5.j, 35 % each), because the flow inserts no active or metal fill. Every other rule of the deck
passed. It was not run on any later layout.

The worst setup path of each unit in the ``clk`` group at the slow corner is given below, and
where it starts or ends at a port, the worst path between two registers as well. A port is given
40 % of the period outside the unit (section "Constraints"), so the port paths are bounds rather
than the top's paths.

.. list-table::
   :header-rows: 1
   :widths: 22 30 34 6 8

   * - Unit, large build
     - Start
     - End
     - Cells
     - Slack (ns)
   * - ``dor_core``
     - ``drsp_i[25]``
     - ``retire_o[74]``
     - 16
     - 0.544
   * - ``dor_core``, register to register
     - ``u_fetch.head_q[2]``
     - ``u_ex.ex_q[61]``
     - 51
     - 1.633
   * - ``dor_lockstep``
     - ``c_out_i[743]``
     - ``gen_lockstep.pend_tag_q[1]``
     - 51
     - 0.962
   * - ``dor_lockstep``, register to register
     - ``gen_lockstep.u_control.copy_a_q[28]``
     - ``gen_lockstep.pend_tag_q[1]``
     - 60
     - 5.055
   * - ``dor_recovery_unit``
     - ``flag_i[0]``
     - ``flush_o``
     - 12
     - 0.925
   * - ``dor_recovery_unit``, register to register
     - ``u_checkpoint.vcopy_q[548]``
     - ``u_checkpoint.found_parity_q``
     - 38
     - 2.157
   * - ``dor_epoch_unit``
     - ``dreq_i[65]``
     - ``dreq_ready_o``
     - 15
     - 0.366
   * - ``dor_epoch_unit``, register to register
     - ``u_io_log.u_replay.copy_c_q[4]``
     - ``u_epoch_ctrl.u_closed.copy_c_q[31]``
     - 72
     - 0.479
   * - ``dor_tcm`` (64 KiB)
     - ``scrub_period_i[0]``
     - ``fetch_ready_o``
     - 19
     - 0.777
   * - ``dor_tcm`` (64 KiB), register to register
     - ``g_data[1].u_sram.g_8192x32.u_macro``
     - ``u_s2.copy_c_q[3]``
     - 21
     - 1.391
   * - ``dor_safety_unit``
     - ``ckpt_valid_i``
     - ``irq_hold_o``
     - 4
     - 1.857
   * - ``dor_safety_unit``, register to register
     - ``u_escalation.u_state.copy_b_q[77]``
     - ``u_deadline.cycles_q[31]``
     - 43
     - 5.801
   * - ``dor_sensor_unit``
     - ``reg_req_i[47]``
     - ``u_regs.u_reg_rsp.u_rsp.copy_a_q[0]``
     - 27
     - 2.762
   * - ``dor_sensor_unit``, register to register
     - ``gen_spi[2].u_spi.u_cfg.copy_c_q[3]``
     - ``gen_spi[2].u_chan.u_health.copy_c_q[31]``
     - 70
     - 3.014
   * - ``dor_actuator_unit``
     - ``rst_ni``
     - ``wheel_tx_o[1]``
     - 10
     - 1.444
   * - ``dor_actuator_unit``, register to register
     - ``u_regs.gen_mtq_settings[1].u_limit.copy_a_q[16]``
     - ``gen_mtq[1].u_limit.u_applied.copy_b_q[1]``
     - 61
     - 2.705

.. list-table::
   :header-rows: 1
   :widths: 22 30 34 6 8

   * - Unit, small build
     - Start
     - End
     - Cells
     - Slack (ns)
   * - ``dor_core``
     - ``drsp_i[28]``
     - ``retire_o[73]``
     - 16
     - 0.528
   * - ``dor_core``, register to register
     - ``u_fetch.head_q[0]``
     - ``u_ex.ex_q[12]``
     - 43
     - 1.905
   * - ``dor_lockstep`` (no comparator)
     - ``m_out_i[737]``
     - ``gen_single.flag_pc_q[13]``
     - 26
     - 5.264
   * - ``dor_lockstep`` (no comparator), register to register
     - ``gen_single.vret_q[180]``
     - ``gen_single.flag_pc_q[13]``
     - 21
     - 10.174
   * - ``dor_recovery_unit``
     - ``flag_i[2]``
     - ``flush_o``
     - 12
     - 0.631
   * - ``dor_recovery_unit``, register to register
     - ``u_checkpoint.vcopy_q[547]``
     - ``u_checkpoint.found_parity_q``
     - 40
     - 1.431
   * - ``dor_epoch_unit``
     - ``dreq_i[70]``
     - ``dreq_ready_o``
     - 13
     - 0.616
   * - ``dor_epoch_unit``, register to register
     - ``u_io_log.u_replay.copy_c_q[3]``
     - ``u_epoch_ctrl.u_closed.copy_c_q[4]``
     - 74
     - 0.946
   * - ``dor_tcm`` (32 KiB)
     - ``scrub_period_i[1]``
     - ``apb_ready_o``
     - 16
     - 1.074
   * - ``dor_tcm`` (32 KiB), register to register
     - ``g_data[0].u_sram.g_8192x32.u_macro``
     - ``u_s2.copy_b_q[3]``
     - 16
     - 2.562
   * - ``dor_safety_unit``
     - ``ckpt_valid_i``
     - ``irq_hold_o``
     - 5
     - 1.778
   * - ``dor_safety_unit``, register to register
     - ``u_collect.u_held.copy_c_q[0]``
     - ``u_collect.log_detail_word_q[7]``
     - 26
     - 5.675
   * - ``dor_sensor_unit``
     - ``gen_spi[0].u_spi.u_cfg.copy_a_q[3]``
     - ``gen_spi[0].u_chan.u_health.copy_a_q[31]``
     - 65
     - 3.330
   * - ``dor_actuator_unit``
     - ``safe_mode_i``
     - ``wheel_tx_o[1]``
     - 7
     - 2.064
   * - ``dor_actuator_unit``, register to register
     - ``u_regs.gen_wheel_limit[0].u_limit.copy_a_q[17]``
     - ``gen_wheel[0].u_limit.u_applied.copy_c_q[0]``
     - 65
     - 3.085

The actuator unit drives ``wheel_tx_o`` idle and ``mtq_gate_o`` low while ``rst_ni`` is low,
through gates and not registers. With the reset timed, that port-to-port path is the large
build's worst ``clk`` path (1.444 ns). At the top it starts at the reset synchronizer.

Equivalence
-----------

``make equiv`` proves the synthesized netlist of each unit in ``EQUIV_UNITS`` equal to its RTL,
with synthesis writing its inner stages as hints for the proof. ``make equiv-dor_core`` runs
one unit. ``make equiv-routed`` proves the routed netlist of each unit that ``make pnr`` left,
and ``make equiv-routed-dor_tcm`` one of them. Macros are compared at their pins. Registers are
matched freely rather than one to one, and the result holds from every power-up state of the
netlist.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Synthesized, large
     - Routed, large
     - Synthesized, small
     - Routed, small
   * - ``dor_core``
     - proved
     - proved
     - proved
     - proved
   * - ``dor_lockstep``
     - proved
     - proved
     - proved
     - proved
   * - ``dor_recovery_unit``
     - proved
     - proved
     - proved
     - proved
   * - ``dor_epoch_unit``
     - proved
     - proved
     - proved
     - proved
   * - ``dor_tcm``
     - proved
     - proved
     - proved
     - proved
   * - ``dor_safety_unit``
     - proved
     - proved
     - proved
     - proved
   * - ``dor_sensor_unit``
     - proved
     - proved
     - proved
     - proved
   * - ``dor_actuator_unit``
     - proved
     - proved
     - proved
     - proved

The proofs of the lockstep, recovery, epoch and safety units ran on ``0c0c390`` and those of the
other units on ``ab88895`` (``make equiv-<unit>`` and ``make equiv-routed-<unit>``, each in both
builds). Every one of these 32 proofs ended with exit 0. Each took under two minutes on
three cores, most of it in synthesis.

Gate-level simulation
---------------------

``make gate-sim`` runs the synthesized netlist of the whole top (``make synth`` first) in the
simulator with the PDK's Verilog models of the standard cells and of both SRAM macros, in their
functional form and without timing. ``make gate-safe_frame`` runs one test, and ``BUILD=small``
takes the small build's netlist. The testbench (``dv/gate/tb_gate_top.sv``) reaches the netlist
at its pins alone. It loads the program over the APB, releases the cores and shares the pins,
the clock, the host and AHB models and the device models with the RTL testbench
(``tb_dcls_hookup.svh`` and ``tb_dcls_devices.svh``), adding only pull-ups on the SPI data
inputs. ``make gate-lint``, which CI runs, parses it for both builds with the RTL top in place of
the netlist.

Every register, cell and macro word starts unknown, and the power-on reset falls at once with
every input known. We check that the run really starts from X (some outputs must be unknown
before the reset), and then sample every output mid-cycle from the first edge after the reset
is released to the end of the test. An unknown bit on any of them fails the test. The outputs
are the APB and AHB outputs, SPI clock, select and data, the wheel UART lines, wheel inhibit,
the H-bridge gates, and ``safe_mode_o``, ``core_reset_o`` and ``fault_o``.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Stimulus and check
     - Result
   * - ``safe_frame``
     - The ``safe_frame`` program streams wheel commands. 1,500 cycles after a wheel frame
       starts, the host raises an injected event of class safe. Safe mode must follow within
       200 cycles, with every wheel inhibited, every gate low, the wheel lines idle when it
       rises and the core complex in reset two cycles later, and no wheel frame may carry a bad
       CRC.
     - passed, large and small (``0c0c390``, ``ab88895``, ``2d3969c`` and ``4ee498f``), safe
       mode 6 cycles after the request
   * - ``isa_alu``, ``isa_muldiv``, ``isa_branch``, ``isa_mem``, ``isa_rvc``, ``exc_traps``
     - The self-checking ISA programs must write the pass value to the mailbox.
     - all six passed, large and small (``0c0c390``, ``ab88895``, ``2d3969c`` and ``4ee498f``)

The simulator read the kit's SRAM models, not the project's behavioural model. Each test took under
a minute with three threads. 137 output bits of the large build (115 of the small) were unknown
before the reset, and none was unknown at any sample after its release, over 9,068 to 16,751
cycles per test on every commit.

What was not run
----------------

* Layout of the whole top, which is too large for one flow run. The units are laid out
  separately, so paths between units are timed only by the top-level synthesis estimate.
* Timing with parasitics of the top's share of a unit's reset path, from the synchronizer or the
  voter's register to the unit's ``rst_ni``. The unit layouts give it the port budget of 6.25 ns
  and time the rest.
* KLayout DRC on any layout after ``af03475``, KLayout DRC's extra rules, and LVS. No
  metal or active fill is inserted, so the global density rules fail until it is.
* Gate-level simulation with timing (SDF), and of the routed netlists.
* A proof of either whole top against its RTL. The copy check counts the triplicated copies and
  voter terms of each top against an elaboration of its RTL, but proves nothing of its logic.
* The copy counts of the single units in section "Triplicated registers" were not taken again.

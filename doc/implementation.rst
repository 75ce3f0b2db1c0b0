Implementation
==============

Doric-DCLS is implemented on IHP SG13G2 with one 64 MHz clock (15.625 ns). Setup is timed at the
slow corner (1.08 V, 125 C) and hold at the fast corner (1.32 V, -40 C), and layout reports both
at both corners. Both TCMs are built from the PDK's SRAM macros ``RM_IHPSG13_1P_8192x32_c4``
(data) and ``RM_IHPSG13_1P_4096x8_c3_bm_bist`` (check bits), which ``dor_sram_wrap`` selects
when ``SYNTHESIS`` is defined. The README in ``tools/`` lists the tool behind each step and its
version.

Sign-off of this release ran on commit ``4ee498f``. Both whole tops were synthesized with the
copy check, every unit of both builds was synthesized and proved equal to its RTL, the actuator,
safety, sensor, TCM, lockstep and core units of both builds were laid out and their routed
netlists proved, and every gate-level test was run on both netlists. The epoch and recovery
units were not laid out on ``4ee498f``. Their layouts below are those of ``1437e21`` (epoch unit)
and ``e78890c`` (recovery unit), whose RTL of these units is older than this release's, so they
say nothing about it.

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
20 fF and drives every data input from ``sg13g2_buf_4``. The only timing exception is a false
path from ``rst_ni``. The reset input is asynchronous and is synchronized inside the block, so
its release is timed from the synchronizer onwards and the pin itself has no timed path.

Unit runs apply the same file to the unit's own ports. A unit port is therefore given 40 % of
the period outside the unit, whatever sits behind it at the top level. This is pessimistic where
the neighbour drives or samples the port from a register, and it cannot see a path that runs
combinationally through two units. Those paths are timed only by the top-level run. The same
holds for reset release: a unit's reset port is false, so the recovery checks from the reset
synchronizer and from the core complex's registered reset are timed only in the top.

Reading the slack figures
~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis gives two setup figures, and they differ a lot on large blocks.

* The layout estimate places the netlist roughly and adds wires, a clock tree and port buffers.
  Synthesis sizes the logic against it, so this is the figure we judge a netlist by.
* The netlist slack in ``summary.txt`` and ``timing.rpt`` times the netlist as written, with an
  ideal clock, wire loads from fan-out alone and no repair. It is useful to find deep logic, but it
  is pessimistic. On the large top of ``4ee498f`` it reports -4.01 ns inside the actuator unit,
  from a magnetorquer limit setting into that magnetorquer's limiter flags
  (``u_regs.gen_mtq_settings[0].u_limit.copy_a_q[17]`` to
  ``gen_mtq[0].u_limit.u_flags.copy_b_q[4]``, 66 cells). On the small top it reports -4.99 ns
  inside the main core's CSR state (``state_q[0]`` to ``state_q[63]``, 57 cells). The layouts of
  the actuator unit and the core meet setup with 2.0 ns and 0.48 ns to spare.

Layout (below) is the sign-off figure.

Whole top
~~~~~~~~~

The figures below were taken with ``make synth`` and ``make synth BUILD=small`` on commit
``4ee498f``, this release's RTL. Both tops meet 64 MHz by the layout estimate, and synthesis did
not relax the clock. Synthesis uses time left over to save area, so the estimated slack of a top
stays small. The netlist slack is taken with an ideal clock and fan-out wires and is not a
sign-off figure. Each run took about two minutes with three threads.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 18 17 17

   * - Build
     - Cells
     - Registers
     - Area (um2, with macros)
     - Estimated slack (ns)
     - Netlist slack (ns)
   * - large
     - 326,509
     - 51,894
     - 10,042,366
     - 0.14
     - -4.01
   * - small
     - 247,785
     - 39,923
     - 6,346,484
     - 0.39
     - -4.99

The estimate reports the four latest register-to-register paths of each top:

.. list-table::
   :header-rows: 1
   :widths: 10 40 38 12

   * - Build
     - Start
     - End
     - Slack (ns)
   * - large
     - ``gen_checker.u_core_checker.u_wb.rsp_count_q[1]``
     - ``gen_checker.u_core_checker.u_ex.u_mul.partial_high_q[47]``
     - 0.140
   * - large
     - ``u_core_main.u_ex.ex_q[130]``
     - ``u_dtcm.u_s1.copy_a_q[36]``
     - 0.220
   * - large
     - ``u_core_main.u_ex.ex_q[130]``
     - ``u_epoch_unit.u_store_buffer.u_committed.copy_a_q[13]``
     - 0.224
   * - large
     - ``u_lockstep.gen_lockstep.vret_q[184]``
     - ``u_periph.u_vic.u_state.copy_b_q[0]``
     - 0.234
   * - small
     - ``u_periph.u_regbus.u_route.copy_b_q[6]``
     - ``u_core_main.u_ex.ex_q[31]``
     - 0.394
   * - small
     - ``u_epoch_unit.u_data_router.u_head.copy_a_q``
     - ``u_core_main.u_ex.u_mul.partial_high_q[43]``
     - 0.398
   * - small
     - ``u_epoch_unit.u_store_buffer.u_ostage.copy_a_q[10]``
     - ``u_periph.u_vic.u_state.copy_c_q[0]``
     - 0.444
   * - small
     - ``u_periph.u_regbus.u_route.copy_b_q[6]``
     - ``u_core_main.u_wb.mem_q[0]``
     - 0.458

In the large top the checker core's multiplier is the latest, and three paths leave the main
core's execute stage or the lockstep's verified retire for the DTCM, the store buffer and the VIC.
In the small top the register fabric's triplicated route and the data router's head pointer start
paths into the main core, and the store buffer's output stage a path into the VIC. Where such a
path crosses from one unit into another, the unit layouts cannot see it and the top-level
estimate is its only timing. The worst input path is ``hready_i`` into the AHB manager's
triplicated state (2.62 ns large, 4.64 ns small). The worst output path runs from the escalation
ladder's state to ``mtq_gate_o`` in the large top (3.29 ns) and to ``wheel_tx_o`` in the small
one (4.17 ns).

The estimate names only four paths of each kind, so the paths that matter for the actuators and
the safety manager are also reported by group (``syn/path_groups.txt``, written to ``groups.txt``
and to the end of ``summary.txt``). A group gives the worst path into its end registers from its
start registers and ports, with the netlist timing. None of these paths is among the four of the
estimate, so each has at least 0.23 ns (large) and 0.45 ns (small) by the estimate.

.. list-table::
   :header-rows: 1
   :widths: 14 26 40 10 10

   * - Group
     - Start, large top
     - End, large top
     - Netlist slack, large (ns)
     - Netlist slack, small (ns)
   * - Actuator limiter
     - ``u_regs.gen_mtq_settings[0].u_limit.copy_a_q[17]``
     - ``gen_mtq[0].u_limit.u_flags.copy_b_q[4]``
     - -4.01
     - -2.74
   * - Escalation ladder, any start
     - ``u_core_main.u_csr.state_q[65]``
     - ``u_escalation.u_state.copy_a_q[58]``
     - -1.91
     - -0.67
   * - ITCM drain ready into the ladder
     - ``u_itcm.u_scrubber.count_q[1]``
     - ``u_escalation.u_state.copy_a_q[58]``
     - 6.53
     - 6.94
   * - DTCM drain ready into the ladder
     - ``u_dtcm.u_scrubber.count_q[1]``
     - ``u_escalation.u_state.copy_a_q[58]``
     - 6.23
     - 7.24
   * - Register fabric ready into the ladder
     - ``u_periph.u_apb_sub.u_ctrl.copy_c_q[4]``
     - ``u_escalation.u_state.copy_a_q[58]``
     - 5.46
     - 3.97
   * - AHB ready into the ladder
     - ``u_ahb_mgr.u_state.copy_a_q[196]``
     - ``u_escalation.u_state.copy_a_q[58]``
     - 8.99
     - 9.62

The limiter and ladder names are shortened. Their full prefixes are ``u_periph.u_actuator_unit``
and ``u_periph.u_safety_unit``. In the large top the limiter's worst path runs from a
magnetorquer's limit setting through its slew and magnitude limits into its flags (66 cells). In
the small top, which has no magnetorquers, it stays inside one wheel's limiter, from its applied
command back into it (``gen_wheel[1].u_limit.u_applied``, 66 cells). Both start and end inside the
actuator unit, so its layout times them in full, and every register-to-register path of that
layout has at least 2.88 ns (large) and 2.87 ns (small) to spare at the slow corner (section
"Layout"). The ladder's worst path starts in the main core's CSR state in both tops, crosses into
the safety unit and is timed only by the top-level estimate. The drop count that the ladder takes
at a reset request puts the drain targets' ready signals on a path into its state, and these
paths have more than 3.9 ns to spare even with the netlist timing. ``hready_i`` itself reaches
the ladder by no combinational path in either netlist.

The peripheral paths carry the ``u_periph`` prefix of ``dor_periph``, which is not listed in
``syn/units.mk``. Its safety, sensor and actuator units are, and the smaller blocks beside them
are synthesized only as part of the top.

Units
~~~~~

Every unit by its own run, with the same constraints, on ``4ee498f``. The figures are those of
the synthesis that ``make equiv`` runs. For the six units laid out on this commit its netlist
is the same file, byte for byte, as that of ``make synth-<unit>``, which layout takes. Area is in
square micrometres and includes the SRAM macros.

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
     - 36,745
     - 3,077
     - 469,888
     - -0.01
     - -0.81
   * - ``dor_lockstep``
     - 5,834
     - 2,451
     - 158,446
     - 0.01
     - -0.57
   * - ``dor_recovery_unit``
     - 48,371
     - 4,532
     - 670,641
     - 0.22
     - -2.31
   * - ``dor_epoch_unit``
     - 48,865
     - 9,165
     - 821,646
     - 0.18
     - -0.68
   * - ``dor_tcm`` (64 KiB, six macros)
     - 3,501
     - 616
     - 2,523,677
     - 0.01
     - -0.10
   * - ``dor_safety_unit``
     - 51,284
     - 11,339
     - 932,428
     - 0.21
     - -1.22
   * - ``dor_sensor_unit``
     - 49,812
     - 10,119
     - 870,429
     - 0.15
     - -0.87
   * - ``dor_actuator_unit``
     - 21,928
     - 3,781
     - 353,830
     - 0.11
     - -1.31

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
     - 36,838
     - 3,077
     - 470,613
     - 0.01
     - -0.97
   * - ``dor_lockstep`` (no comparator)
     - 1,479
     - 345
     - 29,159
     - 3.70
     - 4.43
   * - ``dor_recovery_unit``
     - 48,371
     - 4,532
     - 670,641
     - 0.22
     - -2.31
   * - ``dor_epoch_unit``
     - 48,813
     - 9,165
     - 821,167
     - 0.14
     - -0.81
   * - ``dor_tcm`` (32 KiB, three macros)
     - 3,395
     - 607
     - 1,289,527
     - 0.13
     - 0.26
   * - ``dor_safety_unit``
     - 51,510
     - 11,339
     - 931,164
     - 0.13
     - -1.15
   * - ``dor_sensor_unit``
     - 25,962
     - 5,487
     - 462,459
     - 0.14
     - -0.39
   * - ``dor_actuator_unit``
     - 8,132
     - 1,582
     - 139,290
     - 0.20
     - -0.47

The estimate of the large build's core misses the clock by 0.009 ns (synthesis reports this as
within the spread between estimate and layout, and does not relax the clock). Its layout meets
setup with 0.48 ns to spare at the slow corner, on the port path from ``drsp_i`` to
``retire_o`` that the estimate names as its latest.

The hold of a commit over a bad verified copy adds a path that crosses the top twice: from
``vcopy_q`` through the whole-copy parity tree to the recovery unit's ``vcopy_ok_o``, into the epoch
controller's commit, and back to the checkpoint's capture select and to the release of the store
buffer and the log. The unit layouts give its ports 40 % of the period on each side, so only the
top-level estimate times the whole path. It is not among the four latest paths that the estimate
reports in either build on ``4ee498f``, so it has at least 0.23 ns (large) and 0.45 ns (small) to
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
no cell reads is only listed, since nothing reads its vote either. On ``4ee498f`` there is no such
bit in either top. On ``c4642f0`` there were 11 in the large top and 33 in the small one. As a
test of the check, the small top of ``c4642f0`` was also synthesized with its keep attributes
ignored. That netlist kept 1,608, 1,734 and 2,018 of the 5,657 bits of the three copies and none
of the six pair terms, and the check failed it.

The unit rows below were counted on ``e78890c`` (lockstep and recovery units) and ``1437e21``
(epoch unit) and were not counted again. The top rows are the check's figures on ``4ee498f``.
Both voters keep their three pair terms in both tops.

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
     - 319
     - 7,413
     - 7,413, 7,413, 7,413
   * - ``dor_dcls_top``, small
     - 234
     - 5,679
     - 5,679, 5,679, 5,679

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
extracted parasitics (``syn/orfs/corner_timing.tcl``). A net counts as routed when the final
DEF gives it wiring, and every net with two or more pins is counted.

The tables below were taken with ``make pnr-<unit>`` and ``make pnr-<unit> BUILD=small`` on
``4ee498f``, for the actuator, safety, sensor, TCM, lockstep and core units. Every one of these
twelve layouts routes every net, with no router DRC violation and no antenna violation, and meets
setup and hold at both corners. The worst setup slack is 0.483 ns (``dor_core``, large, slow
corner) and the worst hold slack 0.119 ns (``dor_tcm``, large, fast corner).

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
     - 45,364
     - 555,188
     - 1,171,200
     - 47,045 of 47,045
     - 0
     - 0.483
     - 0.432
     - 1.922
     - 0.172
   * - ``dor_lockstep``
     - 11,387
     - 228,609
     - 394,559
     - 13,238 of 13,238
     - 0
     - 1.908
     - 0.219
     - 6.308
     - 0.179
   * - ``dor_tcm`` (64 KiB)
     - 4,785
     - 70,353
     - 3,648,000
     - 5,036 of 5,036
     - 0
     - 0.877
     - 0.125
     - 2.087
     - 0.119
   * - ``dor_safety_unit``
     - 69,765
     - 1,149,920
     - 2,325,960
     - 70,464 of 70,464
     - 0
     - 2.492
     - 0.272
     - 2.715
     - 0.173
   * - ``dor_sensor_unit``
     - 60,002
     - 995,111
     - 2,168,930
     - 60,092 of 60,092
     - 0
     - 2.729
     - 0.231
     - 6.621
     - 0.175
   * - ``dor_actuator_unit``
     - 25,030
     - 386,640
     - 881,494
     - 25,080 of 25,080
     - 0
     - 2.008
     - 0.224
     - 2.508
     - 0.178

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
     - 45,808
     - 557,380
     - 1,172,240
     - 47,522 of 47,522
     - 0
     - 0.546
     - 0.391
     - 1.958
     - 0.167
   * - ``dor_lockstep`` (no comparator)
     - 2,373
     - 36,308
     - 289,593
     - 2,581 of 2,581
     - 0
     - 5.288
     - 0.249
     - 7.583
     - 0.202
   * - ``dor_tcm`` (32 KiB)
     - 4,408
     - 67,367
     - 1,711,480
     - 4,610 of 4,610
     - 0
     - 0.966
     - 0.247
     - 2.114
     - 0.148
   * - ``dor_safety_unit``
     - 70,083
     - 1,153,000
     - 2,323,760
     - 70,787 of 70,787
     - 0
     - 1.859
     - 0.373
     - 2.445
     - 0.176
   * - ``dor_sensor_unit``
     - 31,805
     - 530,273
     - 1,153,730
     - 31,899 of 31,899
     - 0
     - 3.195
     - 0.196
     - 6.816
     - 0.168
   * - ``dor_actuator_unit``
     - 9,353
     - 153,382
     - 345,353
     - 9,408 of 9,408
     - 0
     - 2.335
     - 0.241
     - 2.646
     - 0.196

Instances include the buffers, clock tree and tie cells that layout adds, but not fill cells. The
cell area is the standard-cell area that the flow reports, without the macros. Each layout took 3
to 14 minutes with three threads, two layouts at a time on three cores of a shared machine.

The epoch and recovery units were not laid out on ``4ee498f``. Their last layouts, on the RTL of
``1437e21`` (epoch unit) and ``e78890c`` (recovery unit), met setup and hold at both corners with
every net routed and no router DRC violation, but their RTL has changed since, so these figures
are not this release's:

.. list-table::
   :header-rows: 1
   :widths: 24 12 14 14 9 9 9 9

   * - Unit (commit)
     - Instances
     - Core area (um2)
     - Nets routed
     - Setup slow (ns)
     - Hold slow (ns)
     - Setup fast (ns)
     - Hold fast (ns)
   * - ``dor_recovery_unit``, large (``e78890c``)
     - 47,780
     - 1,306,860
     - 48,482 of 48,482
     - 1.067
     - 0.413
     - 2.137
     - 0.178
   * - ``dor_epoch_unit``, large (``1437e21``)
     - 42,022
     - 1,290,040
     - 42,302 of 42,302
     - 0.786
     - 0.306
     - 2.022
     - 0.169
   * - ``dor_recovery_unit``, small (``e78890c``)
     - 46,988
     - 1,306,860
     - 47,692 of 47,692
     - 1.110
     - 0.321
     - 2.145
     - 0.172
   * - ``dor_epoch_unit``, small (``1437e21``)
     - 42,363
     - 1,290,040
     - 42,636 of 42,636
     - 0.548
     - 0.292
     - 1.933
     - 0.174

We ran the kit's KLayout DRC deck, without its extra rules, on the GDS of the small build's actuator
unit (on ``af03475``). It reports the six global minimum-density rules alone (AFil.g and M1.j to
M5.j, 35 % each), because the flow inserts no active or metal fill. Every other rule of the deck
passed. It was not run on any layout of ``4ee498f``.

The worst setup path of each unit at the slow corner is given below, and where it starts or ends
at a port, the worst path between two registers as well. A port is given 40 % of the period
outside the unit (section "Constraints"), so the port paths are bounds rather than the top's
paths.

.. list-table::
   :header-rows: 1
   :widths: 22 30 34 6 8

   * - Unit, large build
     - Start
     - End
     - Cells
     - Slack (ns)
   * - ``dor_core``
     - ``drsp_i[22]``
     - ``retire_o[73]``
     - 18
     - 0.483
   * - ``dor_core``, register to register
     - ``u_wb.mem_q[130]``
     - ``u_ex.ex_q[76]``
     - 69
     - 1.453
   * - ``dor_lockstep``
     - ``m_out_i[738]``
     - ``gen_lockstep.pend_tag_q[0]``
     - 50
     - 1.908
   * - ``dor_lockstep``, register to register
     - ``gen_lockstep.u_control.copy_a_q[30]``
     - ``gen_lockstep.pend_tag_q[0]``
     - 51
     - 6.298
   * - ``dor_tcm`` (64 KiB)
     - ``scrub_period_i[0]``
     - ``fetch_ready_o``
     - 17
     - 0.877
   * - ``dor_tcm`` (64 KiB), register to register
     - ``g_data[0].u_sram.g_8192x32.u_macro``
     - ``u_s2.copy_c_q[3]``
     - 16
     - 2.077
   * - ``dor_safety_unit``
     - ``ckpt_valid_i``
     - ``irq_hold_o``
     - 3
     - 2.492
   * - ``dor_safety_unit``, register to register
     - ``u_collect.u_held.copy_a_q[9]``
     - ``u_collect.held_detail_word_q[683]``
     - 29
     - 5.762
   * - ``dor_sensor_unit``
     - ``reg_req_i[49]``
     - ``u_regs.u_reg_rsp.u_rsp.copy_b_q[0]``
     - 28
     - 2.729
   * - ``dor_sensor_unit``, register to register
     - ``gen_spi[1].u_spi.u_cfg.copy_a_q[3]``
     - ``gen_spi[1].u_chan.u_health.copy_b_q[30]``
     - 58
     - 2.908
   * - ``dor_actuator_unit``
     - ``safe_mode_i``
     - ``mtq_gate_o[6]``
     - 7
     - 2.008
   * - ``dor_actuator_unit``, register to register
     - ``gen_wheel[3].u_limit.u_applied.copy_a_q[2]``
     - ``gen_wheel[3].u_limit.u_applied.copy_b_q[1]``
     - 61
     - 2.885

.. list-table::
   :header-rows: 1
   :widths: 22 30 34 6 8

   * - Unit, small build
     - Start
     - End
     - Cells
     - Slack (ns)
   * - ``dor_core``
     - ``drsp_i[24]``
     - ``retire_o[73]``
     - 17
     - 0.546
   * - ``dor_core``, register to register
     - ``u_ex.ex_q[164]``
     - ``u_ex.ex_q[67]``
     - 72
     - 1.555
   * - ``dor_lockstep`` (no comparator)
     - ``m_out_i[737]``
     - ``gen_single.flag_pc_q[4]``
     - 24
     - 5.288
   * - ``dor_lockstep`` (no comparator), register to register
     - ``gen_single.vret_q[7]``
     - ``gen_single.flag_pc_q[21]``
     - 25
     - 9.711
   * - ``dor_tcm`` (32 KiB)
     - ``scrub_period_i[0]``
     - ``fetch_ready_o``
     - 17
     - 0.966
   * - ``dor_tcm`` (32 KiB), register to register
     - ``g_data[0].u_sram.g_8192x32.u_macro``
     - ``u_s2.copy_c_q[55]``
     - 12
     - 2.634
   * - ``dor_safety_unit``
     - ``ckpt_valid_i``
     - ``irq_hold_o``
     - 4
     - 1.859
   * - ``dor_safety_unit``, register to register
     - ``u_wdog.u_count.copy_b_q[2]``
     - ``u_wdog.u_count.copy_a_q[32]``
     - 35
     - 6.146
   * - ``dor_sensor_unit``
     - ``gen_spi[0].u_spi.u_cfg.copy_a_q[1]``
     - ``gen_spi[0].u_chan.u_health.copy_a_q[31]``
     - 69
     - 3.195
   * - ``dor_actuator_unit``
     - ``safe_mode_i``
     - ``wheel_tx_o[1]``
     - 6
     - 2.335
   * - ``dor_actuator_unit``, register to register
     - ``u_regs.gen_wheel_limit[0].u_limit.copy_a_q[17]``
     - ``gen_wheel[0].u_limit.u_applied.copy_b_q[0]``
     - 62
     - 2.870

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
     - proved (``e78890c``)
     - proved
     - proved (``e78890c``)
   * - ``dor_epoch_unit``
     - proved
     - proved (``1437e21``)
     - proved
     - proved (``1437e21``)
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

Every cell without a commit is a proof on ``4ee498f`` (``make equiv-<unit>`` and ``make
equiv-routed-<unit>``, each in both builds), and every one of these 28 proofs ended with exit 0.
The routed proofs of the recovery and epoch units are those of their last layouts, on the commits
named, and were not run on ``4ee498f``. Each proof took under five minutes on three cores,
most of it in synthesis.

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
     - passed, large and small (``4ee498f``), safe mode 6 cycles after the request
   * - ``isa_alu``, ``isa_muldiv``, ``isa_branch``, ``isa_mem``, ``isa_rvc``, ``exc_traps``
     - The self-checking ISA programs must write the pass value to the mailbox.
     - all six passed, large and small (``4ee498f``)

The simulator read the kit's SRAM models, not the project's behavioural model. Each test took under
a minute with three threads. 137 output bits of the large build (115 of the small) were unknown
before the reset, and none was unknown at any sample after its release, over 9,068 to 16,751
cycles per test.

What was not run
----------------

* Layout of the whole top, which is too large for one flow run. The units are laid out
  separately, so paths between units are timed only by the top-level synthesis estimate.
* Layout of the epoch and recovery units on ``4ee498f``, and so the proofs of their routed
  netlists on it.
* KLayout DRC on any layout of ``4ee498f``, KLayout DRC's extra rules, and LVS. No metal or active
  fill is inserted, so the global density rules fail until it is.
* Gate-level simulation with timing (SDF), and of the routed netlists.
* A proof of either whole top against its RTL. The copy check counts the triplicated copies and
  voter terms of each top against an elaboration of its RTL, but proves nothing of its logic.
* The copy counts of the single units in section "Triplicated registers" were not taken again.

Implementation
==============

Doric-DCLS is implemented on IHP SG13G2 with one 64 MHz clock (15.625 ns). Setup is timed at the
slow corner (1.08 V, 125 C) and hold at the fast corner (1.32 V, -40 C), and layout reports both
at both corners. Both TCMs are built from the PDK's SRAM macros ``RM_IHPSG13_1P_8192x32_c4``
(data) and ``RM_IHPSG13_1P_4096x8_c3_bm_bist`` (check bits), which ``dor_sram_wrap`` selects
when ``SYNTHESIS`` is defined. The README in ``tools/`` lists the tool behind each step and its
version.

The tcm, safety and sensor units were laid out and proved on commit ``af03475``. The actuator unit
of both builds and the large build's core were taken on commit ``01a3072``, and the small build's
core on ``898c455``. The RTL of these units has not changed since. The lockstep and recovery units
of both builds were laid out and proved again on commit ``e78890c``. That commit triplicates the
control registers of the lockstep, recovery and epoch units and of the VIC that no compare or check
bit watches, adds parity on the lockstep's verified retire and tests the store buffer's tag parity
where it decides. The epoch unit of both builds was laid out and proved again, both whole tops
synthesized again and every gate-level test run again on commit ``1437e21``, in which the epoch
controller numbers the retires itself and the store buffer releases only retired stores. The other
units' RTL is the same on both commits. Both whole tops were synthesized once more on commit
``c4642f0``, an intermediate state of the RTL whose safety, epoch, recovery and common blocks are
still changing (section "Whole top").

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
  is pessimistic. On the large top of ``c4642f0`` it reports -3.67 ns from the checker core's CSR
  state into the lockstep's pending tag (``u_csr.state_q[289]`` to ``pend_tag_q[9]``, 78 cells).
  On the small top it reports -4.41 ns inside the main core's CSR state (``state_q[0]`` to
  ``state_q[61]``, 55 cells). The core's layout meets setup.

Layout (below) is the sign-off figure.

Whole top
~~~~~~~~~

The figures below were taken with ``make synth`` and ``make synth BUILD=small`` on commit
``c4642f0``. Its RTL is an intermediate state. The safety manager, the epoch unit, the recovery
unit other than the checkpoint and the common blocks are still being changed, so the figures will
move before the release and are not the release's. Both tops meet 64 MHz by the layout estimate,
and synthesis did not relax the clock. Synthesis uses time left over to save area, so the
estimated slack of a top stays small. The netlist slack is taken with an ideal clock and fan-out
wires and is not a sign-off figure.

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
     - 295,662
     - 50,089
     - 9,692,679
     - 0.14
     - -3.67
   * - small
     - 218,369
     - 38,124
     - 6,022,644
     - 0.25
     - -4.41

The estimate reports the four latest register-to-register paths of each top:

.. list-table::
   :header-rows: 1
   :widths: 10 40 38 12

   * - Build
     - Start
     - End
     - Slack (ns)
   * - large
     - ``gen_checker.u_core_checker.u_wb.wb_q[135]``
     - ``gen_checker.u_core_checker.u_wb.mem_q[0]``
     - 0.142
   * - large
     - ``gen_checker.u_core_checker.u_wb.rsp_count_q[1]``
     - ``gen_checker.u_core_checker.u_ex.u_mul.partial_high_q[47]``
     - 0.203
   * - large
     - ``u_epoch_unit.u_data_router.u_head.copy_b_q``
     - ``u_core_main.u_wb.mem_q[0]``
     - 0.251
   * - large
     - ``gen_checker.u_core_checker.u_wb.rsp_head_q``
     - ``gen_checker.u_core_checker.u_ex.ex_q[32]``
     - 0.252
   * - small
     - ``u_epoch_unit.u_data_router.u_head.copy_c_q``
     - ``u_core_main.u_wb.mem_q[0]``
     - 0.250
   * - small
     - ``u_epoch_unit.u_store_buffer.u_ostage.copy_b_q[24]``
     - ``u_periph.u_vic.u_state.copy_c_q[0]``
     - 0.321
   * - small
     - ``u_core_main.u_ex.u_mul.partial_low_q[17]``
     - ``u_core_main.u_wb.wb_q[0]``
     - 0.435
   * - small
     - ``u_epoch_unit.u_store_buffer.u_ostage.copy_b_q[24]``
     - ``u_periph.u_sensor_unit.u_regs.u_reg_rsp.u_rsp.copy_a_q[10]``
     - 0.570

The latest paths end in the cores' writeback, multiplier and execute stages, in the VIC's state and
in a sensor register response. In the large top the checker core's own writeback is the latest,
and in both tops the data router's triplicated head pointer starts a path into the main core's
writeback. Where such a path crosses from one unit into another, the unit layouts cannot see it
and the top-level estimate is its only timing. The worst input path is ``hready_i`` into the AHB
manager's triplicated state (2.21 ns large, 2.48 ns small). The worst output path runs from the
escalation ladder's state to ``mtq_gate_o`` in the large top (2.49 ns) and from the reset
synchronizer to ``pslverr_o`` in the small one (5.37 ns).

The estimate names only four paths of each kind, so the paths that matter for the actuators and
the safety manager are also reported by group (``syn/path_groups.txt``, written to ``groups.txt``
and to the end of ``summary.txt``). A group gives the worst path into its end registers from its
start registers and ports, with the netlist timing. None of these paths is among the four of the
estimate, so each has at least 0.25 ns (large) and 0.57 ns (small) by the estimate.

.. list-table::
   :header-rows: 1
   :widths: 14 26 40 10 10

   * - Group
     - Start, large top
     - End, large top
     - Netlist slack, large (ns)
     - Netlist slack, small (ns)
   * - Actuator limiter
     - ``gen_wheel[3].u_limit.u_applied.copy_c_q[3]``
     - ``gen_wheel[3].u_limit.u_applied.copy_c_q[1]``
     - -3.58
     - -1.78
   * - Escalation ladder, any start
     - ``u_core_main.u_csr.state_q[193]``
     - ``u_escalation.u_state.copy_a_q[50]``
     - -1.61
     - -1.83
   * - ITCM drain ready into the ladder
     - ``u_itcm.u_scrubber.count_q[1]``
     - ``u_escalation.u_state.copy_a_q[50]``
     - 6.37
     - 7.42
   * - DTCM drain ready into the ladder
     - ``u_dtcm.u_scrubber.count_q[1]``
     - ``u_escalation.u_state.copy_a_q[50]``
     - 6.17
     - 7.49
   * - Register fabric ready into the ladder
     - ``u_periph.u_apb_sub.u_ctrl.copy_a_q[2]``
     - ``u_escalation.u_state.copy_a_q[50]``
     - 6.20
     - 5.66
   * - AHB ready into the ladder
     - ``u_ahb_mgr.u_state.copy_a_q[196]``
     - ``u_escalation.u_state.copy_a_q[50]``
     - 9.15
     - 9.25

The limiter and ladder names are shortened. Their full prefixes are ``u_periph.u_actuator_unit``
and ``u_periph.u_safety_unit``. In the large top the limiter's worst path stays inside one wheel's
limiter, from its applied command back into it through the slew and magnitude limits (65 cells).
In the small top it starts at the wheel's limit setting (``u_regs.gen_wheel_limit[0].u_limit``).
The ladder's worst path starts in the main core's CSR state in both tops. The drop count that the
ladder takes at a reset request puts the drain targets' ready signals on a path into its state,
and these paths have more than 5 ns to spare even with the netlist timing. ``hready_i`` itself
reaches the ladder by no combinational path in either netlist.

The tops were synthesized after the move of the peripheral units into ``dor_periph``, so the
peripheral paths carry the ``u_periph`` prefix. ``dor_periph`` is not listed in
``syn/units.mk``. Its safety, sensor and actuator units are, and the smaller blocks beside them
are synthesized only as part of the top, as before.

Units
~~~~~

Every unit by its own run, with the same constraints. Area is in square micrometres and includes
the SRAM macros.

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
     - 36,514
     - 3,072
     - 467,800
     - 0.10
     - -0.96
   * - ``dor_lockstep``
     - 5,642
     - 2,442
     - 156,135
     - 0.15
     - -0.43
   * - ``dor_recovery_unit``
     - 38,277
     - 3,724
     - 524,251
     - 0.05
     - -2.07
   * - ``dor_epoch_unit``
     - 33,265
     - 5,234
     - 517,991
     - 0.16
     - -0.38
   * - ``dor_tcm`` (64 KiB, six macros)
     - 2,063
     - 220
     - 2,493,395
     - 0.07
     - -0.38
   * - ``dor_safety_unit``
     - 34,029
     - 8,279
     - 654,853
     - 0.13
     - -1.57
   * - ``dor_sensor_unit``
     - 24,521
     - 4,785
     - 420,097
     - 0.10
     - -0.96
   * - ``dor_actuator_unit``
     - 10,359
     - 1,221
     - 147,065
     - 0.00
     - -1.41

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
     - 36,555
     - 3,072
     - 469,170
     - 0.08
     - -1.22
   * - ``dor_lockstep`` (no comparator)
     - 1,347
     - 345
     - 27,586
     - 4.06
     - 4.77
   * - ``dor_recovery_unit``
     - 38,277
     - 3,724
     - 524,251
     - 0.05
     - -2.07
   * - ``dor_epoch_unit``
     - 33,247
     - 5,234
     - 517,929
     - 0.12
     - -0.56
   * - ``dor_tcm`` (32 KiB, three macros)
     - 1,945
     - 217
     - 1,259,608
     - 0.08
     - -0.13
   * - ``dor_safety_unit``
     - 35,029
     - 8,279
     - 657,795
     - 0.08
     - -1.77
   * - ``dor_sensor_unit``
     - 12,348
     - 2,538
     - 214,928
     - 0.02
     - -0.31
   * - ``dor_actuator_unit``
     - 3,180
     - 410
     - 47,307
     - 0.08
     - -0.07

The hold of a commit over a bad verified copy adds a path that crosses the top twice: from
``vcopy_q`` through the whole-copy parity tree to the recovery unit's ``vcopy_ok_o``, into the epoch
controller's commit, and back to the checkpoint's capture select and to the release of the store
buffer and the log. The unit layouts give its ports 40 % of the period on each side, so only the
top-level estimate times the whole path. It is not among the four latest paths that the estimate
reports in either build on ``c4642f0``, so it has at least 0.25 ns (large) and 0.57 ns (small) to
spare, but it was not reported on its own. Inside the recovery unit's layout every register-to-register path has
at least 3.12 ns to spare.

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
no cell reads is only listed, since nothing reads its vote either. On ``c4642f0`` these are 11 bits
in the large top (bit 0 of the DTCM's second pipeline stage and bits 76 to 85 of the VIC state)
and 33 in the small one (the same and bits 37 to 58 of the safety manager's injection register).
As a test of the check, the small top was also synthesized with its keep attributes ignored. That
netlist kept 1,608, 1,734 and 2,018 of the 5,657 bits of the three copies and none of the six
pair terms, and the check failed it.

The unit rows below were counted on ``e78890c`` (lockstep and recovery units) and ``1437e21``
(epoch unit). The top rows are the check's figures on ``c4642f0``, where both tops hold far more
triplicated state than the units did then. Both voters keep their three pair terms in both tops.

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
     - 317
     - 7,391
     - 7,391, 7,391, 7,391
   * - ``dor_dcls_top``, small
     - 232
     - 5,657
     - 5,657, 5,657, 5,657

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
top is about 233,000 cells, above the specification's limit of 40,000 cells for one layout run,
so the flow runs unit by unit from one configuration (``syn/orfs/config.mk``) and one constraint
file. Results go to ``build/pnr/<build>/<unit>/``, with ``summary.txt`` holding the figures
below. ``make pnr`` is not part of CI.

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
  need a longer edge than its 700 cells would give.

The per-corner slacks come from a separate static timing run on the final netlist and its
extracted parasitics (``syn/orfs/corner_timing.tcl``). A net counts as routed when the final
DEF gives it wiring, and every net with two or more pins is counted.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 10 9 9 9 9 9

   * - Unit
     - Instances
     - Core area (um2)
     - Nets routed
     - Router DRC
     - Setup slow (ns)
     - Hold slow (ns)
     - Setup fast (ns)
     - Hold fast (ns)
   * - ``dor_core``
     - 46,180
     - 1,164,520
     - 47,903 of 47,903
     - 0
     - 0.253
     - 0.438
     - 1.842
     - 0.170
   * - ``dor_lockstep``
     - 11,484
     - 387,128
     - 13,336 of 13,336
     - 0
     - 1.955
     - 0.228
     - 6.278
     - 0.174
   * - ``dor_recovery_unit``
     - 47,780
     - 1,306,860
     - 48,482 of 48,482
     - 0
     - 1.067
     - 0.413
     - 2.137
     - 0.178
   * - ``dor_epoch_unit``
     - 42,022
     - 1,290,040
     - 42,302 of 42,302
     - 0
     - 0.786
     - 0.306
     - 2.022
     - 0.169
   * - ``dor_tcm`` (64 KiB)
     - 3,473
     - 3,648,000
     - 3,722 of 3,722
     - 0
     - 0.533
     - 0.226
     - 1.947
     - 0.114
   * - ``dor_safety_unit``
     - 49,947
     - 1,634,360
     - 50,599 of 50,599
     - 0
     - 2.137
     - 0.265
     - 6.358
     - 0.165
   * - ``dor_sensor_unit``
     - 32,294
     - 1,045,420
     - 32,385 of 32,385
     - 0
     - 3.896
     - 0.261
     - 7.168
     - 0.158
   * - ``dor_actuator_unit``
     - 12,281
     - 366,654
     - 12,336 of 12,336
     - 0
     - 2.073
     - 0.270
     - 2.554
     - 0.169
   * - ``dor_core``, small
     - 45,250
     - 1,170,680
     - 46,918 of 46,918
     - 0
     - 0.561
     - 0.357
     - 1.942
     - 0.173
   * - ``dor_lockstep`` (no comparator), small
     - 2,187
     - 289,593
     - 2,395 of 2,395
     - 0
     - 5.090
     - 0.218
     - 7.522
     - 0.202
   * - ``dor_recovery_unit``, small
     - 46,988
     - 1,306,860
     - 47,692 of 47,692
     - 0
     - 1.110
     - 0.321
     - 2.145
     - 0.172
   * - ``dor_epoch_unit``, small
     - 42,363
     - 1,290,040
     - 42,636 of 42,636
     - 0
     - 0.548
     - 0.292
     - 1.933
     - 0.174
   * - ``dor_tcm`` (32 KiB, small)
     - 2,835
     - 1,711,480
     - 3,037 of 3,037
     - 0
     - 0.756
     - 0.131
     - 2.036
     - 0.128
   * - ``dor_safety_unit``, small
     - 51,490
     - 1,638,040
     - 52,131 of 52,131
     - 0
     - 2.111
     - 0.221
     - 6.364
     - 0.179
   * - ``dor_sensor_unit``, small
     - 16,465
     - 534,373
     - 16,562 of 16,562
     - 0
     - 4.139
     - 0.229
     - 7.206
     - 0.179
   * - ``dor_actuator_unit``, small
     - 3,886
     - 116,920
     - 3,941 of 3,941
     - 0
     - 2.331
     - 0.214
     - 2.653
     - 0.178

Instances include the buffers, clock tree and tie cells that layout adds, but not fill cells. Every
unit of both builds routes every net, with no router DRC violation and no antenna violation, and
meets setup and hold at both corners. Each layout took 2 to 10 minutes with eight threads on a
shared machine. The reruns on ``e78890c`` and ``1437e21`` took 3 to 11 minutes each with six
threads.

We ran the kit's KLayout DRC deck, without its extra rules, on the GDS of the small build's actuator
unit (on ``af03475``). It reports the six global minimum-density rules alone (AFil.g and M1.j to
M5.j, 35 % each), because the flow inserts no active or metal fill. Every other rule of the deck
passed.

The worst setup path of each unit at the slow corner:

.. list-table::
   :header-rows: 1
   :widths: 22 30 34 6 8

   * - Unit
     - Start
     - End
     - Cells
     - Slack (ns)
   * - ``dor_core``
     - ``drsp_i[18]``
     - ``retire_o[73]``
     - 17
     - 0.253
   * - ``dor_lockstep``
     - ``m_out_i[742]``
     - ``gen_lockstep.pend_tag_q[0]``
     - 46
     - 1.955
   * - ``dor_recovery_unit``
     - ``flag_i[3]``
     - ``flush_o``
     - 11
     - 1.067
   * - ``dor_epoch_unit``
     - ``vret_i[191]``
     - ``commit_o[8]``
     - 18
     - 0.786
   * - ``dor_tcm`` (64 KiB, six macros)
     - ``scrub_period_i[0]``
     - ``apb_ready_o``
     - 21
     - 0.533
   * - ``dor_safety_unit``
     - ``reg_req_i[55]``
     - ``u_log.lost_q[30]``
     - 40
     - 2.137
   * - ``dor_sensor_unit``
     - ``gen_spi[2].u_spi.cfg_q[11]``
     - ``gen_spi[2].u_chan.health_q[30]``
     - 67
     - 3.896
   * - ``dor_actuator_unit``
     - ``safe_mode_i``
     - ``mtq_gate_o[6]``
     - 7
     - 2.073
   * - ``dor_core``, small
     - ``drsp_i[8]``
     - ``retire_o[73]``
     - 18
     - 0.561
   * - ``dor_lockstep`` (no comparator), small
     - ``m_out_i[738]``
     - ``gen_single.flag_pc_q[6]``
     - 25
     - 5.090
   * - ``dor_recovery_unit``, small
     - ``flag_i[10]``
     - ``flush_o``
     - 8
     - 1.110
   * - ``dor_epoch_unit``, small
     - ``dreq_i[65]``
     - ``dreq_ready_o``
     - 12
     - 0.548
   * - ``dor_tcm`` (32 KiB, three macros), small
     - ``scrub_period_i[0]``
     - ``fetch_ready_o``
     - 16
     - 0.756
   * - ``dor_safety_unit``, small
     - ``reg_req_i[55]``
     - ``u_log.lost_q[31]``
     - 44
     - 2.111
   * - ``dor_sensor_unit``, small
     - ``gen_spi[0].u_spi.cfg_q[11]``
     - ``gen_spi[0].u_chan.health_q[30]``
     - 58
     - 4.139
   * - ``dor_actuator_unit``, small
     - ``safe_mode_i``
     - ``wheel_tx_o[0]``
     - 4
     - 2.331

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
     - proved (``af03475``)
     - proved

Each proof took under four minutes, most of it in synthesis. Every proof without a commit in its
cell was run on the same RTL as the layout of its row above.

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
     - passed, large and small (``1437e21``)
   * - ``isa_alu``, ``isa_muldiv``, ``isa_branch``, ``isa_mem``, ``isa_rvc``, ``exc_traps``
     - The self-checking ISA programs must write the pass value to the mailbox.
     - all six passed, large and small (``1437e21``)

The simulator read the kit's SRAM models, not the project's behavioural model. Each test took under
a minute. 137 output bits of the large build (115 of the small) were unknown before the reset, and
none was unknown at any sample after its release.

What was not run
----------------

* Layout of the whole top, which is too large for one flow run. The units are laid out
  separately, so paths between units are timed only by the top-level synthesis estimate.
* KLayout DRC on any GDS but the small build's actuator unit, KLayout DRC's extra rules, and
  LVS. No metal or active fill is inserted, so the global density rules fail until it is.
* Gate-level simulation with timing (SDF), and of the routed netlists.
* The synthesized-netlist proof of the small build's actuator unit on ``01a3072``.
* A proof of either whole top against its RTL. The triplicated copies in the tops were counted
  against the units' counts and the VIC's width, not against an elaboration of the top.

Implementation
==============

Doric-DCLS is implemented on IHP SG13G2 with one 64 MHz clock (15.625 ns). Setup is timed at the
slow corner (1.08 V, 125 C) and hold at the fast corner (1.32 V, -40 C). Both TCMs are built from
the PDK's SRAM macros ``RM_IHPSG13_1P_8192x32_c4`` (data) and
``RM_IHPSG13_1P_4096x8_c3_bm_bist`` (check bits), which ``dor_sram_wrap`` selects when
``SYNTHESIS`` is defined. The README in ``tools/`` lists the tool behind each step and its
version.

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

Constraints
~~~~~~~~~~~

All runs read one constraint file, ``syn/dor_dcls_top.sdc``. It sets the 15.625 ns clock with
0.25 ns of uncertainty, gives every data input and output a maximum external delay of 40 % of
the period (6.25 ns) and a minimum of 0.5 ns, loads every output with 20 fF and drives every
input from ``sg13g2_buf_4``. The reset input is asynchronous and synchronized inside the block,
so paths from ``rst_ni`` are false.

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
  ideal clock, wire loads from fan-out alone and no repair. It is useful to find deep logic, but
  it is pessimistic. On the top it reports -4.19 ns on a sensor-unit health counter path that
  closes with 3.8 ns to spare in the unit's layout.

Layout (below) is the sign-off figure.

Results
~~~~~~~

Large build, ``make synth`` and ``make synth-units``. Area is in square micrometres and includes
the SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 14 17 17

   * - Module
     - Cells
     - Registers
     - Area
     - Estimated slack (ns)
     - Netlist slack (ns)
   * - ``dor_dcls_top``
     - 231,985
     - 32,123
     - 8,362,724
     - 0.10
     - -4.19
   * - ``dor_core``
     - 35,837
     - 3,024
     - 464,125
     - -3.37
     - -3.29
   * - ``dor_lockstep``
     - 4,615
     - 2,266
     - 137,430
     - 0.00
     - -0.29
   * - ``dor_recovery_unit``
     - 39,596
     - 3,600
     - 518,689
     - 0.05
     - 0.07
   * - ``dor_epoch_unit``
     - 31,705
     - 4,750
     - 484,790
     - 0.08
     - -0.33
   * - ``dor_tcm`` (64 KiB, six macros)
     - 2,092
     - 218
     - 2,493,486
     - 0.36
     - 0.13
   * - ``dor_safety_unit``
     - 34,029
     - 8,279
     - 654,854
     - 0.13
     - -1.57
   * - ``dor_sensor_unit``
     - 24,521
     - 4,785
     - 420,097
     - 0.10
     - -0.96
   * - ``dor_actuator_unit``
     - 9,644
     - 1,197
     - 137,903
     - 0.02
     - -1.27

Small build, ``make synth BUILD=small`` and ``make synth-units BUILD=small``:

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 14 17 17

   * - Module
     - Cells
     - Registers
     - Area
     - Estimated slack (ns)
     - Netlist slack (ns)
   * - ``dor_dcls_top``
     - 169,778
     - 23,988
     - 4,998,047
     - 0.14
     - -3.11
   * - ``dor_core``
     - 36,102
     - 3,024
     - 466,203
     - -3.04
     - -3.26
   * - ``dor_lockstep`` (no comparator)
     - 704
     - 256
     - 16,605
     - 5.00
     - 5.26
   * - ``dor_recovery_unit``
     - 39,596
     - 3,600
     - 518,689
     - 0.05
     - 0.07
   * - ``dor_epoch_unit``
     - 31,642
     - 4,750
     - 482,186
     - 0.00
     - -0.26
   * - ``dor_tcm`` (32 KiB, three macros)
     - 1,937
     - 215
     - 1,259,328
     - 0.07
     - -0.82
   * - ``dor_safety_unit``
     - 35,029
     - 8,279
     - 657,795
     - 0.08
     - -1.77
   * - ``dor_sensor_unit``
     - 12,348
     - 2,538
     - 214,929
     - 0.02
     - -0.31
   * - ``dor_actuator_unit``
     - 2,876
     - 398
     - 42,974
     - 0.11
     - -0.34

The top-level netlist of either build meets the clock by the layout estimate. Its latest paths
run from the checker core's load-response count through the operand bypass into its multiplier
(0.10 ns to spare), from the data router's ``head_q`` through the load response into
``u_core_main.mem_q`` (0.28 ns), and through the wheel slew limit of ``u_actuator_unit``
(0.29 ns).

The hold of a commit over a bad verified copy adds a path that crosses the top twice: from
``vcopy_q`` through the whole-copy parity tree to the recovery unit's ``vcopy_ok_o``, into the
epoch controller's commit, and back to the checkpoint's capture select and to the release of
the store buffer and the log. Unit runs cannot time it, because each gives its ports 40 % of the
period. ``make synth`` was run again for both builds with the hold in place (only the top, not
the units or the table above). The layout estimate meets the clock with 0.04 ns to spare in the
large build (the data router's ``head_q`` into ``u_core_main.mem_q``) and 0.03 ns in the
small one (``u_core_main.mem_q`` into the ITCM check macro's data input). The hold
path is not among the four latest paths that the estimate reports, so its estimated slack is at
least that much, but it was not reported on its own. The netlist timing (ideal clock, no repair)
puts a checkpoint path among its ten worst: from ``minstret`` in ``vcopy_q`` to ``ckpt_q``, at
-5.07 ns over 61 cells (large) and -4.50 ns over 60 cells (small). The layout of the units was
not rerun.

Core paths
~~~~~~~~~~

The first layout of ``dor_core`` missed setup at the slow corner by 1.94 ns. The failing paths
started at the load response port: load data bypassed into EX and through the address and
operand residue checks to ``dreq_o``, the residue of the load result formed in the retire
cycle, the next PC of a load access fault, and the PMP match of the fetch address gating the
fetch request. At the top level the first two also closed a loop through the data router.

The RTL was changed rather than the clock. A load, store or jalr no longer takes its base (or
store data) from a load in WB but waits one cycle and reads its own operand register, the load
residue is summed from the residues of the bytes taken from the raw word, the load access fault
traps from the registered response queue, and the PMP result marks a refused fetch when its word
returns instead of gating the request. ``dreq_o``, ``kill_o`` and the trap fields of ``retire_o``
no longer depend on ``drsp_i``. After the change (``make pnr-dor_core``) the worst paths at the
slow corner are:

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Cells
     - Slack (ns)
   * - ``drsp_i``
     - ``retire_o`` bit 73 (load residue)
     - 23
     - 0.544
   * - ``drsp_i``
     - ``mem_q[0]``
     - 54
     - 0.547
   * - ``drsp_i``
     - ``retire_o`` bit 74
     - 18
     - 0.658
   * - ``drsp_i``
     - ``u_mul`` partial products
     - 46 to 49
     - 0.72 to 0.84
   * - ``all_verified_i``
     - ``retire_o`` bit 135
     - 12
     - 0.854

The worst register-to-register path of the core after the change is ``u_mul.partial_low_q`` to
``wb_q`` (multiplier sum into writeback, 1.94 ns to spare).

Synthesis warns that ``dor_checkpoint`` reads ``copy.csr`` at an index that can pass the end of
the vector (the parity walker and the fault injector). Simulation gives x there while the netlist
gives any value. The reads are guarded by the entry range, so no reachable state is affected, but
an explicit bound on the index would remove the warning.

Layout
------

``make pnr`` takes each unit in ``PNR_UNITS`` (``syn/units.mk``) from a fresh netlist through
OpenROAD-flow-scripts on the ihp-sg13g2 platform, with the router in place of OpenROAD, to GDS.
``make pnr-dor_tcm`` runs one unit and ``BUILD=small`` the small build. The top is about 232,000
cells, above the specification's limit of 40,000 cells for one layout run, so the flow runs unit
by unit from one configuration (``syn/orfs/config.mk``) and one constraint file. Results go
to ``build/pnr/<build>/<unit>/``, with ``summary.txt`` holding the figures below. ``make pnr`` is
not part of CI.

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
  20 um macro halos, and the macro placer choosing the macro positions.

The per-corner slacks in the table come from a separate static timing run on the final netlist
and its extracted parasitics (``syn/orfs/corner_timing.tcl``). Large build unless stated.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 9 9 9 9 9 9

   * - Unit
     - Instances
     - Core area (um2)
     - Nets unrouted
     - Router DRC
     - Setup slow (ns)
     - Hold slow (ns)
     - Setup fast (ns)
     - Hold fast (ns)
   * - ``dor_core``
     - 44,013
     - not recorded
     - 0
     - 0
     - 0.544
     - 0.319
     - 1.941
     - 0.177
   * - ``dor_lockstep``
     - 10,166
     - 340,889
     - 0
     - 0
     - 2.47
     - 0.21
     - 6.50
     - 0.18
   * - ``dor_recovery_unit``
     - 49,724
     - 1,295,430
     - 0
     - 0
     - 1.06
     - 0.34
     - 2.16
     - 0.18
   * - ``dor_epoch_unit``
     - 40,337
     - 1,206,520
     - 0
     - 0
     - 0.85
     - 0.36
     - 2.06
     - 0.17
   * - ``dor_tcm`` (64 KiB)
     - 3,397
     - 3,648,000
     - 0
     - 0
     - 0.57
     - 0.13
     - 1.97
     - 0.17
   * - ``dor_tcm`` (32 KiB, small)
     - 2,870
     - 1,711,480
     - 0
     - 0
     - 0.80
     - 0.15
     - 2.06
     - 0.15
   * - ``dor_safety_unit``
     - 49,947
     - 1,634,360
     - 0
     - 0
     - 2.14
     - 0.27
     - 6.36
     - 0.17
   * - ``dor_sensor_unit``
     - 32,039
     - 1,045,420
     - 0
     - 0
     - 3.81
     - 0.31
     - 7.05
     - 0.16
   * - ``dor_actuator_unit``
     - 11,578
     - 341,448
     - 0
     - 0
     - 2.19
     - 0.23
     - 2.60
     - 0.16

Instances include the buffers, clock tree and tie cells that layout adds, but not fill cells.
Every unit routes with no DRC violation and no antenna violation, and every unit meets setup
and hold at both corners. The ``dor_core`` row is the layout after the core paths above were
fixed. Each unit took one to three minutes on eight cores. The layouts of the other units were not
re-run after the last RTL changes: the retry and rollback rewind timing, the kill-tag compare of
the lockstep, the reset gating of the actuator outputs, and the response stage shared by the
register blocks. The synthesized netlists of all eight units were proved equal to the final RTL.

Equivalence
-----------

``make equiv`` proves the synthesized netlist of each unit in ``EQUIV_UNITS`` equal to its RTL,
with synthesis writing its inner stages as hints for the proof. ``make equiv-dor_core`` runs
one unit, and ``make equiv-routed-dor_tcm`` proves the routed netlist that ``make pnr-dor_tcm``
left. Macros are compared at their pins. Registers are matched freely rather than one to one,
and the result holds from every power-up state of the netlist.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Synthesized netlist
     - Routed netlist
   * - ``dor_core``
     - proved
     - not re-run after the core timing change
   * - ``dor_lockstep``
     - proved
     - not run
   * - ``dor_recovery_unit``
     - proved
     - not run
   * - ``dor_epoch_unit``
     - proved
     - not run
   * - ``dor_tcm`` (64 KiB)
     - proved
     - proved
   * - ``dor_safety_unit``
     - proved
     - not run
   * - ``dor_sensor_unit``
     - proved
     - not run
   * - ``dor_actuator_unit``
     - proved
     - proved

Each proof took under a minute. The synthesized-netlist column was run last on the RTL of this
release (``make equiv EQUIV_UNITS="dor_core dor_lockstep dor_recovery_unit dor_epoch_unit dor_tcm
dor_safety_unit dor_sensor_unit dor_actuator_unit"``). The routed ``dor_tcm`` and
``dor_actuator_unit`` proofs were run on layouts of RTL that has not changed since.

What was not run
----------------

* Layout of the whole top, which is too large for one flow run. The units are laid out
  separately, so paths between units are timed only by the top-level synthesis estimate.
* KLayout DRC and LVS on the merged GDS. The router's own DRC count is the only physical check
  so far.
* Simulation of the synthesized netlist (one top-level test, and leaving reset from unknown
  state with every control output known).
* Equivalence of the routed netlists of the lockstep, recovery, epoch, safety and sensor units,
  and of any small-build netlist.

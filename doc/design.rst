Design
======

Doric-DCLS runs the attitude control law of a satellite on a main RV32IMC core that is shadowed
by a checker core two cycles behind it. Every arithmetic result carries its residue modulo 3, so
a transient in a functional unit is caught before the result is trusted, and the instruction is
simply run again. Nothing leaves the block until both cores agree on it. Stores and actuator
commands wait in an epoch store buffer, and values read from devices are logged so that a
rolled-back epoch reads them again without touching the device. A safety manager classifies every
error and climbs a fixed ladder: retry, rollback, core reset with reboot from the ITCM, and safe
mode.

The block runs on one 64 MHz clock. The reference flow targets IHP SG13G2.

Block diagram
-------------

::

                      +--------------------------------------------------------------+
      APB4 ---------->| dor_apb_sub --+--> ITCM port       +------------------+      |
                      |               +--> DTCM port       |  dor_safety_unit |      |
                      |               +--> dor_regbus <----+  err_collect     |      |
                      |                     |  |  |  |  |  |  escalation      |--> safe_mode
                      |   SYS  SAFETY  VIC TIMER SENSOR ACT|  fault_log, wdog |--> core_reset
                      |                                    +--------^---------+      |
                      |  +-----------+  +-----------+               | errors         |
                      |  | main core |  |checker core|<-- delayed --+                |
                      |  +-----+-----+  +-----+------+   inputs     |                |
                      |        |              |                     |                |
                      |        +----> dor_lockstep (compare, verify)                 |
                      |        |              |                                      |
                      |  dor_epoch_unit: store buffer, replay log, epochs, routing   |
                      |        |      |        |          |                          |
                      |      ITCM   DTCM   dor_regbus  dor_ahb_mgr ------------------> AHB-Lite
                      |                                                              |
                      |  dor_recovery_unit: checkpoint, retry, rollback              |
                      +--------------------------------------------------------------+

In the RTL, ``dor_dcls_top`` holds the two cores, the lockstep, epoch and recovery units, the
TCMs with their error merges and the AHB manager. The APB subordinate, the register bus, the
system registers, the VIC, the timer, the safety manager and the sensor and actuator units sit
one level lower, in ``dor_periph`` (instance ``u_periph``).

Normal operation
----------------

After power-on the TCMs initialize their arrays, the host loads the program image into the ITCM
and DTCM over the APB and sets SYS.RUN. The core complex then leaves reset and fetches from the
ITCM at address 0.

Both cores execute the same instruction stream. The checker receives every input of the main core
two cycles later, through ``dor_lockstep``, so its outputs are the main core's outputs two cycles
late. The lockstep compares the main core's delayed fetch requests, data requests and retire
bundles with the checker's, and every cycle a signature of each core's control state. An instruction is verified when the checker has retired it, every
request and its retire bundle matched, and neither core flagged a residue error. In the small
build there is no checker, and an instruction is verified when it retires unflagged.

Retired instructions are grouped into epochs of at most 128 instructions. An epoch also closes
when the store buffer or replay log fills, at a serializing instruction, and whenever an
instruction waits for a commit. When the last instruction of a closed epoch is verified and the
CSR states of both cores agree, the epoch commits. The checkpoint copies the verified register
file, CSRs and PC, the epoch's stores become releasable and drain in order to the TCMs, the
registers or the AHB, and its replay-log entries are freed.

Recovery
--------

A residue flag from either core starts a retry. Both cores are flushed, reloaded from the verified
copy of the register file and CSRs, and restarted at the flagged instruction. The store buffer and
replay log are rewound to the same instruction tag. A third flag on one instruction, a lockstep
mismatch, or an uncorrectable memory error asks for a rollback to the last epoch checkpoint.
Device reads of the rolled-back epochs then take their values from the replay log. Errors that a
rollback cannot repair reset the core complex, which reboots from the ITCM, and a reset-class
error shortly after a reboot enters safe mode, which forces the actuator outputs to a hardwired
safe pattern.

Units
-----

The units are described in their own chapters:

.. toctree::
   :maxdepth: 1

   units/core
   units/residue
   units/recovery
   units/epoch
   units/tcm
   units/bus
   units/system
   units/safety
   units/sensor
   units/actuator

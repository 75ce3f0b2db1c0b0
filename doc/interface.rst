Interface
=========

This document gives everything that is visible at the ports of ``dor_dcls_top`` and in its
registers: the ports, the memory map, the register blocks, the behaviour of the two resets, and
the outcome wherever two requesters meet on one address or resource. The register tables of each
block are kept with the block's own description and are included at the end.

Parameters
----------

One top serves both builds. The build is chosen by the ``Build`` parameter, whose default
is the large build unless the file list defines ``DOR_BUILD_SMALL`` (``rtl/dor_small.f`` does).

.. list-table::
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Cores
     - 2, staggered lockstep
     - 1, no comparator
   * - ITCM and DTCM
     - 64 KiB each
     - 32 KiB each
   * - SPI channels (``NumSpi``)
     - 4: gyros 0 to 2, magnetometer 3
     - 2: gyro 0, magnetometer 1
   * - UART receivers (``NumUart``)
     - 2
     - 1
   * - Wheels (``NumWheel``)
     - 4
     - 2
   * - Magnetorquers
     - 3
     - 0 (``mtq_gate_o`` is one torquer wide and held low)

Ports
-----

Every port is synchronous to ``clk_i`` except ``rst_ni``, ``uart_rx_i``, ``spi_miso_i`` and
``irq_i``, which are synchronized inside the block by two flops. ``rst_ni`` and ``irq_i`` pass
three such chains each, and the block takes the majority of the three.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 64 MHz clock.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low power-on reset, synchronized on deassertion.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 subordinate control.
   * - ``paddr_i``
     - in
     - 32
     - APB address in the core's memory map (TCMs and device registers).
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB write data, byte strobes and protection (``pprot_i`` is ignored).
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB read data, ready and error.
   * - ``haddr_o``, ``htrans_o``, ``hwrite_o``, ``hsize_o``
     - out
     - 32, 2, 1, 3
     - AHB-Lite manager address phase. Only IDLE and NONSEQ transfers are issued.
   * - ``hburst_o``, ``hprot_o``, ``hmastlock_o``
     - out
     - 3, 4, 1
     - Always SINGLE, data access, and unlocked.
   * - ``hwdata_o``
     - out
     - 32
     - AHB write data, in the byte lanes of the address.
   * - ``hrdata_i``, ``hready_i``, ``hresp_i``
     - in
     - 32, 1, 1
     - AHB read data, ready and error response.
   * - ``spi_sclk_o``, ``spi_cs_no``, ``spi_mosi_o``
     - out
     - ``NumSpi`` each
     - SPI manager clock, active-low chip select and data out, one per channel.
   * - ``spi_miso_i``
     - in
     - ``NumSpi``
     - SPI data in.
   * - ``uart_rx_i``
     - in
     - ``NumUart``
     - Star-tracker UART receive lines, idle high.
   * - ``wheel_tx_o``
     - out
     - ``NumWheel``
     - Wheel command UART transmit lines, idle high. A frame that fails a check inside the block
       is cut short and followed by at least 32 idle bit times, and is reported as
       ``ERR_ACT_CHECK`` with the wheel number, so that software can release the command again.
       A wheel must drop a partial frame after 16 idle bit times.
   * - ``wheel_inhibit_o``
     - out
     - ``NumWheel``
     - Wheel inhibit, asserted high in safe mode.
   * - ``mtq_gate_o``
     - out
     - ``NumMtqW`` x 4
     - Per torquer: bit 0 high-side gate of leg A, bit 1 low-side gate of leg A, bit 2 high-side
       gate of leg B, bit 3 low-side gate of leg B.
   * - ``irq_i``
     - in
     - 16
     - External interrupts, VIC sources 16 to 31. A rise is seen for sure when the line stays
       high for longer than one clock period.
   * - ``safe_mode_o``
     - out
     - 1
     - The block is in safe mode.
   * - ``core_reset_o``
     - out
     - 1
     - The core complex is held in reset (core reset, safe mode, TCM clear after power-on, or
       ``SYS.RUN`` clear).
   * - ``fault_o``
     - out
     - 1
     - Sticky fault summary of the safety manager.

Memory map
----------

The cores and the APB see the same map. The AHB regions are reached by the cores only.

.. list-table::
   :header-rows: 1

   * - Region
     - Addresses
     - Core access
     - Notes
   * - ITCM
     - 0x0000_0000 up to the ITCM size
     - fetch, load, store
     - Reset vector at 0x0000_0000.
   * - DTCM
     - 0x1000_0000 up to the DTCM size
     - load, store
     -
   * - Device registers
     - 0x2000_0000 to 0x2000_FFFF
     - load, store
     - Side-effecting: reads are logged and compare-gated.
   * - AHB memory
     - 0x4000_0000 to 0x7FFF_FFFF
     - load, store
     - Not logged.
   * - AHB devices
     - 0x8000_0000 to 0xFFFF_FFFF
     - load, store
     - Side-effecting: reads are logged and compare-gated.

Any other address gives an access fault to the core and an error response to the APB.
Instructions are fetched from the ITCM only.

The device region holds one 4 KiB block per unit.

.. list-table::
   :header-rows: 1

   * - Block
     - Base
     - Description
   * - SYS
     - 0x2000_0000
     - Identification, checkpoint enable, store-buffer watermark, scrub periods, AHB timeout,
       statistics, copy mismatch reports of the triplicated registers.
   * - SAFETY
     - 0x2000_1000
     - Error classes, escalation, fault log, watchdog, deadline monitor, injection, lock.
   * - VIC
     - 0x2000_2000
     - Interrupt enables, priorities, types and pending bits.
   * - TIMER
     - 0x2000_3000
     - Cycle counter, time, control period and tick.
   * - SENSOR
     - 0x2000_4000
     - SPI and UART channels, checks, voter and health counters.
   * - ACTUATOR
     - 0x2000_5000
     - Wheel commands, magnetorquer duties, limits and release.

An access to an unpopulated block or offset answers with an error, which is a load access fault
for a core load and PSLVERR for the APB. The core reaches a register at its listed offset only,
so a byte or halfword access at another byte offset (an ``sb`` to the register's offset + 1, for
example) is an unlisted offset too. A core store reaches the block only once it is released, and
a released store that is refused there is dropped with no event. Software must not issue such
stores. Every register answers one cycle after the register fabric presents the
request. The register tables, with offsets, fields, access, reset values and side effects, are
part of this interface and stand in the chapter of each block:

.. list-table::
   :header-rows: 1

   * - Block
     - Register tables
     - C header
   * - SYS
     - :doc:`units/system`, section System registers
     - ``sw/include/dor_sys.h``
   * - SAFETY
     - :doc:`units/safety`, section Registers
     - ``sw/include/dor_safety.h``
   * - VIC
     - :doc:`units/system`, section Interrupt controller
     - ``sw/include/dor_vic.h``
   * - TIMER
     - :doc:`units/system`, section Control-cycle timer
     - ``sw/include/dor_timer.h``
   * - SENSOR
     - :doc:`units/sensor`, section Registers
     - ``sw/include/dor_sensor.h``
   * - ACTUATOR
     - :doc:`units/actuator`, section Registers
     - ``sw/include/dor_actuator.h``

``sw/include/dor_regs.h`` holds the block bases and includes the six block headers.

Start-up
--------

After ``rst_ni`` is released, both TCMs clear their arrays to the all-zero codeword, which takes
8,192 cycles. Until then every TCM access from the APB waits (``pready_o`` low). Register
accesses are served at once. The core complex stays in reset until the TCMs are clear and the
host has written 1 to SYS.RUN (offset 0x024), so the host loads the program image over the APB
first and then sets RUN. Only an APB write changes RUN.

Interrupts
----------

The VIC has 32 sources. Sources 0 to 15 are internal and 16 to 31 are ``irq_i[15:0]``.

.. list-table::
   :header-rows: 1

   * - Source
     - Event
   * - 0
     - Control tick of the cycle timer
   * - 1
     - Sensor sample set ready
   * - 2
     - Star-tracker frame received
   * - 3
     - Actuator frame done
   * - 4
     - Safety event
   * - 5
     - AHB store error
   * - 6 to 15
     - Reserved, never pending

An interrupt from source k enters the core with mcause 0x8000_0000 + 16 + k. In vectored mode
the core jumps to mtvec.base + 4 (16 + k). Both mstatus.MIE (in M mode) and mie.MEIE must be set.
The pending bit of an edge source is cleared only when the interrupt entry is verified, so an
entry that is undone by a retry is taken again. The entry becomes final at the next epoch commit
(with checkpointing off, at its verification). A rollback before that commit makes the source
pending again, so the undone entry is taken again after the replay. A rise of the source while
its entry is not final is held apart and pends the source once that entry, or the entry taken
again after a rollback, is final. A rollback therefore neither adds nor loses an interrupt.

A handler may read a device, ``mcycle`` or ``time`` as its first instruction. Such a read waits
in the epoch unit until the epoch that ends at the entry has committed, which takes a few cycles,
so a rollback never undoes the entry after the read has reached the device or the replay log.

A core reset keeps an unreleased entry pending if the rollback's rewind came before the restore
failed, and loses it otherwise.

Resets
------

``rst_ni`` is the power-on reset. It resets every flop of the block, including the safety manager,
the fault log and the peripherals. After every power-on reset the TCMs clear their arrays to the
all-zero codeword, so the program image must be loaded again (see Start-up).

The core-complex reset is internal. The safety manager asserts it for a core reset and holds it
through safe mode. It resets both cores, the lockstep comparator, the checkpoint, the epoch
controller, the store buffer, the replay log and the retry and rollback controllers. It does not
reset the safety manager, fault log, VIC, timer, system registers, TCMs, APB subordinate, AHB
manager or peripherals. When it ends, the main core fetches from the reset vector.

No port accepts a transfer while the logic behind it is in reset:

* ``pready_o`` stays low while ``rst_ni`` is asserted and in the first cycle after its
  synchronized release. An APB transfer that starts then waits.
* The AHB manager drives IDLE transfers while ``rst_ni`` is asserted, so the AHB subordinates
  must be reset with the block. It takes no request from the cycle the core-complex reset is
  requested until the reset has ended. It completes the transfers already on the bus, holding a
  waiting address phase until ``HREADY`` as AHB-Lite requires, and issues a store it had taken
  but not yet issued. Read data of these transfers is discarded, and a read not yet issued is
  dropped. It takes requests again once these transfers have completed, and never in the first
  cycle after the core reset.
* The SPI and UART lines are idle while in power-on reset. Wheel lines stay idle high.

Where requests meet
-------------------

The outcome where two requesters meet on one word or resource is given below. The unit chapters
give the cycle-level detail.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - Core load and a buffered store to the same bytes
     - The load returns the youngest buffered bytes merged over the memory word, whether or not
       the store is verified.
   * - Core device load and an older buffered device store
     - The load waits until the store has drained (and closes the open epoch so that it can).
   * - Store-buffer drain and APB write to the same TCM word
     - Both complete. The drain has priority in the cycle they meet, so the APB write lands last.
   * - Store-buffer drain and APB write to the same register
     - The drain has priority in the register fabric, so the APB write lands last.
   * - Scrubber or demand-read correction and a drain to the same word
     - The drain's data is kept. The correction rewrite is dropped when a write to the word was
       granted between its read and its write.
   * - Core load and core fetch on the ITCM
     - The load is served first. The fetch waits.
   * - Any read of a TCM word with a write in flight
     - Every access sees all writes granted before it, in grant order. A read granted while a
       read-modify-write or correction rewrite of the word is under way gets the new data.
   * - Host and core both starting a TCM or register access in one cycle
     - The core side is served first. The APB waits, but never more than the hold-off bound of
       its target (21 cycles at a TCM, 16 at the register fabric).

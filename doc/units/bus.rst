Buses and register fabric
=========================

Three modules connect the block to the outside and to its register blocks. The AHB-Lite manager
(``dor_ahb_mgr``) carries core loads and released stores to external memory and telemetry. The
APB4 subordinate (``dor_apb_sub``) gives the host the same memory map as the core, for image
loading into the TCMs and for the device registers. The register fabric (``dor_regbus``) routes
the data side and the APB onto the six register blocks.

AHB-Lite manager
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``core_rst_ni``
     - 1 bit
     - the core complex is in reset (low), see Reset
   * - ``core_reset_req_i``
     - 1 bit
     - the core complex will be in reset from the next cycle on
   * - ``req_i``, ``ready_o``
     - ``ahb_req_t``
     - transfer request, taken when ``valid`` and ``ready_o`` are high
   * - ``rsp_o``
     - ``ahb_rsp_t``
     - one response per transfer, in order, loads and stores alike
   * - ``timeout_i``
     - 16 bits
     - data-phase limit in cycles, 0 for none
   * - ``haddr_o`` to ``hresp_i``
     - AHB-Lite
     - 32-bit manager pins
   * - ``err_store_o``
     - ``err_event_t``
     - error response to a store (``ERR_AHB_STORE``), detail is the address
   * - ``err_timeout_o``
     - ``err_event_t``
     - data-phase timeout (``ERR_AHB_TIMEOUT``), detail is the address
   * - ``tmr_mismatch_o``
     - 1 bit
     - copies of a triplicated register differ (*System blocks*, "Copy mismatch reports")

Every transfer is a single (``HBURST`` SINGLE, ``HTRANS`` NONSEQ) with ``HMASTLOCK`` low and
``HPROT`` 0011 (data, privileged, not bufferable, not cacheable). ``HSIZE`` follows the request
size, and the write data is already in its byte lanes. The address phase is driven from a
register in the cycle after the request is taken, and the data phase follows it. The response is
registered, so it is valid in the cycle after the data phase ends. A load taken in cycle 10 with
no wait states has its address phase in cycle 11, its data phase in cycle 12 and its response in
cycle 13.

Transfers are pipelined: the address phase of the next transfer runs during the data phase of
the current one. A one-entry skid buffer takes a request while the address phase is stalled, so
``ready_o`` is a register and does not depend on ``HREADY``. With no wait states the manager
moves one transfer per cycle (200 back-to-back transfers took 207 cycles in ``ahb_pipeline``).

An ERROR response takes two cycles, as AHB-Lite requires. The manager does not cancel the
transfer behind it, which AHB-Lite allows, and answers the failed transfer with ``err`` set. A
failed store also raises ``ERR_AHB_STORE``.

Timeout
~~~~~~~

A data phase that starts in cycle ``d`` and still has ``HREADY`` low in cycle
``d + timeout_i - 1`` has timed out. In cycle ``d + timeout_i`` the requester gets ``err`` for
that transfer and ``ERR_AHB_TIMEOUT`` is raised with its address. Every other transfer already
taken (at most two: one in the address phase, one in the skid buffer or taken in the timeout
cycle) is answered with ``err`` in the cycles that follow, so no requester waits on the bus. The
manager then keeps ``ready_o`` low until the bus is free. On the bus itself nothing is cut
short: the hung data phase and the waiting address phase stay as AHB-Lite requires and finish,
unanswered, when ``HREADY`` rises. A read that was only in the skid buffer is never issued. A
store there is issued after them, also unanswered, because it has already left the store buffer
and would otherwise be lost without a trace. Note that a store answered with a timeout can
therefore still be written when the subordinate recovers.

Reset
~~~~~

The manager is on the power-on reset. ``ready_o`` is low in reset and in the first cycle after
it, and ``HTRANS`` is IDLE throughout reset, so nothing is issued. A power-on reset withdraws a
waiting address phase, so the AHB subordinates must be reset with the block.

The core-complex reset (``core_rst_ni``) does not reset the manager. The subordinate is not
reset with the core complex, and AHB-Lite does not let a manager withdraw an address phase, so
the manager flushes itself instead. Every transfer it took before the reset belongs to a
requester that is now in reset, so none of them is answered, and each is handled by where it is
when the reset starts:

.. list-table::
   :header-rows: 1

   * - Where the transfer is
     - What happens
   * - data phase
     - completes on the bus, read data is dropped
   * - address phase
     - held until ``HREADY``, then its data phase runs with its own write data
   * - skid buffer, store
     - issued behind the address phase like any store
   * - skid buffer, read
     - dropped, never issued
   * - response register, errors still owed after a timeout
     - cleared

A store in the skid buffer is issued because it has already left the store buffer, so dropping
it would lose a released store without ``ERR_STORE_DROP``. A read there has not reached the bus
yet, and we drop it so that no device sees a read (a FIFO pop, for example) whose data nobody
takes. A store that ends with ERROR during the flush still raises ``ERR_AHB_STORE``, and a data
phase that times out still raises ``ERR_AHB_TIMEOUT``, because the safety manager is not reset
with the core complex. The rebooted program can therefore find VIC source 5 pending for a store
of the run before the reset.

The flush starts one cycle before the reset, in the cycle the reset is requested
(``core_reset_req_i``). ``ready_o`` is low from that cycle on, through the reset and the first
cycle after it, and then until the data phase, the address phase and the skid buffer are empty.
``rsp_o`` is quiet from the first cycle of the reset until the flush ends. The early start keeps
the requester's last offer before the reset edge in the store buffer, where the drain's count
(below) still sees it, and keeps a read offered then off the bus.

For example, take a store that hangs 20 cycles in its data phase, with a device read waiting in
the address phase and a store in the skid buffer, and a core reset of 9 cycles that starts 3
cycles into the wait. The read is held and follows the first store, the second store follows
the read, and a request held from the release is taken only after the second store's data phase
has ended (``ahb_core_reset``).

The ladder's drain (*Safety manager*, "Escalation ladder") waits only for stores still in the
store buffer. The stores the manager took before the reset, up to three, are written after the
reset starts, so they are neither lost nor counted in ``ERR_STORE_DROP``. When ``DRAIN_BOUND``
runs out, the stores left in the buffer are dropped and counted as before. A subordinate that
holds ``HREADY`` low (DR-03) keeps the hung data phase and the address phase behind it on the
bus through the reset. The timeout answers them once, before or during the reset, and after the
reboot the first AHB access waits until the bus is free, as it would with a new address phase
in place of the old one.

Upset protection
~~~~~~~~~~~~~~~~

A released store or the address of a device read waits in the skid buffer and the address
phase, and the read itself waits in the response register. None of them is compared, so every
register of the manager except the detail words is triplicated in two ``dor_tmr_reg``. An upset
there is outvoted in the same cycle and changes nothing on the pins or at ``rsp_o``. The address
phase drives ``HADDR``, ``HWRITE`` and ``HSIZE`` through the voter, and the write data register
drives ``HWDATA`` the same way, so each pin still comes from registers through one majority
gate. Both registers report into the manager's ``tmr_mismatch_o``, which counts under
``TMR_SYSTEM``.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Protection
   * - ``u_state``: skid buffer and its dropped flag, address phase, data-phase flags, wait
       count, owed count, block and flush flags, response and event valid bits
     - 198
     - triplicated
   * - ``u_hwdata``: write data of the data phase, loaded when ``HREADY`` is high and held
       while it is low
     - 32
     - triplicated
   * - ``data_addr_q``, ``event_addr_q``
     - 32 each
     - single, detail words of ``ERR_AHB_STORE`` and ``ERR_AHB_TIMEOUT`` only

The write data register was single before. An upset in a write's data phase then changed the
word on the bus with no error, which use case 2 does not allow. ``u_hwdata`` is also cleared by
the reset. The single register took the same zero from the cleared address phase at the first
clock edge of the reset with ``HREADY`` high.

APB4 subordinate
----------------

The subordinate decodes ``PADDR`` with the core's memory map (``addr_region`` of ``dor_pkg``)
and passes the transfer on. It captures the transfer in the first cycle with ``PSEL`` high (the
setup phase), issues it in the next cycle and raises ``PREADY`` for one cycle once the target has
answered. One transfer is handled at a time, as APB requires.

.. list-table::
   :header-rows: 1

   * - Address
     - Target
     - Wait states, without contention
   * - ITCM, DTCM
     - ``itcm_req_o`` or ``dtcm_req_o``, byte offset into the TCM
     - 3 for a read, 1 for a write
   * - Device registers (``0x2000_0000``, 64 KiB)
     - register fabric, ``src`` = ``REG_SRC_APB``
     - 2
   * - AHB memory, AHB devices, unmapped
     - none
     - 0, with PSLVERR

PSLVERR is raised for an unmapped address, for an AHB address (the host has no AHB path), for a
register response with ``err`` set (a missing block or a block that refuses the access) and for a
TCM read whose word is uncorrectable. ``PRDATA`` is zero for writes and for refused accesses. A
sub-word write passes ``PSTRB`` on, and the TCM turns it into a read-modify-write. A write with
``PSTRB`` zero to a mapped address changes nothing and ends without error. ``PPROT`` is not
checked.

The subordinate's transfer state (state, target and the PSLVERR flag, 5 bits) and its capture of
the transfer (``PWRITE``, ``PADDR``, ``PWDATA`` and ``PSTRB``, 69 bits) are triplicated in two
``dor_tmr_reg``. Without the vote, an upset between the capture and the grant wrote a wrong word
or to a wrong address, and an upset of the state ended a transfer early or sent it to another
target. A TCM can hold the request for up to 21 cycles (*Tightly coupled memories*), so that window
is long. The request goes to the targets from the voter, so it stays registered and its timing
does not change.

The read data register, the last stage before ``PRDATA`` (32 bits), is a third ``dor_tmr_reg``
and drives ``PRDATA`` through its voter. It loads the target's word in the cycle the response
arrives, holds it in the cycle of ``PREADY`` and is cleared while the subordinate is idle, as the
single register was, so ``PRDATA`` keeps its timing. A single register flipped in the cycle of
``PREADY`` handed the host a wrong word. The reset clears it as well. All three registers
report into the subordinate's ``tmr_mismatch_o``, which counts under ``TMR_SYSTEM``.

Triplicating the write and read data adds 64 flops to each unit. ``make synth-dor_ahb_mgr``
(large build, 8b04582) gives 3,109 cells and 755 flops against 2,800 and 691 with the single register
(4ee498f), and ``make synth-dor_apb_sub`` gives 1,428 cells and 318 flops against 1,190 and
254. Every copy is kept in both netlists, and the estimated slack of both units stays above
1.6 ns at the 15.62 ns clock.

Comparing the captured request with the live bus in the cycle it is issued, and capturing
again on a difference, was considered and not built (design review row R9-1). To stop a wrong
write, the request would have had to be withdrawn while a TCM or the fabric still held it
waiting, which both forbid, and a withdrawn request loses the hold-off count it has built up. The compare would also have put the APB pins
on the TCM's ready path into the cores' fetch, and a copy that had failed for good would have
made the subordinate capture again forever, so that ``PREADY`` never rose.

``PREADY`` comes from the voted state register and is low in reset and in the first cycle after
it. It is also gated by the reset itself, because a state register that powers up in the DONE state and sees no
falling reset edge (the power-on reset can come up already low) would otherwise signal a transfer
end before the first clock. A transfer that the host started while reset was held is served once
reset ends. The subordinate is on the power-on reset.

Register fabric
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``data_req_i``, ``data_ready_o``, ``data_rsp_o``
     - ``reg_req_t``, ``reg_rsp_t``
     - epoch unit: core device loads and released-store drains
   * - ``apb_req_i``, ``apb_ready_o``, ``apb_rsp_o``
     - ``reg_req_t``, ``reg_rsp_t``
     - APB subordinate
   * - ``block_req_o[NumBlocks]``, ``block_rsp_i[NumBlocks]``
     - ``reg_req_t``, ``reg_rsp_t``
     - one pair per ``dev_block_e`` block

The fabric passes one request per cycle to the block named by address bits 15:12. Only that
block sees ``valid``. Each block answers exactly one cycle after its request, and the fabric hands
the answer to the requester in that cycle, so a requester always gets its response one cycle
after the grant. An address in a block that is not populated (``Populated`` parameter) or beyond
the last block is answered by the fabric with ``err`` set and zero data, one cycle later.

The data side has priority and is ready in every cycle unless the APB has waited
``ApbMaxWait`` (16) cycles, in which case the APB goes first for one cycle. Neither side is ready
in reset or in the first cycle after it, and both ready outputs are gated by the reset itself for
the reason given for ``PREADY``. The fabric is on the power-on reset.

When the data side and the APB meet on one register in the same cycle, the data side goes first
and the APB access is granted in a later cycle. An APB write therefore lands after a data-side
write, and an APB read returns the value after the data-side access. The only exception is the
hold-off limit above, where the APB goes first.

The fabric holds no request. The route of each response (pending flag, APB or data side, missing
block and block number, 7 bits) is triplicated, because an upset there would hand a device read
to the wrong requester or drop it. The ready flag after reset and the APB wait count (1 and 5
bits) are triplicated as well. An upset of the wait count could make the APB urgent, so that an
APB write that met a data-side write on one register landed first and was then overwritten, and
an upset of the ready flag held both sides back for a cycle.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``ahb_random``
     - 3,000 bursts of up to five back-to-back transfers against a subordinate with 0 to 3
       random wait states and 10% ERROR responses; bus order, addresses, write data, read data
       and ``err`` against the subordinate's record, and store error events
   * - ``ahb_pipeline``
     - 200 back-to-back transfers with no wait states in at most 210 cycles
   * - ``ahb_timeout``
     - a store that hangs for 60 cycles with two transfers behind it and a timeout of 12: the
       hung transfer answered exactly 12 cycles into its data phase, the others at once, one
       timeout event with the right address, ``ready_o`` low until the bus is free, the store
       from the skid buffer written after the hung transfer, legal bus signals throughout,
       normal traffic after
   * - ``ahb_reset``
     - power-on reset in mid-traffic, IDLE in reset, a request held from reset taken after the
       first cycle, traffic after
   * - ``ahb_core_reset``
     - core reset while a store hangs in its data phase with a transfer waiting in the address
       phase and one in the skid buffer, for resets of 1, 9 and 100 cycles, with a read in the
       skid buffer, with a store error inside the reset, after a timeout and with a timeout
       inside the reset, and a read offered in the cycle the reset is requested. Address phase
       held while ``HREADY`` is low, the subordinate's record (stores with their own data, the
       waiting read, no skid read), no response in reset or for any transfer taken before it,
       no request taken before the bus is free and the first cycle after the release has
       passed, traffic after
   * - ``ahb_upset``
     - as ``ahb_random``, with a bit of one copy of the triplicated state flipped at a falling
       edge every seven cycles while a transfer is in flight, and a bit of one copy of the write
       data register at every falling edge of a write's data phase; the same checks must pass,
       and ``HWDATA`` must not move at a flip (the single register failed both)
   * - ``apb_random``
     - 1,500 APB transfers over the whole map with random strobes, with data-side traffic on
       the fabric; PSLVERR and read data against the map, the register models and the TCM
       models; data-side response timing
   * - ``apb_order``
     - a data-side write and an APB write to one register in the same cycle, 20 times: the
       data side reaches the block first and the APB value is left
   * - ``apb_reset``
     - a transfer started in reset, a setup phase in the first cycle after reset, a reset in
       mid-transfer with data-side traffic, no PREADY in reset
   * - ``apb_upset``
     - as ``apb_random``, with a bit of one copy flipped at a falling edge in every cycle: the
       fabric's response route while a response is pending, otherwise, while ``PSEL`` is high,
       the subordinate's state or capture, the fabric's ready flag or its APB wait count, each
       group and copy in turn, and a bit of one copy of the read data register at the falling
       edge of every cycle with ``PREADY`` high in a read; the same checks must pass, and
       ``PRDATA`` must not move at a flip (the single register failed both)
   * - ``apb_order_upset``
     - as ``apb_order``, with one copy of the APB wait count set to the hold-off limit in the
       cycle the two writes meet: the data side still goes first (with a single wait count the
       APB went first in all 20 rounds)

Core
====

The core (``dor_core``) is an RV32IMC processor with M and U modes, an 8-region
PMP and a five-stage in-order pipeline: IF, ID, EX, MEM and WB. It is built
twice in the large build and once in the small one, and it knows nothing about
lockstep. Two instances that see the same inputs behave identically, because
every flop is reset and nothing depends on an initial value.

Every register value is 34 bits wide, the 32-bit value and its residue modulo 3.
Each result leaves its unit with a residue, and every check that fails on an
instruction sets ``res_err`` in that instruction's retire bundle. The flag never
stops the instruction. It retires, writes its (possibly wrong) result, and the
retry controller outside flushes the core and reloads the register file.

The core is split into these modules.

==================  ==========================================================
Module              Contents
==================  ==========================================================
``dor_core``        the modules below, issue control and hazards, tag
                    counter, fetch redirection, control-state signature
``dor_core_ex``     EX stage register, bypass, execute units, data request,
                    branch resolution, the entry handed to MEM
``dor_core_wb``     MEM and WB stage registers, load response queue, traps,
                    retire bundle and kill
``dor_fetch``       word fetch, eight-parcel realignment buffer
``dor_rvc_expand``  compressed to 32-bit expansion
``dor_decode``      decode into the control word of ``dor_core_pipe_pkg``
``dor_regfile``     31 x 34-bit registers, two reads, one write, restore, upset
``dor_csr``         CSRs, trap entry, mret, trap vector
``dor_pmp``         one PMP check (one instance for fetch, one for data)
``dor_lsu``         address adder, access checks, store lanes, load formatting
``dor_alu``         ALU with its residue checks (likewise ``dor_shifter``,
                    ``dor_mul``, ``dor_div`` and the ``dor_res_*`` helpers)
==================  ==========================================================

The stage modules keep the register names of the pipeline, so a testbench reaches
them one level down, for example ``u_ex.ex_q``, ``u_ex.u_div.work_q`` or
``u_wb.rsp_fifo_q`` inside a core. The LSU sits in EX for its address path and
also formats the load data of WB. The CSRs stay at the top, since EX reads them
and WB writes them.

Ports
-----

========================  =========  ===================================================
Port                      Direction  Meaning
========================  =========  ===================================================
``clk_i``                 in         64 MHz clock
``rst_ni``                in         core-complex reset, asynchronous, active low
``fetch_req_o``           out        word fetch request, ITCM addresses only
``fetch_ready_i``         in         fetch request accepted when valid and ready
``fetch_rsp_i``           in         response exactly two cycles after acceptance
``dreq_o``                out        load or store from EX with the instruction's tag
``dreq_ready_i``          in         data request accepted when valid and ready
``drsp_i``                in         load response, in order, two or more cycles later
``kill_o``                out        the core flushed itself for a trap or interrupt;
                                     outside a kill the tag is the next issue tag plus one
``retire_o``              out        one bundle per retired instruction or entry
``csr_o``                 out        current CSR state
``sync_wait_o``           out        a fence or fence.i waits in decode for ``drained_i``
``stall_i``               in         no instruction enters EX and no interrupt is taken
``flush_i``               in         one-cycle pulse, kill everything and halt
``restore_i``             in         register file, CSRs, PC and next tag
``restart_i``             in         one-cycle pulse, fetch from the restored PC
``irq_i``                 in         gated interrupt from the VIC with its source number
``all_verified_i``        in         every retired instruction has been verified
``drained_i``             in         the store buffer is empty
``inj_i``                 in         fault injection request
``state_sig_o``           out        signature of the control state, for the lockstep
``tmr_mismatch_o``        out        copies of the halt flag differ (*System blocks*,
                                     "Copy mismatch reports")
========================  =========  ===================================================

The core has one parameter, ``Build``, which sets the ITCM and DTCM sizes used
by the region checks.

Pipeline
--------

IF keeps a word address and requests aligned words from the ITCM along the
sequential path (branches are predicted not taken). A request is tracked in a
two-entry shift register, because its response arrives exactly two cycles after
acceptance. The returned parcels go into an eight-entry buffer. Decode takes
one parcel for a compressed instruction and two for a 32-bit one, so a 32-bit
instruction that starts in the second half of a word costs nothing extra when
both words are already in the buffer. A fetch outside the ITCM is not sent. A
fetch that the PMP refuses is sent all the same, because the PMP compare is too
slow to gate the request, and its word is dropped when it returns. In both cases
the buffer receives faulting parcels and the instruction traps when it reaches
decode.

ID expands, decodes, reads the register file and, when nothing holds it, issues
the instruction into EX. An instruction gets its tag when it enters EX. Tags are
consecutive and wrap at ``TagW`` bits.

EX bypasses its operands from MEM and WB and runs the ALU, the shifter, the
next-PC adder and the address adder in parallel. Branches and jumps resolve
here and redirect fetch. Loads and stores are issued on ``dreq_o`` from EX, so
that the TCM output is registered by the start of WB. The divider holds EX until
it is done. The multiplier takes its operands in EX and delivers in MEM.

WB formats load data (alignment, sign extension, fresh residue), writes the
register file and drives ``retire_o``. It also takes traps, writes CSRs and
redirects fetch after every serializing instruction. The residue of a loaded
value is the sum of the residues of the bytes it takes from the word, since sign
fill adds 2^32 - 2^8 or 2^32 - 2^16, and both are 0 modulo 3. It is formed from
the raw response in parallel with the alignment, to keep it short.

Hazards
-------

Results are bypassed to EX from MEM and from WB, and a write in WB reaches a
register read in ID in the same cycle. While EX holds, it keeps capturing its
bypassed operands, so a producer may leave the pipeline under a waiting
consumer. Two kinds of producer need a stall of the consumer.

=================================  ==============================================
Producer in EX                     Cost to the next dependent instruction
=================================  ==============================================
ALU, shift, jump link, CSR read    none
load, counter CSR read             one cycle, two for an address operand
                                   (more while the load is waiting)
multiply                           one cycle
divide                             EX held for about 20 cycles
=================================  ==============================================

The address operands are the base register of a load, a store or jalr and the
data register of a store. They are never bypassed from a load in WB, because the
load response arrives too late in the cycle for a data request or a jump target
to depend on it. Such a consumer waits one more cycle in EX and then takes the
loaded value from its own operand register. For example, ``lw a0, 0(a1)``
followed by ``add a2, a0, a3`` stalls the add for one cycle, while
``lw a0, 0(a1)`` followed by ``lw a2, 4(a0)`` or ``sw a0, 0(a4)`` stalls the
second instruction for two.

A taken branch or jump leaves four empty cycles in EX: one to send the new
fetch address, two of fetch latency and one to write the buffer.

Serializing instructions and traps
----------------------------------

CSR accesses, ecall, ebreak, mret, wfi, fence, fence.i and every trap in decode
(illegal instruction, fetch access fault) are serializing. Such an instruction
waits in decode until EX, MEM and WB are empty, no retire happened in the
previous cycle and ``all_verified_i`` is 1. It then runs alone. After it has
retired, the next instruction waits for the same condition, so it only enters EX
once the serializing instruction has been verified. fence and fence.i also wait
for ``drained_i`` and raise ``sync_wait_o`` while they wait for it. Every
serializing instruction refetches from its next PC when it retires, so fence.i,
a PMP change or a change of privilege apply to the very next fetch.

Faults found in EX (misaligned or unmapped data address, PMP refusal, an illegal
CSR access) and a load access fault from ``drsp_i.err`` travel to WB with the
instruction. While such an instruction is in MEM or WB nothing new is issued and
no data request leaves EX. In WB it waits until no retire happened in the
previous cycle and ``all_verified_i`` is 1, and then the trap is taken in one
cycle. A flagged instruction does not wait: it will be retried, and waiting would let
the other core's unflagged retire of the same instruction reach the comparator ahead
of the flag. This happens when an upset base register moves an address out of every
region. The trap then takes effect as below, and the retry undoes it:

* ``retire_o`` carries the trap entry with the faulting instruction's tag,
  ``cls`` CLS_TRAP, ``npc`` the handler, ``cause`` and ``tval``;
* mepc, mcause, mtval and mstatus are written;
* ``kill_o`` is raised with the next tag, everything younger is dropped and the
  tag counter continues from that tag.

An interrupt is taken between instructions. When ``irq_i.valid`` is set and the
interrupt is enabled (mie.MEIE, and mstatus.MIE or U mode), issue stops. Once the
pipeline is empty under the same condition as a serializing instruction, the
entry retires with the next tag, ``cls`` CLS_IRQ, ``pc`` and mepc the address of
the next instruction, ``irq_id`` the source and mcause 0x8000_0000 | (16 + id).
In vectored mode the handler is mtvec.base + 4 * (16 + id). ``kill_o`` is raised
for an interrupt entry too, although nothing younger is in flight.

The table lists the causes and the mtval each sets.

=======================  =====  ==================================================
Trap                     Cause  mtval
=======================  =====  ==================================================
fetch access fault       1      address of the faulting parcel
illegal instruction      2      the instruction (the 16-bit parcel if compressed)
breakpoint               3      pc
load misaligned          4      address
load access fault        5      address
store misaligned         6      address
store access fault       7      address
ecall from U, from M     8, 11  0
=======================  =====  ==================================================

wfi retires like a nop. If mie.MEIE is set, the core then issues nothing until
``irq_i.valid`` rises. With MEIE clear no interrupt could wake the core, so wfi
is a plain nop.

Loads and stores
----------------

A data request leaves EX once its operands are known and its address passed the
alignment, region and PMP checks. Data accesses to REGION_NONE are access faults.
Fetches come from the ITCM only. ``dreq.addr_ok`` is 0 when the address adder,
the check of the (possibly upset) address or an operand check failed. A store
with ``addr_ok`` 0 is still issued, so that the request stream stays regular,
and the outside squashes it. Store data is replicated across the byte lanes
(a byte store of 0x5A gives ``wdata`` 0x5A5A_5A5A with one strobe set).

At most two loads are outstanding. A load is counted from its issue until the
cycle after its response arrives, and responses still owed to killed loads count
as well. The request valid therefore never depends on ``drsp_i``, at the price
of one cycle in a run of back-to-back loads (every third load waits). Responses
arriving before their load reaches WB wait in a two-entry queue, and so does a
response with ``err`` set. The load access fault is taken from the queue in the
following cycle at the earliest. A
load from a device region (or a counter CSR read) sets ``dev_read`` in its
bundle and may take any number of cycles, during which it waits in WB and holds
everything younger. An uncorrectable response (``drsp.ecc_err``) is never
retired. The load stays in WB until ``flush_i``. Likewise, an instruction with an
uncorrectable fetch parcel stays in decode until ``flush_i``.

After a residue flag the core issues no device load until the next flush,
because the flagged instruction will be retried and a device read cannot be
undone. A load or store that is younger than a load still waiting for its
response can be issued before that load traps on a bus error, including in the
cycle the error arrives. It is then voided by ``kill_o``.

Residue checks
--------------

=========================================  =======================================
Check                                      Instructions
=========================================  =======================================
stored residue of every register operand   every instruction reading rs1 or rs2
ALU relation (adder, subtractor, logic)    ALU operations, branches
shifter relation                           shifts
multiplier relation                        multiplies (flag added in MEM)
divider relation and quotient digit sum    divides
next-PC adder                              every instruction
address adder                              loads, stores, branches, jumps
address after the adder                    loads and stores
result residue in WB                       every instruction writing rd (not loads)
=========================================  =======================================

The last two checks catch an upset between a unit's own check and its use, which
is where ``inj_i`` plants its flips: a pending flip is applied to the next result
of the chosen unit (ALU, shifter, multiplier, divider or address adder). An
INJ_REGFILE request flips the stored entry at once. Bits 0 and 1 of ``bit_index``
are the residue, bits 2 to 33 the value.

Flush, restore and restart
--------------------------

``flush_i`` drops every instruction in flight, aborts the divider, stops
fetching and marks the responses still owed to earlier requests as stale. Nothing
retires in the flush cycle or after it. ``restore_i.valid`` loads the register
file, the CSRs, the PC and the tag counter in one cycle, and ``restart_i`` starts
fetching at the restored PC. An instruction that is executed again gets its
original tag back, since the restore carries it. A wfi that was sleeping is not
resumed after a restart.

The halt flag (``u_halted``) holds the core between ``flush_i`` and ``restart_i``. It is the
one core flop that no compare watches while it matters, because the lockstep stops comparing
from the flag until the restart. A halt flag dropped by an upset let the core fetch and issue
in that window, and the restore does not void what is already in EX, MEM or WB. The
instructions then retired with stale tags after the restore or wrote the restored register
file. In the large build this gave a second rollback, or a core reset when the upset fell in a
rollback, and in the small build a wrong register and a wrong wheel command with no event. The
flag is therefore a triplicated register (``dor_tmr_reg``), so one upset copy is outvoted and
rewritten at the next edge.

Control-state signature
-----------------------

``state_sig_o`` is a registered 32-bit XOR fold of the control state. Two cores that see the
same inputs have the same signature, and the lockstep compares them. Bit *i* of the covered
state goes to bit *i* mod 28. The flops that decide which fields count (the stage valid bits
and the fetch buffer's head and count) fold into bits 28 to 31 instead, which nothing else
uses. An upset of one of them changes its own bit there, whatever entries it moves in or out,
so any single upset of a covered flop changes the signature. The signature covers the voted
halt flag, ``wfi_q``, ``flag_seen_q``, ``ex_issued_q``, the divider's
started and done flags, the discard and response-queue counts, the tag counter, the stage
valid bits with the tag of each valid stage, and in fetch the PC, the fetch address, the
skip flag, the buffer pointers and the buffer entries that hold parcels. Data values are left
out because the residue checks cover them, and so are the injection registers, which differ
between the cores by design. Flops that are rewritten every cycle or cleared whenever the
core is idle (``retired_q``, ``after_serial_q``, the pending-fetch shift register) are left out
too, since an upset there shows in the covered state or in a retire a few cycles later, or not
at all.

CSRs
----

All CSRs are in ``dor_csr``. Addresses not listed raise an illegal-instruction
trap, as do U-mode accesses to M-mode CSRs, writes to read-only CSRs and U-mode
reads of counters that mcounteren does not open.

==========  ===============  ======  =====  ==========  ==========================================
Address     Name             Bits    Acc.   Reset       Meaning
==========  ===============  ======  =====  ==========  ==========================================
0x300       mstatus          3       RW     0           MIE
0x300       mstatus          7       RW     0           MPIE
0x300       mstatus          12:11   RW     0 (U)       MPP, values other than 3 read as 0
0x300       mstatus          17      RW     0           MPRV
0x301       misa             31:0    RO     0x40101104  RV32 I M C U, writes ignored
0x304       mie              11      RW     0           MEIE, enables every VIC interrupt
0x305       mtvec            31:2    RW     0           base
0x305       mtvec            0       RW     0           1 vectored interrupts, bit 1 reads 0
0x306       mcounteren       2:0     RW     0           U-mode access to cycle, time, instret
0x340       mscratch         31:0    RW     0
0x341       mepc             31:1    RW     0           bit 0 reads 0
0x342       mcause           31:0    RW     0
0x343       mtval            31:0    RW     0
0x3A0-3A1   pmpcfg0-1        31:0    RW     0           eight configuration bytes, mask 0x9F
0x3B0-3B7   pmpaddr0-7       31:0    RW     0           address bits 33:2
0xB00       mcycle           31:0    RW     n/a         load of CYCLE_LO, writes ignored
0xB80       mcycleh          31:0    RW     n/a         load of CYCLE_HI, writes ignored
0xB02       minstret         31:0    RW     0           retired instructions, low word
0xB82       minstreth        31:0    RW     0           high word
0xC00       cycle            31:0    RO     n/a         load of CYCLE_LO
0xC01       time             31:0    RO     n/a         load of TIME_LO
0xC02       instret          31:0    RO     0           minstret
0xC80       cycleh           31:0    RO     n/a         load of CYCLE_HI
0xC81       timeh            31:0    RO     n/a         load of TIME_HI
0xC82       instreth         31:0    RO     0           minstreth
0xF11-F14   mvendorid ...    31:0    RO     0           mvendorid, marchid, mimpid, mhartid
==========  ===============  ======  =====  ==========  ==========================================

The cycle and time counters live in the TIMER block. A CSR read of one of them
issues a 32-bit load of CYCLE_LO, CYCLE_HI, TIME_LO or TIME_HI on ``dreq_o`` and
retires with ``dev_read`` set, so a re-executed epoch reads the logged value. A
csrrw to x0 does not read and issues no load. Writes to mcycle and mcycleh are
ignored because the counter is not in the core. minstret counts every retired
instruction except trap and interrupt entries, and a write to minstret or
minstreth replaces the count of its own instruction.

PMP
---

Eight regions in TOR, NA4 or NAPOT mode check every fetch (execute permission
with the current privilege) and every load and store (with the MPP privilege when
mstatus.MPRV is set). The lowest-numbered matching region decides. M mode is
bound only by locked regions, and U mode is refused where no region matches. A
locked region cannot be rewritten, and a locked TOR region also freezes the
pmpaddr below it. Accesses are naturally aligned and at most four bytes wide, so
they never straddle a four-byte granule.

Assertions
----------

The LSU takes the clock, the reset and the valid, ready and response signals
of the data port for its assertions only. A request must be exactly one load or
store that passed the alignment, region and PMP checks, with a known address and
the strobes of its size and address. A response must be aligned as its request
was, and the loaded value must leave with a residue that matches it.

The decoder and the PMP are combinational, and they too take the clock and the
reset for their assertions only. The checks are sampled at every rising edge and
skipped while an input is unknown, which is the case for an empty fetch slot.
In the decoder an instruction goes to exactly one kind of work (one unit with its
class, a CSR access, a system operation or a trap). A trap writes no register,
reads no source, is a serializing system instruction and carries the code of its
flag, and a fetch fault wins over an illegal instruction, whose ``tval`` is the
instruction. Ecall and ebreak never leave without their trap, an unused source
field is x0, x0 is never written, and every ALU, shift, multiply and divide code
has even parity, the latter two with ``funct3[1:0]`` below the parity bit.

The PMP assertions work out the byte range of each region from its
configuration, independently of the word-address match of the check. An access that no region matches is allowed in M
mode only. Otherwise the lowest-numbered match decides with its R, W or X bit in
U mode and where the region is locked, and M mode passes an unlocked match.

Interface rules
---------------

These rules are what the rest of the design must give the core.

* ``all_verified_i`` may lag a retire by one cycle. It must be 0 from the second
  cycle after a retire until that retire is verified.
* ``restore_i`` follows ``flush_i`` and precedes ``restart_i``. No response may be owed to
  a killed load after the restore. The last one may arrive in the restore cycle, where the
  core drops it. For example, a rollback that voids two device loads answers them in the two
  cycles after its rewind, the second together with the restore.
* A data request that has been offered may be withdrawn before it is accepted
  when an older instruction traps or is flagged, or on a flush. A fetch request
  may be withdrawn on a redirect. The payload of ``dreq_o`` is only meaningful
  while its valid bit is set.
* ``fetch_rsp_i`` and ``drsp_i`` come straight from registers (see Timing).
* ``fetch_rsp_i.err`` and ``drsp_i.err`` are precise access faults of the
  instruction that uses the word.

Deviations
----------

* Writes to mcycle and mcycleh are ignored.
* wfi ends at a flush, so after a restart the program continues behind it.
* mtval of a fetch access fault is the address of the faulting parcel, which is
  the instruction's address plus 2 when only its second half faults.
* A store or load younger than a load whose bus error is still to come can be
  issued and is then voided by ``kill_o`` (see Loads and stores).
* A fetch refused by the PMP still reads the ITCM, although its word is never used. The top
  repeats the fetch PMP check, so such a read raises no error event and causes no correction
  rewrite.

Verification
------------

The testbench ``tb_core`` runs the core alone against a behavioural ITCM (fixed
two-cycle fetch), a data side with a store buffer model, two-cycle TCM loads,
slower device loads and a timer, and the reference instruction-set model through
DPI-C. Every retire bundle is stepped in the model and its tag, pc, npc, class,
rd and value, residue, store address, data and strobes, flags, cause and tval are
compared. ``all_verified_i`` is 1 when the last retire is at least three cycles
old (six in the stress tests, which also delay it by one more cycle). A flagged retire is not checked. The testbench
flushes, restores the model's state with the same tag and restarts instead, as
the retry controller would.

The programs are the shared ISA and exception programs and three of the core's
own (``hazards``, ``system`` and ``irq``). Each test is ``make test-core_NAME``.

An upset of one copy of the halt flag is tested at the top level, where the retry and rollback
sequencers drive the flush and the restart. ``top_halt_main_<build>`` and
``top_halt_checker_large`` clear one copy in the second cycle of a retry's halt,
``top_halt_main_rollback_large`` and ``top_halt_checker_rollback_large`` in a rollback's. Each
must raise no event of its own, reset nothing, and leave the wheel and AHB streams and the
reference-model compare as in the fault-free run.

====================  ==================================================================
Test                  Stimulus
====================  ==================================================================
isa_alu ... traps     shared ISA programs and the exception, U-mode and PMP program
hazards               bypass, load-use, multiply and divide chains, realigned fetch
system                counters, device and AHB accesses, bus error, fence.i, wfi, U fetch
irq                   interrupts in M and U mode, vectored entry, wfi wake-up
stress_*              random fetch, data and issue backpressure, 11-cycle device loads
flush_*               flush, restore and restart at intervals, mid-divide, around traps
inj_*                 single-bit flips in every unit and register, retried
ecc_fetch, ecc_load   one uncorrectable fetch or load, held until the flush
mix_*                 interrupts, flushes, flips and backpressure together
reset_*               a core reset in mid-run, the program starts again
fast_verify           ``all_verified_i`` that trails a retire by one cycle
small_system          the system program in the small build
====================  ==================================================================

Timing
------

The core is laid out on its own (``make pnr-dor_core``) with the project
constraints: 0.25 ns of clock uncertainty and 6.25 ns (40 % of the period) of
external delay on every input and output, ``drsp_i`` included. Less than 3 ns
are left between an input and an output, so the load response may only reach
registers and the loaded value and valid of ``retire_o``. Three choices keep it
off the other outputs:

* address and store-data operands are never bypassed from a load in WB (see
  Hazards), so ``dreq_o`` depends on registers only;
* the load slot count and the load access fault use the response queue, not the
  port, which also keeps ``kill_o`` and the trap fields of ``retire_o`` off it;
* the residue of a load is summed from byte residues of the raw word, in
  parallel with the alignment.

The PMP result of a fetch only marks the returning word, so the ``pmpaddr``
compare no longer gates ``fetch_req_o``. After layout the core meets the clock
at both corners.

======================  ===========  ==========
Corner                  Setup slack  Hold slack
======================  ===========  ==========
slow (1.08 V, 125 C)    0.54 ns      0.32 ns
fast (1.32 V, -40 C)    1.94 ns      0.18 ns
======================  ===========  ==========

The worst paths at the slow corner are:

* ``drsp_i`` through the byte residues to the residue of ``retire_o.wdata``
  (0.54 ns);
* ``drsp_i`` through the WB bypass, the ALU and its residue checks into the
  flag of ``mem_q`` (0.55 ns);
* ``drsp_i`` through the WB bypass into the multiplier's partial products
  (0.72 ns);
* ``all_verified_i`` through the trap decision to ``retire_o`` (0.85 ns).

The worst register-to-register path runs from the multiplier's partial products
into ``wb_q`` with 1.94 ns to spare. A fetch request is not withdrawn in the
cycle of a redirect, and the data request payload is not gated by its valid bit,
because either would put the branch or fault decision on an output.

Tightly coupled memories
========================

Each TCM (``dor_tcm``) stores 39-bit words, 32 data bits and 7 check bits of a (39,32) Hsiao
SECDED code, in the PDK's single-port SRAM macros. The data bits sit in 8192x32 macros and the
check bits in 4096x8 macros, of which bit 7 is written as zero and never read. A 64 KiB TCM uses
two data and four check macros, a 32 KiB TCM one and two. Word ``w`` is in data macro
``w / 8192`` and check macro ``w / 4096``. Every macro sits behind ``dor_sram_wrap``, which
instantiates the macro in synthesis and a behavioural model (``dor_sram_model``) in simulation.

The same module serves as ITCM (``HasFetch = 1``, base ``0x0000_0000``) and DTCM
(``HasFetch = 0``, base ``0x1000_0000``). The DTCM has no fetch port: its fetch ready and
response are held low.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Bytes``
     - 65536
     - size, a multiple of 32 KiB
   * - ``HasFetch``
     - 1
     - the fetch port exists
   * - ``BaseAddr``
     - ``ItcmBase``
     - ORed into the address of every error event
   * - ``DrainMaxWait``
     - 8
     - hold-off limit of the drain, in cycles
   * - ``ApbMaxWait``
     - 16
     - hold-off limit of the APB port
   * - ``ScrubMaxWait``
     - 32
     - hold-off limit of the scrubber
   * - ``PeriodW``
     - 16
     - width of ``scrub_period_i``
   * - ``DataDepth``, ``CheckDepth``
     - 8192, 4096
     - macro depths, changed only for the reduced-size proof

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``fetch_req_i``, ``fetch_ready_o``, ``fetch_rsp_o``
     - ``tcm_req_t``, ``tcm_rsp_t``
     - instruction fetch, reads only (ITCM)
   * - ``fetch_denied_i``
     - 1 bit
     - the PMP refuses the fetch on ``fetch_req_i`` in this cycle (tied low on the DTCM)
   * - ``load_req_i``, ``load_ready_o``, ``load_rsp_o``
     - ``tcm_req_t``, ``tcm_rsp_t``
     - core loads, reads only
   * - ``drain_req_i``, ``drain_ready_o``
     - ``tcm_req_t``
     - released stores, writes with byte strobes, no response
   * - ``apb_req_i``, ``apb_ready_o``, ``apb_rsp_o``
     - ``tcm_req_t``, ``tcm_rsp_t``
     - host reads and writes; only reads are answered
   * - ``scrub_period_i``
     - 16 bits
     - cycles between scrub reads, 0 stops the scrubber
   * - ``scrub_hold_i``
     - 1 bit
     - a waiting scrub request is not granted
   * - ``inj_i``
     - ``bit_inj_t``
     - flip stored bit ``bit_index`` (0 to 38) of the next write
   * - ``err_ue_fetch_o``
     - ``err_event_t``
     - uncorrectable fetch (``ERR_ITCM_UE_FETCH``)
   * - ``err_ue_load_o``
     - ``err_event_t``
     - uncorrectable load (``ERR_DTCM_UE_LOAD``)
   * - ``err_ce_o``
     - ``err_event_t``
     - corrected word written back (``ERR_TCM_CE``)
   * - ``err_scrub_ue_o``
     - ``err_event_t``
     - uncorrectable word met by the scrubber, the APB or a read-modify-write (``ERR_SCRUB_UE``)
   * - ``init_done_o``
     - 1 bit
     - the array has been cleared since the last reset; no port is ready before it rises
   * - ``tmr_mismatch_o``
     - 1 bit
     - copies of a triplicated register differ (*System blocks*, "Copy mismatch reports")

A request is taken in a cycle where ``valid`` and ``ready`` are both high (the grant). The
address is the byte offset into the TCM, and bits above the array are ignored. The event detail
is ``BaseAddr`` ORed with the byte address of the word. Loads and fetches may be withdrawn before
they are granted. Drain and APB requests must be held until granted.

Operation
---------

One access reaches the macros per cycle. In the grant cycle the address, and for a whole-word
write the encoded data, go to the macros. A read is registered at the end of the next cycle
after the bank select and the SECDED correction, and the response is valid in the cycle after
that, exactly ``TcmLatency`` (2) cycles after the grant. Responses come back in grant order. The
macro clock-to-output of 9.4 ns leaves this stage with about 1.7 ns to spare at the slow corner
by the synthesis estimate.

A write with all four strobes set is a single write in the grant cycle. A write with fewer
strobes is a read-modify-write: the word is read in the grant cycle, corrected in the next cycle,
merged with the new bytes and written back in the cycle after that. A correction rewrite follows
the same path: a read that finds a single-bit error returns the corrected data and writes the
corrected word back two cycles after its grant. The write-back takes the macros for one cycle,
in which no port is ready.

Example: a load granted in cycle 10 reads the macros in cycle 10 and is answered in cycle 12. A
byte store granted in cycle 11 reads in cycle 11, writes back in cycle 13, and nothing is granted
in cycle 13.

The two stage registers are triplicated (``dor_tmr_reg``, 56 bits for the first stage and 92 for
the second). A sub-word store waits in them for two cycles, and the write-back encodes fresh
check bits, so a flipped byte of its data, strobes or word address would be written as a good
codeword. The voters sit after the flops, in parallel with the macro's clock-to-output, and add
nothing before the stage inputs. This was reasoned from the netlist structure and has not been
checked by a new synthesis run.

Arbitration
-----------

The arbiter is a module of its own (``dor_tcm_arb``). Requests are served by fixed priority:
load, fetch, drain, APB, scrubber. Each of the drain, the
APB port and the scrubber counts the cycles it has waited. Once a count reaches its limit, that
requester is urgent and goes ahead of the core ports, and no other request is granted until it
has been served (drain first, then APB, then scrubber, if several are urgent). The core ports
see ready low while this happens. The resulting bounds below are checked by assertions in the
RTL and measured by the unit test.

.. list-table::
   :header-rows: 1

   * - Requester
     - Longest wait from valid to grant
     - Worst seen in ``tcm_holdoff``
   * - Drain
     - ``DrainMaxWait + 2`` = 10 cycles
     - 9
   * - APB
     - ``ApbMaxWait + 5`` = 21 cycles
     - 19
   * - Scrubber
     - ``ScrubMaxWait + 8`` = 40 cycles
     - 36

The extra cycles cover write-backs already scheduled when the limit is reached (at most two in a
row) and, for the APB and the scrubber, an urgent drain served first.

With no other traffic the load port is ready in every cycle, so loads run at one per cycle. No
port is ready in reset or while the array is being cleared after it.

Requests that meet on one word
------------------------------

The rule is that every access sees all writes granted before it, in grant order. A read granted
while a read-modify-write or a correction rewrite of the same word is between its read and its
write-back gets the merged or corrected data from the write-back register, not the old macro
contents. A whole-word write to a word whose read-modify-write is between read and write-back
is held off for up to two cycles, because the write-back would otherwise undo it. A correction
rewrite is dropped if a write to its word was granted after its read, so an older corrected value
never lands on a newer store (design review DR-07). Only a whole-word write can be granted there,
and it has already stored a good codeword, so nothing is left to repair. The error is still
reported as ``ERR_TCM_CE`` in the cycle the rewrite would have been made, which keeps the count
equal to the number of single errors found.

.. list-table::
   :header-rows: 1

   * - Requesters on one word
     - Outcome
   * - Load, then drain store
     - The load returns the old value (corrected if needed). If the word had a single-bit error
       and the store is granted before the rewrite, the rewrite is dropped, the store stays and
       ``ERR_TCM_CE`` is raised.
   * - Drain store, then load
     - The load returns the stored value, including a sub-word store still in its write-back.
   * - Drain and APB write in one cycle
     - The drain goes first unless the APB port has reached its hold-off limit, so the APB
       write normally lands last. Both are applied in grant order, and partial writes merge in
       turn.
   * - Scrub read, then drain store
     - The same as a load followed by a store. The store stays, the scrub rewrite is dropped and
       ``ERR_TCM_CE`` is raised.
   * - Demand read with a single-bit error, then a second read of the word
     - Both return corrected data. One rewrite is made and one ``ERR_TCM_CE`` is raised.
   * - Sub-word store, then whole-word store
     - The whole-word store waits until the merge has been written back.
   * - Fetch and data load in one cycle (ITCM)
     - The load goes first. The fetch is granted in a later cycle and sees the same memory,
       because neither writes.
   * - Any write and a scrub read in one cycle
     - The write goes first unless the scrubber has reached its hold-off limit. Either order is
       safe, because a scrub rewrite is dropped when a write follows its read.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Response
     - Memory
     - Event
   * - Single-bit error on a load, fetch or APB read
     - corrected data, ``ecc_err`` low
     - corrected word written back, unless a whole-word write to it came first
     - ``ERR_TCM_CE`` two cycles after the grant, with or without the write-back
   * - Double-bit error on a load
     - ``ecc_err`` high
     - unchanged
     - ``ERR_DTCM_UE_LOAD`` on ``err_ue_load_o``
   * - Double-bit error on a fetch
     - ``ecc_err`` high
     - unchanged
     - ``ERR_ITCM_UE_FETCH`` on ``err_ue_fetch_o``
   * - Double-bit error on an APB read
     - ``ecc_err`` high (PSLVERR)
     - unchanged
     - ``err_scrub_ue_o``
   * - Single-bit error under a sub-word store
     - none
     - merged word written with good check bits
     - ``ERR_TCM_CE``
   * - Double-bit error under a sub-word store
     - none
     - merged word written with check bits 0 and 1 inverted, so it stays uncorrectable
     - ``err_scrub_ue_o``
   * - Single or double error found by the scrubber
     - none
     - single errors rewritten
     - ``ERR_TCM_CE`` or ``err_scrub_ue_o``
   * - Any error on a fetch granted with ``fetch_denied_i`` high
     - as for any fetch, and dropped by the core
     - unchanged
     - none

A fetch that the PMP refuses is still granted and reads the macros, because the core sends it
before its PMP compare is done and that compare is too slow to hold back the grant. The top
repeats the compare on the fetch address and drives ``fetch_denied_i``, which is only registered
with the grant. The refused word then raises no event and gets no correction rewrite, so an
instruction that never executes leaves no trace in the fault log. The scrubber still reports the
word on its next pass.

An uncorrectable word only becomes good again by a whole-word write. ``err_scrub_ue_o`` carries
every uncorrectable word that no core port received.

The safety manager has one source each for corrected words (``ERR_TCM_CE``), uncorrectable
loads (``ERR_DTCM_UE_LOAD``) and uncorrectable words met elsewhere (``ERR_SCRUB_UE``), and both
TCMs report to them. The top merges the two outputs of each kind in ``dor_tcm_err_merge``. An
event passes in its own cycle when nothing waits. Events that meet in one cycle, for example two
scrubbers rewriting a word each, queue with the ITCM's first and leave one a cycle, so each is
counted and logged. While an event waits, ``scrub_hold_i`` holds both scrubbers, which keeps a run
of scrub events from outgrowing the queue of four. Without the scrubbers a TCM raises a corrected
event at most twice in four cycles, because every one comes with a write-back cycle, and one core
load a cycle reaches only one TCM, so the load events never meet.

Scrubber
--------

``dor_scrubber`` raises a read request ``scrub_period_i`` cycles after its previous grant and
walks the words in order, wrapping at the end. A pass takes ``Words * scrub_period_i`` cycles
when the scrubber is never held off, and at most ``Words * (scrub_period_i + 40)`` under full
load. At period 1 a 64 KiB pass takes 16,384 cycles (256 us at 64 MHz). Every single-bit error
present at the start of a pass is corrected and rewritten within that pass, and every
uncorrectable word is reported once per pass.

The scrubber is held stopped while the array is being cleared, whatever ``scrub_period_i`` says.

Power-on clearing
-----------------

The SG13G2 macros power up with random contents, so most words would hold a bad code. The
scrubber would then report nearly every word, and a load or a sub-word store to a word that the
host image did not write (stack, heap) would meet an uncorrectable error. Software cannot clear
the memory first, because a sub-word store is itself a read-modify-write. We therefore clear the
array in hardware after every reset.

The clearing writes the all-zero codeword (data 0 and its check bits, which are also 0 for this
code) to one row of every data macro per cycle, together with the check macro that holds that
row. Both data macros of a 64 KiB TCM are written in parallel, so both sizes take the depth of
one data macro.

.. list-table::
   :header-rows: 1

   * - Size
     - Words
     - Clearing cycles
     - Time at 64 MHz
   * - 64 KiB
     - 16,384
     - 8,192
     - 128 us
   * - 32 KiB
     - 8,192
     - 8,192
     - 128 us

The count starts at the first rising clock edge with ``rst_ni`` high. That edge writes row 0, the
8,192nd edge writes the last row, and ``init_done_o`` is high from then on, so a request held
from reset is granted in the cycle after the last clearing write. Until then every port (fetch,
load, drain and APB) is not ready, the scrubber is stopped and the hold-off counters stay at
zero. An armed fault injection waits for the first write after clearing. The top uses
``init_done_o`` of both TCMs to hold the core complex in reset and the APB not ready until both
arrays are clear.

Fault injection and test access
-------------------------------

``inj_i`` arms a flip of one stored bit (0 to 31 data, 32 to 38 check) on the next macro write of
any kind. A bit index above 38 arms nothing.

Testbenches reach the stored words through the model hierarchy. Data bits of word ``w`` are in
``g_data[w / 8192].u_sram.u_model`` at address ``w % 8192``, and check bits in bits 0 to 6 of
``g_check[w / 4096].u_sram.u_model`` at address ``w % 4096``. The model has the tasks
``poke(address, value)`` and ``flip_bit(address, bit)`` and the function ``peek(address)``.
They exist only in simulation, and no product port is used.

The model starts from random contents drawn from the run seed, so a test passes only if the
clearing works. The plusarg ``+sram_zero`` starts it from zero instead.

Upset protection
----------------

Nothing compares a TCM with a second copy, so every flop whose single upset could change a
stored word, a response or an error event is either triplicated in ``dor_tmr_reg`` or read only
together with a triplicated flag. A triplicated register reloads the majority of its three
copies every cycle, so an upset of one copy is outvoted at once and healed at the next edge.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Register
     - Bits
     - Why it is triplicated
   * - stage 1 and stage 2
     - 56, 92
     - a sub-word store waits in them, and its write-back encodes fresh check bits
   * - clearing flag and row (``u_init_busy``, ``u_init_row``)
     - 1, 13
     - a flipped flag would clear the whole array again under a running program, and a flipped
       row during the clearing would leave rows uncleared
   * - armed injection flag (``u_inj_pending``)
     - 1
     - a flipped flag would plant an error in the next word written
   * - hold-off counters of the drain, the APB port and the scrubber (``u_arb.u_wait``)
     - 21
     - a flipped count could hold a requester past its bound
   * - scrub position (``u_scrubber.u_word``)
     - 14 (13 in a 32 KiB TCM)
     - a flipped position would skip part of the array for a whole pass, so a single-bit
       error there could wait two passes for its correction
   * - event count of each ``dor_tcm_err_merge``
     - 3 (2 for the load events)
     - a flipped count would send a waiting detail again as a new event or drop a real one

These stay single. The armed injection's bit index is read only while the triplicated flag is
set, which needs a software request with injection enabled. The scrubber's interval count can
move the next scrub read by at most one period. The details waiting in an event queue carry
their parity bits, so an upset of one is logged with the detail-bad flag.

Reset
-----

The TCM runs on the power-on reset. Control state (pipeline valid bits, write-back flags,
hold-off counters, the scrubber, the armed injection and the clearing counter) is reset. Every
reset starts a new clearing, so the whole array reads as zero afterwards, including words whose
read-modify-write or rewrite was cut short by the reset.

Verification
------------

The unit testbench (``dv/tcm``) drives all ports of a TCM and checks every response against a
reference memory that applies each access in grant order. It runs on a 64 KiB TCM with a fetch
port, and as ``tb_tcm_small`` on a 32 KiB TCM without one. Every test starts from random macro
contents, waits for the clearing, checks it through the test access (every word must hold the
zero codeword) and checks that it took exactly 8,192 cycles with no port ready. Most tests then
load random words through the test access. Errors are planted by flipping stored bits, only in
words with no access in flight, so the reference stays exact.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``tcm_secded``
     - encoder and decoder alone: 300 words, every single flip corrected, every double flip
       flagged (234,000 cases)
   * - ``tcm_random``, ``tcm_small_random``
     - 21,000 cycles of random loads, fetches, drains with strobes, APB reads and writes and
       scrubbing on hot windows (across a macro boundary), single and double errors planted,
       final read-back
   * - ``tcm_upset``
     - 6,000 cycles of random traffic with 70% sub-word drains and no planted errors, a bit of
       one copy of a stage register flipped at a falling edge every five cycles while a stage
       is busy, and every fourth upset in one copy of the clearing flag or row, the armed
       injection flag, the hold-off counters or the scrub position instead; responses and the
       final read-back must match the model, and the clearing must not start again
   * - ``tcm_init_upset``
     - one copy of the clearing flag or row flipped every three cycles during the clearing,
       which must still take 8,192 cycles and leave every word clear, then ``tcm_init`` with
       the upsets of ``tcm_upset``
   * - ``tcm_race``
     - DR-07: single error planted, a drain (whole word and sub-word) racing the rewrite of a
       scrub read and of a load at offsets of 0 to 2 cycles, then a load right behind the
       store; load against an APB write on one word; back-to-back stores to one word; injected
       flips
   * - ``tcm_ce_race``
     - DR-07 count: 16 single errors, each met by a scrub read or a load with a whole-word drain
       to the word granted in the next cycle; one ``ERR_TCM_CE`` per word and the store's
       codeword in the array
   * - ``tcm_holdoff``
     - 2,000 loads at one per cycle with ready never low, then all ports valid every cycle with
       the hold-off bounds checked
   * - ``tcm_scrub``
     - 30 single and 10 double errors across the array, one pass at period 2 under load traffic,
       each reported, then each single word shown repaired by a second flip that is corrected
   * - ``tcm_reset``, ``tcm_small_reset``
     - reset in mid-traffic, requests in reset not taken, the array cleared again, a load held
       from reset granted in the first cycle after clearing, traffic and read-back after
   * - ``tcm_init``, ``tcm_small_init``
     - no loading: one full scrub pass of the cleared array, then 6,000 cycles of traffic with
       sub-word stores over the whole array, with no error event allowed
   * - ``tcm_err_merge``
     - ``dor_tcm_err_merge`` alone: 20,000 cycles of random events from both TCMs at 30 and 70 %,
       about a quarter of them in pairs, each checked in arrival order against a reference queue,
       with one copy of the count flipped every seven cycles
   * - ``top_tcm_ce_pair_large``, ``top_tcm_ce_pair_small``
     - top level: both scrubbers at period 1 and 20 pairs of single-bit errors met in one cycle;
       ``COUNT[ERR_TCM_CE]`` must be 40 and the log must hold each address once
   * - ``tcm_denied``
     - 16 single and 8 double errors fetched with ``fetch_denied_i`` high: correct responses, no
       event and no rewrite; then fetched again without it: every word corrected or reported

All fifteen unit tests pass (``make test TESTS="tcm_secded tcm_random tcm_upset tcm_race
tcm_ce_race tcm_holdoff tcm_scrub tcm_reset tcm_init tcm_init_upset tcm_denied tcm_small_random
tcm_small_reset tcm_small_init tcm_err_merge"``), and so do both ``top_tcm_ce_pair`` tests.
The top-level tests ``top_tcm_init_upset`` and ``top_tcm_event_upset`` flip one copy of the
clearing flag, the armed injection flag and the count of each event queue during the short
control law of each build and require the fault-free run's streams with no event.

The RTL carries the DR-07 rule as two assertions. At the ports, a read granted two cycles after a
whole-word write to the same word, with no write in between, must return that write with
``ecc_err`` low. At the macros, no write-back may land on a word in the cycle after a whole-word
write to it was granted. Both fire in ``tcm_race`` when the rewrite drop is removed. A third
assertion requires an ``ERR_TCM_CE`` event one cycle after every single error that a read not
refused by the PMP meets, whether or not the rewrite is made.

Proof
-----

``make formal`` runs a bounded check of the DR-07 rule in ``formal/tcm`` on an 8-word TCM with
a plain array in place of the macros. It watches one freely chosen word and requires every read
of it to return all writes granted before it, in grant order, so a correction rewrite over a
newer write fails the check. It passes to a depth of 18 cycles. The harness, its reductions and
run time are described in the TCM section of the *Formal proofs* chapter.

Formal proofs
=============

The proofs check the parts of the design that random simulation reaches least often: ordering,
nothing lost or duplicated, exclusive use of an entry and progress within a bound. They run with
SymbiYosys on Yosys, which reads the RTL through ``read_slang``. ``make formal`` runs every folder
under ``formal/`` that holds a ``.sby`` file, through the folder's own Makefile where it has one,
and fails if any proof fails or does not finish.

Every property is written once, in a checker module, through the ``FV_CHECK`` macro. Under
``FORMAL`` the macro gives an immediate assertion, which the proofs use. Otherwise it gives a
concurrent assertion, and ``dv/epoch/tb_epoch_bind.sv`` binds the same checkers into the RTL of the
epoch unit, so every unit test of the unit runs them in the simulator.

Epoch unit
----------

The epoch unit is proved at a reduced size. We do not copy the shared package. Each proof runs
``sed`` over it in the proof's own work folder, and the RTL is read unchanged.

.. list-table::
   :header-rows: 1

   * - Constant
     - Shipped
     - Proofs
   * - ``TagW``
     - 10
     - 6
   * - ``EpochLen``
     - 128
     - 8
   * - ``SbDepth``
     - 16
     - 4
   * - ``LogDepth``
     - 32
     - 4

Store and log data are narrowed to four free bits, and store addresses to three, which is enough
to tell every entry apart. The rest of each word is zero.

The units are driven by a model of the main core, the lockstep and recovery
(``fv_core_model``) that chooses every event freely within these rules:

- tags are consecutive, at most three instructions are in flight and retire in order, and no
  instruction is issued while ``stall_o`` or ``sync_wait_i`` is high;
- a serializing instruction is issued only when every older instruction is verified, and nothing
  younger is issued until it is verified;
- verification follows retirement in tag order and never lags more than 16 tags behind issue;
- a kill voids every unretired instruction, except that a device read that has already left is
  never killed;
- a retry restarts at the first unverified tag and a rollback at the tag after the last commit,
  both with nothing in flight;
- a device read leaves when it is the oldest instruction and every older one is verified. It
  appends to the log, or during a replay takes its own entry. A re-executed tag is the same
  instruction, so a tag with a logged read is issued again as a device read.

Each checker keeps a reference model written from the unit description: a FIFO of accepted
stores with their retire and release state, and a list of logged reads with a replay pointer.

The store-buffer proof gets releases of any verified tag, but issue stops once the issue tag is
more than two epochs (16 tags) past the last release, as the epoch controller stalls it when two
epochs are closed. Without this rule a store could wait unreleased until the tags wrapped
around, which the controller never allows.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``SbDrainReleased_P``, ``SbStageReleased_P``
     - a store is offered and leaves only when it was released (by a commit, or by its
       verification with checkpointing off)
   * - ``SbDrainInOrder_P``
     - the offered store is the oldest accepted store, with its address, strobes, size, target
       and data unchanged, so every store drains exactly once and in order
   * - ``SbSquashYoungest_P``
     - a kill, retry or rollback removes exactly the unreleased entries it covers, and they are
       the youngest
   * - ``SbFree_P``, ``SbFull_P``, ``SbEmpty_P``
     - the occupancy equals the reference count
   * - ``SbCountBounded_P``, ``SbPointers_P``, ``SbValidWindow_P``
     - the head and tail pointers equal the reference ones, and the valid entries are exactly
       those between them
   * - ``SbFlags_P``, ``SbEntrySame_P``
     - every valid entry has the reference retire and release state, and an intact entry holds
       the reference address, strobes, size, target, tag and data
   * - ``SbEntryOrder_P``
     - released entries are retired, released and retired entries are never younger than ones
       that are not, and the tags of unreleased entries rise from head to tail
   * - ``SbEntryCommitted_P``
     - every released entry has its commit-check flag set or a tag at or before the committed
       tag, so the drain never blocks a good released store as early, however far later releases
       have moved the committed tag
   * - ``SbMarkReleased_P``
     - only released entries carry the commit-check flag (intact entries only)
   * - ``SbStageSame_P``
     - the output stage holds the head entry's address, strobes, size, target, raw data and
       check bits as the entry stores them
   * - ``SbEntryIntact_P``
     - every valid entry has check bits that match its data and no error mark (proof only, see
       below)
   * - ``LogAppendRoom_P``
     - reads are appended only at the tail, outside a replay, with room left
   * - ``LogReplayActive_P``
     - a replay is active exactly while reference entries remain to be replayed; after a retry
       these start at the first entry at or after the retry tag, after a rollback at the head
   * - ``LogReplayTaken_P``, ``LogReplayValue_P``
     - a replayed read gets the next logged value and ``err``, in append order
   * - ``LogFreeVerified_P``
     - a release frees only entries whose read was verified
   * - ``LogKeepsUnreleased_P``
     - the log never frees more entries than the release covers
   * - ``CtrlTwoEpochs_P``
     - with checkpointing on, the closed epochs plus a non-empty open epoch never exceed two
   * - ``CtrlCommitVerified_P``
     - a commit names a verified instruction, with ``csr_ok_i`` and ``vcopy_ok_i`` high
   * - ``CtrlOffReleaseFree_P``
     - with checkpointing off, every verified position with ``csr_ok_i`` high releases, whatever
       ``vcopy_ok_i``
   * - ``CtrlCommitAdvances_P``
     - each commit names a later tag than the previous commit or release (a release with
       checkpointing off counts, so tags cannot wrap around between two commits)
   * - ``CtrlVerifyNext_P``
     - the controller's next verify tag follows the verified stream, also across rewinds, and
       stops at the first tag out of order until the next rewind
   * - ``CtrlOrderEvent_P``
     - the order event is raised exactly for the first verified tag out of order and names the
       expected and the received tag
   * - ``FvNoOrderEvent``
     - the harness's verified stream, with retries, rollbacks, kills and checkpointing switched,
       never raises the order event (harness check, in both tasks)
   * - ``CtrlReleaseVerified_P``, ``CtrlReleaseAtCommit_P``, ``CtrlCommitReleases_P``
     - releases name verified tags only, happen at a commit with the commit tag, and without a
       commit only with checkpointing off. A commit whose release has no log mark is a late one
       and names the newest verified tag.
   * - ``Dr01LoadProgress_P``
     - a device load is read from its device within 12 cycles of its acceptance, while
       verification and the targets keep up (DR-01)

The DR-01 proof runs the whole ``dor_epoch_unit`` with a core that issues device stores, device
loads and register instructions one at a time, a lockstep that sends each match and verifies each
instruction two to six cycles late, and a register fabric that is always ready and answers in one
cycle. Checkpointing is on or off for the whole run. In the simulator the same bound applies only
while no instruction has waited more than six cycles for verification, ``csr_ok_i`` and
``vcopy_ok_i`` are high (the proof ties both high), no kill or rewind is seen, every target is ready and no other load or AHB transfer is outstanding.
The count restarts whenever one of these fails. With a bound of 8 the proof finds a wait of 8
cycles (a load behind a device store whose epoch must first close and commit), so 12 leaves four
cycles of margin for the match and verification spread.

Results
-------

The store-buffer proof is complete. It is a k-induction (``mode prove``) with ``smtbmc`` and
Bitwuzla at a depth of 4, so every ``Sb*`` property holds in every reachable state, not only in
the first cycles. The induction needs the invariants ``SbCountBounded_P`` to ``SbEntryIntact_P``
above, which tie the buffer to the reference FIFO, and three of the harness itself that tie the
reference and the buffer to the core model (``CoreOrdered_P``, ``EntryInFlight_P`` and
``CommitTag_P`` in ``fv_sb.sv``):

- the verify, retire and issue tags are in that order, at most 16 tags past the last release,
  with at most three instructions in flight;
- every unreleased entry has a tag between the last release and the issue tag, it is marked
  retired exactly when its tag is below the retire tag, and the core still knows an unretired
  one as a store;
- the buffer's committed tag (``commit_tag_q``) is the tag of the last release, or the tag just
  before the reset tag if nothing was released yet.

The committed tag, the output stage's valid bit and the lookup registers are triplicated
(``dor_tmr_reg``), and the proofs read the three copies unchanged. Copies that disagree can only
come from an upset, which the proofs do not model, so every triplicated register asserts under
``FORMAL`` that its three copies agree. The proofs prove that assertion with the rest, and the
induction uses it to rule out states that no run reaches. It joins every epoch proof, so the
controller and log tasks each count 19 copy-agreement assertions besides their own, 13 of the
controller and 6 of the log (its four pointers and the valid bits of its two error events).

The drain stage compares tags modulo the tag space, so the compare alone would see a released
store as early once later releases had moved the committed tag half the tag space (512 tags
shipped, 32 in the proof) past it. An earlier version of the harness assumed that no release
ever did so. Each entry now keeps a commit-check flag (*Epoch unit*, "Store buffer"), and the
harness gives releases of any verified tag while drains are refused for as long as the solver
likes. ``SbEntryCommitted_P`` and ``SbMarkReleased_P`` prove that the drain never finds a good
released store early, so the bound that the assumption stood for is now a proved property.
The epoch unit test ``epoch_sb_wait_on`` runs the case with the shipped sizes.

``SbEntryIntact_P`` holds only while nothing corrupts the buffer, so the unit tests that
inject faults would break it. The checker takes a parameter (``CheckIntact``) that only the
proof sets, and ``SbEntrySame_P`` compares only intact entries for the same reason. The harness
invariants need the core model and are not bound into the unit tests either.

The other two proofs are bounded model checks from reset with ``smtbmc`` and Bitwuzla. A depth
of N means that no property fails in the first N cycles after reset. The epoch proof runs as two
tasks of ``epoch.sby``, one with the controller properties (``ctrl``) and one with the log
properties (``log``). Both read the whole harness, but each solver call only has to refute its
own properties. After the triplication the proof with all fourteen properties took 18 min 57 s,
and the two tasks 4 min 21 s and 3 min 3 s, which run side by side. The run times below are
wall-clock times of single runs on the shared eight-core machine at a load average of 55 to 70
(see the run times at the end of this chapter).

.. list-table::
   :header-rows: 1

   * - Proof
     - Units
     - Properties
     - Kind
     - Depth
     - Run time
   * - ``formal/epoch/sb.sby``
     - ``dor_store_buffer``
     - ``Sb*``
     - complete, k-induction
     - 4
     - 16 min 5 s
   * - ``formal/epoch/epoch.sby``, task ``ctrl``
     - ``dor_epoch_ctrl``, ``dor_io_log``
     - ``Ctrl*``
     - bounded
     - 16
     - 4 min 21 s
   * - ``formal/epoch/epoch.sby``, task ``log``
     - ``dor_epoch_ctrl``, ``dor_io_log``
     - ``Log*``
     - bounded
     - 16
     - 3 min 3 s
   * - ``formal/epoch/dr01.sby``
     - ``dor_epoch_unit``
     - ``Dr01LoadProgress_P``
     - bounded
     - 24
     - 6 min 33 s

We tried the epoch harness again after the control registers were triplicated. A k-induction
at depth 8 fails within half a minute on ``LogReplayActive_P``, and with the log properties
removed on ``CtrlCommitAdvances_P``, as before. A first set of invariants over the closed epochs
(each epoch's last tag at or after its first, the second epoch starting right after the first,
the open epoch right after the newest closed one, and every closed or open epoch after the last
commit) was not inductive at depth 8 either. Its induction step fails on the order of the first
closed epoch and on the open epoch being after the last commit. We think these states are
unreachable, but the invariants would also have to bound how far the epoch tags lie from the
core model's tags, because ``tag_ge`` compares modulo the tag space. We did not get further in
the time we had, so the epoch proof stays bounded at 16 cycles.

The epoch and DR-01 proofs are not complete. ``abc pdr`` ran for fifteen minutes on each of the
three harnesses without converging (it stopped at frame 8 on the epoch harness, frame 14 on the
DR-01 harness and frame 9 on the store buffer). A k-induction of the epoch harness at depth 6,
with the log properties left out, first failed on ``CtrlReleaseVerified_P``. It got past that
property once ``CtrlVerifyNext_P`` was added, and then failed on ``CtrlCommitAdvances_P``, which
would need invariants over the tags of the closed epochs. A complete proof of these two
harnesses needs invariants that tie the log's head, verify, replay and tail pointers and the
controller's epoch counts and marks to the reference list and the core model, in the way the
store-buffer proof does, and those are not written yet. Their depths are what fits the run
time, and the last steps take the longest. The DR-01 proof reaches the longest wait it found
(8 cycles) well within its 24 cycles.

Forwarding lookups are left out of the store-buffer proof because they change no entry when
nothing is corrupted. The store buffer gets releases of any verified tag rather than those of
the epoch controller, so its proof covers every release pattern the controller can produce. In
the epoch proof, the store-buffer free count is a free input. The rule that no store leaves
before its epoch commits is thus complete on the store-buffer side (``SbDrainReleased_P``) and
bounded on the controller side (``CtrlReleaseAtCommit_P``). Actuator writes that leave the buffer
as device stores fall under the same properties, but no proof follows them from the router to
the actuator unit.

The checkers run bound into all 27 epoch unit tests and hold there
(``make test TESTS="epoch_random epoch_mix epoch_stress"`` and the rest of the epoch tests).

TCM
---

The TCM proof checks the rule of design review DR-07 on an 8-word ``dor_tcm`` (two data macros
of 4 rows, four check macros of 2 rows, a 2-bit scrub period). A plain array stands in for the
SRAM wrapper and starts from unconstrained contents, so the clearing after reset is part of the
proof. The load, fetch, drain and APB ports are free apart from the port rules (reads on the read
ports, drain and APB requests held until granted), and so are the scrub period and fault
injection.

The harness watches one word, chosen freely at reset and then held. It keeps a reference value of
that word, zero after clearing, and merges every granted drain or APB write into it in grant
order. Every read of the word that is granted at a port must return the reference value of its
grant cycle, two cycles later, with ``ecc_err`` low. This covers both halves of the rule. A
correction rewrite that landed on a write granted after its read would show up as an old value
at the next read, and a read granted behind a write, including a sub-word store that is still in
its write-back, must return that write.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - ``a_dr07_read_sees_writes``
     - a read of the watched word returns every write granted before it, corrected
   * - ``a_one_grant``
     - at most one port is granted per cycle, so grant order is well defined
   * - ``a_idle_while_clearing``
     - no port is ready before ``init_done_o``
   * - ``a_clear_cycles``
     - clearing takes exactly 4 cycles at this size

Three reductions keep the solver on the control logic:

- Write data bytes are 0x00 or 0xFF, one free bit per byte. The code is linear, so whether a
  read finds a single error, and therefore every rewrite decision, depends on the flipped bit and
  not on the data. Two values per byte still tell any two writes apart.
- The encoder and decoder are replaced by stand-ins (``fv_secded_enc.sv``, ``fv_secded_dec.sv``)
  that take the majority of each byte and compute the check bits from the four byte values. With the
  shipped code the solver had to show again at every step that the decoder undoes the encoder
  through the memory, which is parity reasoning that SAT solvers handle badly. With narrowed
  data but the shipped code, the check still slowed to about a minute a step past step 10.
- At most one flip is injected per run, so the watched word never holds more than one bad bit.
  Double errors and poisoned write-backs are left to the unit tests.

A second proof, ``codec.sby``, ties the stand-ins to the RTL. For all 16 spread words and each of
the 39 single flips or no flip, the shipped ``dor_secded_enc`` gives the stand-in's check bits,
and ``dor_secded_dec`` gives the same corrected data and single-error flag as the stand-in, with
no double-error flag. It is a complete check of every case.

.. list-table::
   :header-rows: 1

   * - Proof
     - Kind
     - Depth
     - Run time
   * - ``formal/tcm/codec.sby``
     - complete (combinational)
     - all inputs
     - 3 s
   * - ``formal/tcm/tcm.sby``
     - bounded, ``abc bmc3``
     - 18 steps
     - 2 min

The depth counts clock cycles from reset. Cycle 0 is reset, cycles 1 to 4 clear the array and
the first request can be granted in cycle 5, which leaves thirteen cycles of traffic. The shortest
DR-07 race needs about seven (a write that carries the flip, a read, a whole-word store granted
before the rewrite and a second read). To check that the property bites, we ran the proof on
copies of ``dor_tcm`` changed in the work folder. Without the rewrite drop it fails at step 11,
without the hold of a whole-word write behind a read-modify-write at step 10, and without the
forward from the write-back register at step 8.

The proof is bounded, not complete. ``abc pdr`` ran for about four minutes at frame 8 without
converging. k-induction to a depth of 12, tried before the reductions, failed its induction step,
as expected without helper invariants that tie the memory contents to the reference value. Each
further step about triples the run time (step 16 alone took 20 s and step 17 about 70 s), so the
proof stops at 18 steps. On the loaded machine the proof ran into its former 10-minute
``timeout`` during step 17, because the last steps slow down far more than the early ones. Every
proof now has a ``timeout`` of 30 minutes, the limit the residue proofs already had, which still
turns a proof that slows down after a change into a failure rather than a hang. The TCM proof
has 60 minutes. It needs about 8.5 minutes of processor time, but in ``.ci/run`` it shares the
machine with the tests and the coverage builds, and a rehearsal with a second copy of the run
beside it reached the 30-minute limit.

Residue proofs
--------------

``formal/residue`` holds the 8-bit residue proofs of the core's arithmetic units. The harnesses
and what they check are described in the residue chapter. Every task is a complete proof by
k-induction with ``smtbmc`` and Bitwuzla, and each runs as its own ``sby`` task, so
``make -j3 formal`` runs them side by side.

The multiplier proof used to be one task at depth 2, and it spent most of its time in the
induction step. The hard part for the solver is to show that the mod-3 residues of the two
product halves add up to the residue predicted from the operands. In the induction step it has
to do so for a stage that was just loaded and, we think, also for one held over from an earlier
cycle, which it cannot see is the same. We now split the proof in two levels. The task
``mul_stage`` proves three lemmas on the second stage of the fault-free instance (``StageForm``,
``StageResidues`` and ``StagePartials``): whenever ``valid_o`` is high, the flags, the operand
residues and the two partial products are those that EX forms from the operands the harness
captured. The partial products are written as the signed products of the captured ``a`` with the
low and the high half of ``b``. The other tasks read the harness with ``FV_LEMMAS_ASSUMED``
defined, which turns the lemmas into assumptions, and then close at depth 1, because each
property is a function of a stage state that the lemmas pin down. This is sound because
``mul_stage`` proves the lemmas in every reachable state without assuming any of the result
properties. A change to the stage registers of ``dor_mul`` shows up as a failed lemma in
``mul_stage`` and may need the lemmas to be rewritten.

The multiplier and divider harnesses assume that the fault-free instance gets a legal code, one
of even parity. Their flipped instance takes one flip drawn from a single one-hot mask over both
operand words and the three-bit code, so ``OperandFlipFlagged`` also covers a bad code bit.
``StageForm`` states that the captured code has even parity, because the depth-1 tasks would
otherwise start from a stage holding an odd code, which the unit rightly flags.

The divider keeps its depth of 10, which is longer than one division at this width, and is only
split by property. The operand flips and the check that the two instances run in step need just
a few seconds on their own, and the flip before the fix-up is combinational.

Each task removes the assertions of the other tasks with ``chformal`` and then checks the number
of assertions left (and of assumptions in the lemma tasks), so a renamed property fails the task
instead of dropping out of the proof.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Depth
   * - ``mul_stage``
     - the three stage lemmas, ``OperandFlipFlagged``
     - 2
   * - ``mul_value``
     - ``ResultValue``
     - 1, lemmas assumed
   * - ``mul_residue``
     - ``NoFalseFlag``, ``ResultResidue``, ``ResultFlipFlagged``
     - 1, lemmas assumed
   * - ``mul_half``
     - ``HalfFlipFlagged``
     - 1, lemmas assumed but not needed
   * - ``div_clean``
     - ``NoFalseFlag``, ``ResultValue``, ``ResultResidue``, ``ResultFlipFlagged``
     - 10
   * - ``div_flip``
     - ``OperandFlipFlagged``, ``LockstepControl``
     - 10
   * - ``div_part``
     - ``PartFlipFlagged``
     - 1

To check that the split proofs still bite, we ran them on copies of ``dor_mul`` changed in a work
folder. With ``product_neg`` wrong for a zero operand (mutant M18 of the planted bugs),
``mul_stage`` fails on ``StageForm``. With the product sign check taken from bit 6 of the high
half instead of bit 7, ``mul_residue`` fails on ``NoFalseFlag``.

We also tried other solvers on ``HalfFlipFlagged`` alone, which is combinational and holds
the same residue identity. Yices and Boolector had not finished after ten minutes where
Bitwuzla took about five, and ``abc pdr`` ran into a fifteen-minute limit.

Run times
---------

The table lists every proof with the times we measured on this branch. They are wall-clock
times on the shared eight-core machine at a load average of 55 to 70, so an idle machine will
be several times faster. Each proof ran alone or beside one other, with ``nice``, and a proof
split into tasks ran its tasks with ``make -j3`` (``-j2`` for the epoch tasks). The times before
the change are from the same machine on the same day, the multiplier's and divider's from this
branch before the split and the epoch proof's from the merged RTL before the split.

.. list-table::
   :header-rows: 1

   * - Proof
     - Kind
     - Depth
     - Before
     - After
   * - residue ``alu``
     - complete
     - 1
     - unchanged
     - 2 min 3 s
   * - residue ``shift``, ``add``
     - complete
     - 1
     - unchanged
     - 16 s, 27 s
   * - residue multiplier (4 tasks)
     - complete
     - 2 and 1
     - 13 min 18 s
     - 3 min 31 s
   * - residue divider (3 tasks)
     - complete
     - 10 and 1
     - 3 min 56 s
     - 2 min 35 s
   * - ``formal/epoch/sb.sby``
     - complete, k-induction
     - 4
     - 5 min 11 s
     - 16 min 5 s
   * - ``formal/epoch/epoch.sby`` (2 tasks)
     - bounded
     - 16
     - 18 min 57 s
     - 5 min 16 s
   * - ``formal/epoch/dr01.sby``
     - bounded
     - 24
     - unchanged
     - 6 min 33 s
   * - ``formal/tcm/codec.sby``
     - complete (combinational)
     - all inputs
     - unchanged
     - 4 s
   * - ``formal/tcm/tcm.sby``
     - bounded
     - 18
     - timed out at 10 min
     - 9 min 43 s

The store-buffer proof's time in the last column is from the change that added the
commit-check flags and dropped the release assumption. It ran beside the ``ctrl`` task of the
epoch proof (9 min 18 s), two simulations and a Verilator build, at a load average of about 60,
and used 3 min 50 s of processor time. The other rows are from before that change.

The TCM proof is unchanged apart from its timeout. Its run that timed out had reached step 17
of 18. The next run, at a slightly lower load, passed 17 s before the old limit.
``make -j2 formal`` in ``formal/residue`` ran all ten residue tasks in 8 min 49 s, and all of
them passed.

Before the split, the multiplier proof spent 4 min on its base case and 13 min on its induction
step, which run in parallel. Its longest task is now ``mul_half`` (3 min 14 s), whose single
induction step holds the whole residue identity of the product. The longest divider task is
``div_clean`` (2 min 33 s), whose base case has to run through a whole division.

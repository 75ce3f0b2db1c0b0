Functional units and residue checking
=====================================

Every register value in the core is a 34-bit word, the 32-bit value and its
residue modulo 3 in two bits. The codes 0, 1 and 2 are residues and 11 is
illegal. Each functional unit computes its result and, beside it, predicts the
residue the result must have from the residues of its operands. The unit then
folds the actual result to its residue and compares the two. A difference sets
the unit's ``err_o``, which the pipeline turns into a retry.

The residue that leaves a unit with its result is the predicted one, not the
one folded from the result. A result that is correct carries a residue that
matches it. A result that is wrong, whether the fault struck inside the unit
and was flagged or struck later on its way to the register file, carries a
residue that does not match, so the check on the next read of that register
flags it again.

Every unit also checks the stored residue of each operand it reads
(``dor_res_check``). This catches a flipped register even where the unit's own
relation cannot see it, for example a flipped multiplier operand when the
other operand is a multiple of 3.

All modules take the data width ``W`` as a parameter. The core uses 32 and the
formal harness uses 8. ``W`` must be even, because the relations below rely on
2^W being 1 modulo 3.

Modules
-------

======================  ===============================================================
Module                  Contents
======================  ===============================================================
``dor_res_pkg``         two-bit residue add, subtract, negate and multiply
``dor_res_gen``         residue of a value, summing base-4 digits in a tree
``dor_res_check``       stored-residue check of an operand word
``dor_res_addsub``      adder or subtractor with its prediction and relation check
``dor_res_add``         address and next-PC adder with operand checks
``dor_alu``             ALU: adder, subtractor, logic, compares, SLT, pass-through
``dor_res_logic_chk``   prediction and check of the three logic forms
``dor_shifter``         barrel shifter that keeps the shifted-out bits
``dor_res_shift_chk``   prediction and check of a shift
``dor_mul``             two-stage multiplier
``dor_res_mul_chk``     prediction and check of the full product
``dor_div``             radix-4 divider with sign fix-up
``dor_res_div_chk``     magnitude relation and quotient digit-sum check
======================  ===============================================================

The ``dor_res_*_chk`` modules take the operand residues and the unit's result
values and return the predicted residues and an error. The formal harness
instantiates them on their own and feeds them flipped values.

Residue arithmetic
------------------

Because 4 is 1 modulo 3, the residue of a value is the sum of its base-4
digits modulo 3. ``dor_res_gen`` reduces each digit (3 becomes 0) and adds the
digits in a balanced tree of two-bit modulo-3 adders, four levels for 32 bits.
Negation swaps the two residue bits (1 becomes 2 and 2 becomes 1). Multiplying
by 2 is the same as negating. The residue of 2^k is 1 for even k and 2 for odd
k, and 2^W and 2^(2W) are both 1.

In the examples below ``res(x)`` is the residue of ``x`` and all values are
32-bit.

Adder and subtractor
--------------------

An addition ``a + b`` gives a 32-bit sum and a carry-out c, with
``a + b = sum + c 2^32``. Since 2^32 is 1, the unit checks
``res(a) + res(b) = res(sum) + c``. A subtraction is computed as
``a + ~b + 1``, and ``res(~b) = -res(b)`` because 2^32 - 1 is 0 modulo 3, so
the unit checks ``res(a) - res(b) + 1 = res(diff) + c``.

For example, 0xFFFF_FFFF + 2 gives 1 with carry 1. The operand residues are 0
and 2, the sum's residue is 1, and 0 + 2 = 1 + 1. For 5 - 7 the result is
0xFFFF_FFFE with no carry, and 2 - 1 + 1 = 2 = res(0xFFFF_FFFE).

``dor_alu`` runs the adder and the subtractor on every operation. The compare
outputs and SLT/SLTU come from the subtractor: ``eq`` when the difference is
zero, ``ltu`` when there is no carry-out, and ``lt`` from the sign of the
difference or, when the operand signs differ, from the sign of ``a``. SLT and
SLTU return 0 or 1 with that value as its residue. ``dor_res_add`` is the same
adder for load and store addresses and the next PC. An immediate or PC operand
is given its residue by ``dor_res_gen`` in the pipeline.

Every checked result carries its own correct residue, so a fault that makes the
result select pick another operation (XOR in place of OR, say) would pass every
residue check. The operation codes of ``alu_op_e`` therefore have even parity
(ADD is 0000, SUB 0011, XOR 0101 and so on), and the ALU flags any code of odd
parity. A single stuck or flipped bit of ``op_i``, or of the operation field in
the EX stage register, then raises ``err_o``.

Logic operations
----------------

The ALU forms ``x = a ^ b``, ``n = a & b`` and ``o = a | b`` for every
operation and checks two identities::

  res(a) + res(b) = res(x) + 2 res(n)
  res(o)          = res(x) + res(n)

They hold because a + b = (a ^ b) + 2 (a & b) and a | b = (a ^ b) + (a & b).
A fault in any one of the three forms breaks at least one of them. For
a = 12 and b = 10, x = 6, n = 8 and o = 14, with residues 0, 1, 0, 2 and 2.
Then 0 + 1 = 0 + 2 x 2 (mod 3) and 2 = 0 + 2.

Shifter
-------

The shifter also produces the bits that fall off the end of the word. For a
left shift by s, ``{out, result} = a << s`` as a 64-bit value, so
``res(a) 2^s = res(result) + res(out)``. For a right shift, the unit shifts
``{a, 32'b0}`` right by s, so ``{result, out} = a 2^(32-s)``, and the same
identity holds with 2^(32-s), which has the same residue as 2^s because 32 is
even. Here ``out`` holds the shifted-out bits at the top of its word.

An arithmetic right shift of a negative value also brings in s sign bits, a
fill of 2^32 - 2^(32-s), whose residue is ``1 - res(2^s)``. The unit adds it to
the prediction. Without this term a fault-free ``srai`` of a negative value
would be flagged (design review DR-06).

For example, ``sra`` of -7 (0xFFFF_FFF9, residue 0) by 1 gives -4 (0xFFFF_FFFC,
residue 0) and shifts out 0x8000_0000 (residue 2). With res(2^1) = 2 the
prediction is 0 x 2 - 2 + (1 - 2) = -3 = 0, which matches. For a left shift of
0xC000_0001 (residue 1) by 3, the result is 8 and the shifted-out bits are 6.
Here 1 x 8 is 2 modulo 3, and res(8) + res(6) = 2 + 0.

A single right shifter serves all three shifts. A left shift runs on the
bit-reversed operand and reverses both halves of the output. The shift amount
has no residue of its own. A flip in it is caught by the operand check of
``rs2`` in the pipeline, or, for an immediate, not at all.

As in the ALU, each shift result carries a residue that is correct for its own
operation, so a fault that turns SRA into SRL would pass the relation. The codes
of ``shift_op_e`` therefore carry an even-parity bit above the two bits that
pick the shift (SLL is 000, SRL 101 and SRA 110), and the shifter flags any code
of odd parity. The fourth even code, 011, is never decoded and shifts right
without a sign fill, and it needs two bad bits.

Multiplier
----------

The multiplier always forms the full 64-bit product, whichever half the
instruction returns, and checks ``res(hi) + res(lo)`` against the residue of
the product predicted from the operands. A signed operand is its unsigned
pattern minus 2^32 when negative, and a negative product is stored as the
product plus 2^64. Both powers are 1 modulo 3, so::

  res(hi) + res(lo) = (res(a) - sa) (res(b) - sb) + p

where sa is 1 for a negative signed a (MULH, MULHSU), sb is 1 for a negative
signed b (MULH only), and p is 1 when the signed product is negative, that is
when exactly one operand is negative and neither is zero. MUL treats both
operands as unsigned, since its low half does not depend on the signs. The
returned half's residue is the prediction minus the other half's residue.

For example, MULH of -1 and 3 gives the product 0xFFFF_FFFF_FFFF_FFFD, so hi
is 0xFFFF_FFFF (residue 0) and lo is 0xFFFF_FFFD (residue 1). The prediction
is (0 - 1)(0 - 0) + 1 = 1, which matches 0 + 1.

The multiplier has two stages. In EX it forms two signed partial products, a
times the low 16 bits of b and a times the sign-extended high half, and
registers them with the operand residues and sign bits. In MEM it adds them
into the product and runs the check, so ``valid_o``, ``result_o`` and ``err_o``
come one cycle after ``valid_i``.

The relation cannot see two kinds of fault, so MEM runs further checks, all of
which raise ``err_o``:

* A fault on the form or sign flags (``high_half_q``, ``a_neg_q``, ``b_neg_q``)
  gives another form's product, and the relation predicts that product's
  residue just as well. The operation and the operand sign bits are therefore
  registered a second time, decoded again in MEM and compared with the flags.
  The returned value takes its half from ``high_half_q`` and its residue from
  the second copy, so a fault on the select after the flop leaves a residue
  that does not match.
* A fault that moves a partial product or the product across zero changes the
  number of times the hardware wraps by 2^64. The wrap is 1 modulo 3 and an
  error of -2^k with k even is -1, so the two cancel. For example, a stuck
  node that adds -2^30 to the product 0 yields 2^64 - 2^30, whose residue is 0
  like the correct one. The sign bit of the low partial product must equal
  ``a_neg`` and (b mod 2^16 not 0), and for MULH and MULHSU, whose products fit
  in 64 signed bits, bit 63 of the product must equal p. An unsigned product
  can fill all 64 bits, so its top bit is not checked.
* A fault on the operation code itself gives another form in both copies, and
  the two agree. The multiply codes of ``mul_op_e`` therefore have even parity,
  with a parity bit above ``funct3[1:0]`` (MUL is 000, MULH 101, MULHSU 110 and
  MULHU 011), and MEM flags the registered copy when its parity is odd. A single
  stuck or flipped bit of ``op_i``, of the operation field in the EX stage
  register or of the copy raises ``err_o``.

=============  =========  ================================================================
Port           Direction  Meaning
=============  =========  ================================================================
``valid_i``    in         a multiply is in EX and enters the unit at the clock edge
``op_i``       in         MUL, MULH, MULHSU or MULHU, with even parity
``a_i, b_i``   in         operand words with residues
``flush_i``    in         drop the operation in the second stage
``hold_i``     in         keep the second stage as it is (MEM is stalled)
``valid_o``    out        result in MEM
``result_o``   out        result word with its predicted residue
``err_o``      out        residue error, only with ``valid_o``
=============  =========  ================================================================

``flush_i`` wins over ``hold_i``.

Divider
-------

The divider works on the magnitudes of n and d. It runs a restoring radix-4
recurrence, two quotient bits per cycle from three parallel compares of the
partial remainder against d, 2d and 3d, and sets the signs afterwards. For a
negative operand x the magnitude is 2^32 - x, with residue ``1 - res(x)``, so
the magnitude residues are predicted from the operand residues and a fault in
the input negation is caught as well. The checks are:

* ``res(q) res(d) + res(r) = res(n)`` on the magnitudes before the fix-up.
* The residue of q summed from its radix-4 digits, each of weight 1 modulo 3,
  equals ``res(q)``. A flip in the quotient is invisible to the first check
  when d is a multiple of 3, because then res(d) is 0 (design review DR-10).
* The remainder is below the divisor (d not zero). A digit picked wrongly
  leaves q and r consistent with each other, so the residues cannot see it,
  but it leaves the remainder out of range.
* The fix-up result matches its predicted residue. A negation is ``~x + 1``,
  whose residue is ``1 - res(x) - c``, with the carry-out c set only when x is 0.
* The form and sign flags captured at the start (``want_remainder_q``,
  ``quotient_neg_q``, ``remainder_neg_q``, ``div_zero_q``, ``overflow_q``)
  equal a second copy, decoded in the fix-up cycle from the stored operation,
  the sign bits of n and d and the divisor register. The fix-up value is
  selected by the flags and its predicted residue by the second copy, so a
  wrong selection also leaves a residue mismatch. The stored operation is
  one-hot and must have exactly one bit set. A plain copy of the two op bits
  would be merged by synthesis with ``want_remainder_q``, which has the same
  input.
* The divisor register matches the magnitude residue predicted at the start,
  and 3d has residue 0. A stuck upper bit of d can otherwise give q = 0 and
  r = n, which satisfy the relation and the range check.

DIV negates the quotient when the signs differ, and REM gives the remainder
the sign of the dividend. Division by zero and signed overflow are chosen
explicitly at the fix-up, each with a fixed residue:

=====================================  ===============  =======  ===============  =======
Case                                   DIV, DIVU        Residue  REM, REMU        Residue
=====================================  ===============  =======  ===============  =======
d = 0                                  0xFFFF_FFFF      0        n                res(n)
n = -2^31, d = -1 (DIV and REM only)   0x8000_0000      2        0                0
=====================================  ===============  =======  ===============  =======

In both cases the recurrence still runs and the magnitude checks still apply
(0xFFFF_FFFF x 0 + n = n, and 2^31 x 1 + 0 = 2^31).

For example, DIV of -7 by 2 divides 7 by 2, giving q = 3 and r = 1. The
predicted magnitude residues are 1 - 0 = 1 for n and 2 for d, and
0 x 2 + 1 = 1. The only nonzero digit is 3, whose sum is 0 = res(3). The
quotient is negated to 0xFFFF_FFFD with residue 1 - 0 - 0 = 1, and REM would
return -1 (0xFFFF_FFFF) with residue 1 - 1 - 0 = 0.

The divide codes of ``div_op_e`` carry the same parity bit (DIV 000, DIVU 101,
REM 110, REMU 011). The divider checks it in the cycle of ``start_i`` and keeps
the outcome with the operand checks, so a code with one bad bit ends in
``err_o`` with ``done_o``. The one-hot copy of the operation that the fix-up
decodes again is indexed by ``funct3[1:0]`` alone.

A division occupies 20 cycles: the cycle of ``start_i``, in which the
operands and their magnitudes are captured, one setup cycle that forms 3d, 16
iterations, the fix-up cycle and the cycle of ``done_o``. ``flush_i`` returns
the unit to idle in any cycle, and nothing is reported for an aborted
division.

A cycle counter runs beside the state machine. It is loaded with 19 when
``start_i`` finds it at zero and counts down, and ``done_o`` is raised when it
reaches 1 or when the state machine reaches its done state. Unless both happen
in the same cycle, ``err_o`` is raised with ``done_o``, and both return to idle.
A stuck state or step-count bit then ends in a flagged result that is retried,
where it would otherwise have stalled the pipeline.

=============  =========  ================================================================
Port           Direction  Meaning
=============  =========  ================================================================
``start_i``    in         start a division, only while idle (not busy and not done)
``op_i``       in         DIV, DIVU, REM or REMU with even parity, sampled with ``start_i``
``a_i, b_i``   in         dividend and divisor words, sampled with ``start_i``
``flush_i``    in         abort, back to idle
``busy_o``     out        from the cycle after ``start_i`` until the cycle before ``done_o``
``done_o``     out        one-cycle pulse with the result
``result_o``   out        result word with its predicted residue, valid with ``done_o``
``err_o``      out        residue error, only with ``done_o``
=============  =========  ================================================================

Timing
------

Each unit was synthesized alone at W = 32 for SG13G2 at the slow corner
(1.08 V, 125 C) with a 15.625 ns clock and a layout estimate of the wires.
The combinational units were given 3 ns of input delay and 4 ns of output
delay, which leaves room for the bypass multiplexers in front and the result
multiplexer behind. The multiplier and divider were given 5 ns and 4 ns.
Every unit met the clock.

=================  =====  =========  ======================================
Unit               Cells  Registers  Longest path
=================  =====  =========  ======================================
``dor_alu``        1341   0          ``a_i`` to ``err_o``
``dor_shifter``    827    0          ``op_i`` to ``err_o``
``dor_mul``        5408   107        ``b_i`` to the partial-product register
``dor_div``        2653   218        fix-up cycle into ``err_q``
=================  =====  =========  ======================================

Synthesis trades spare time for area, so the slack it reports is small. Its
estimate for a build for speed was between 3.3 ns (multiplier) and 7.8 ns
(divider) of spare time. In the ALU and the shifter the longest path ends at
``err_o``, because the residue compare comes after the datapath.

Formal proof
------------

The proofs in ``formal/residue`` run the units at W = 8 under SymbiYosys
(``make formal-residue``, or ``make formal`` in that folder). Each harness
feeds a fault-free instance with free operands whose residues it computes
with its own ``%`` operator, and compares the result with the RISC-V
definition. Flips are free one-hot masks. A harness checks:

* no fault-free operation is flagged, for every op and every operand pair,
  signed forms included, and the result and its residue are correct;
* a flip of any single bit of either operand word (value or residue) is
  flagged by the unit;
* a flip of any single bit of the result word is flagged by ``dor_res_check``,
  which is the check it meets at its next read;
* a flip of one bit of an internal value fed to the unit's ``_chk`` module is
  flagged: any of the three logic forms, the shift result or the shifted-out
  bits, either product half, and the quotient or remainder magnitude before
  the fix-up;
* a flip of any single bit of the ALU's or the shifter's operation code is
  flagged, and so is a flip of one bit of the multiplier's or the divider's
  code, which the harness draws from the same one-hot mask as the operand flips.

=========  =================  ==========================  =================
Harness    Unit               Method                      Run time
=========  =================  ==========================  =================
fv_alu     ``dor_alu``        k-induction, depth 1        about 2 minutes
fv_shift   ``dor_shifter``    k-induction, depth 1        about 16 s
fv_add     ``dor_res_add``    k-induction, depth 1        about 27 s
fv_mul     ``dor_mul``        k-induction, four tasks     about 3.5 minutes
fv_div     ``dor_div``        k-induction, three tasks    about 2.5 minutes
=========  =================  ==========================  =================

All five are complete proofs (base case and induction step both pass), not
bounded ones, and the engine is smtbmc with bitwuzla. The run times were taken
with ``make formal`` on a loaded machine, and the *Formal proofs* chapter gives how the
multiplier and divider proofs are split into tasks. The combinational units
have no state. The multiplier harness runs the clean and the flipped
instance side by side and keeps its own copy of the operands in the second
stage. The divider needs an induction depth longer than one division, which
occupies 8 cycles at W = 8, so that every trace the step looks at which ends
in ``done_o`` contains the start of that division. Reset is held in the
first cycle of the base case.

Each property is also written as concurrent SVA in the same harness files,
and ``tb_fv`` runs all five harnesses in the simulator over every 8-bit
operand pair (random operands for the divider) with random ops, flips, holds,
flushes and restarts.

Simulation tests
----------------

``tb_arith`` runs every unit at 32 bits and compares each result with a
reference written from the RISC-V definitions. The operands are random and
corner values (0, 1, -1, the smallest integer, multiples of 3, divisors that
are multiples of 3, zero divisors and the overflow case). Every fault-free
operation must leave ``err_o`` low, and every planted flip must be flagged:
one bit of an operand word, one bit of the result word (through
``dor_res_check``), one bit of the shifter's operation code, and, in the
divider, one bit of the quotient or remainder register in the fix-up cycle. The multiplier test then inverts one form or sign
flag in MEM for 400 operations. In the divider test a tenth of the divisions
get an inverted form or sign flag or a flipped divisor bit in the fix-up cycle,
and another tenth have the step count held at zero, so that the cycle counter
must end them. The multiplier and divider are also reset in
mid-operation, with a new operation in the first cycle after the reset.

=================  =============================================================
Test               Contents
=================  =============================================================
``arith_alu``      every ALU op and the compares, 20,000 operand pairs
``arith_shift``    the three shifts over every shift amount, code flips
``arith_add``      address adder, add and subtract
``arith_mul``      four ops with random valid, hold, flush and reset
``arith_div``      four ops, 10,000 divisions, flushes and resets mid-division
``arith_fv_sim``   the proof harnesses as SVA, 2^21 cycles at 8 bits
=================  =============================================================

Limits
------

The residue code protects values, not decisions. The compare outputs, the
SLT result bit and the shift amount are not covered by a residue. A fault
that moves the divider's recurrence to a different but self-consistent path
is covered only by the remainder range check. The parity of the operation
codes sees one bad bit, and two bad bits of a code give another legal form with
a matching residue.

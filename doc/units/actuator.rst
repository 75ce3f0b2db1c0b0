Actuator output unit
====================

The actuator unit (``dor_actuator_unit``, device block ACTUATOR at offset
0x5000) turns software commands into reaction-wheel frames and magnetorquer PWM.
Software writes commands and duties into staging registers and then writes
``RELEASE``. At that moment every staged value passes its slew and magnitude
limits into an applied register, each wheel sends one frame with its applied
command and each torquer takes its applied duty at the start of its next PWM
period. Only released stores of the core can write here, so nothing reaches the
outputs from an epoch that has not been verified.

Every command and duty carries two check bits, one even parity bit per byte,
from the register write to the pins. Each register on that path (the staged
command, the applied value, the torquer's held duty and the wheel
transmitter's frame registers) is also held in three copies with their check
bits, and every copy loads the majority of the three in each cycle it is not
written. A single upset is therefore outvoted before any check reads the
value, and the command that leaves the chip is the one software wrote. The
checks act on the voted value and catch two copies upset alike or a logic
fault. The settings that software writes (limits, bit time, PWM period and
dead time) and the flags that start a frame are triplicated too, and carry no
check bits. Safe mode overrides everything at the pins in the cycle it
arrives.

The large build has four wheels and three torquers, the small build two wheels
and no torquer (``mtq_gate_o`` is then one torquer wide and held low). The unit
runs on the power-on reset only.

Ports
-----

====================  =========  ==============================================
Port                  Direction  Meaning
====================  =========  ==============================================
``clk_i``             in         64 MHz clock
``rst_ni``            in         power-on reset, asynchronous, active low
``reg_req_i``         in         register request, low 12 bits decoded
``reg_rsp_o``         out        response, exactly one cycle after the request
``safe_mode_i``       in         safe mode from the safety manager
``wheel_tx_o``        out        UART TX per wheel, idle high
``wheel_inhibit_o``   out        inhibit per wheel, high in safe mode
``mtq_gate_o``        out        four gates per torquer: bit 0 high side of leg
                                 A, bit 1 low side of leg A, bit 2 high side of
                                 leg B, bit 3 low side of leg B
``err_o``             out        ``err_event_t`` of source ERR_ACT_CHECK
``irq_o``             out        VIC source 3, frame done, one-cycle pulse
``tmr_mismatch_o``    out        copies of a triplicated register differ
                                 (*System blocks*, "Copy mismatch reports")
====================  =========  ==============================================

Staging and release
-------------------

A write to ``CMD`` of a wheel or torquer stores the value with fresh check bits.
Nothing else happens until ``RELEASE`` is written. In the cycle of that write,
every channel checks the parity of its staged and its applied value, limits the
staged value and stores the result with new check bits in its applied register.
Then every wheel is asked to send a frame. Channels whose staged value did not
change are released as well, so each release produces one frame per wheel.
The release pulse that starts the frames is triplicated, so an upset cannot
send a frame that software did not release.

Every write that does not come from a released store (``src`` other than
REG_SRC_DRAIN) is refused with an error response and changes nothing. This
covers the limits and PWM settings as well, because they shape the outputs as
much as the commands do. Reads are allowed from every requester.

Limits
------

Each channel has a magnitude limit ``M`` (0 to 32767 is meaningful) and a slew
limit ``S`` (0 to 65535). With ``p`` the applied value before the release and
``c`` the staged value, the new applied value is

1. ``s = min(max(c, p - S), p + S)``, the slew step, then
2. ``a = min(max(s, -M), M)``, the magnitude clamp.

Slew comes first, so the magnitude limit always holds, even right after ``M``
is lowered. The slew flag of the channel is set when ``s`` differs from ``c``,
the magnitude flag when ``a`` differs from ``s``. Both flags are sticky until
software clears them. For example, with ``p = 900``, ``S = 100``, ``M = 950``
and ``c = -2000``, the applied value is 800 and only the slew flag is set.

Wheel frames
------------

A frame is seven 8N1 characters with a bit time of ``BAUD_DIV`` cycles (reset
64, 1 Mbaud; values below 8 act as 8), sent back to back. At 1 Mbaud a frame
takes 4,480 cycles.

====  ==============================  ==========================================
Byte  Content                         Notes
====  ==============================  ==========================================
0     0xA5                            sync
1     wheel number                    0 to 3
2     command bits 15..8              signed applied command
3     command bits 7..0
4     sequence number                 per wheel, +1 for every frame started
5     CRC bits 15..8                  CRC-16/CCITT (0x1021, initial 0xFFFF, no
                                      reflection, no final XOR) over bytes 1 to 4
6     CRC bits 7..0
====  ==============================  ==========================================

The sequence number starts at 0 after reset and wraps. A release while a frame
of that wheel is in flight is kept, and one more frame follows the current one
with the command applied at its start. Any number of releases during one frame
give one more frame. ``irq_o`` pulses when the last busy wheel finishes its
frames.

Magnetorquer PWM
----------------

Each torquer drives an H-bridge from a signed duty ``d`` with a period of
``PERIOD`` cycles (reset 6,400, 10 kHz). The duty is taken from the applied
register at the start of every period. In the first ``|d|`` cycles of a period,
a positive duty drives leg A high and leg B low, and a negative duty drives leg
B high and leg A low. For the rest of the period both legs are low, with their
low-side gates on. A duty of zero, or a period of zero, turns every gate off.

A gate turns on only after both gates of its leg have been off for
``DEAD_TIME`` cycles (reset 16), and never while the other gate of the leg is
on. Every change of a leg therefore passes through at least ``DEAD_TIME`` cycles
with both gates off, and the high-side on-time of a period is about
``|d| - DEAD_TIME`` cycles.

Check bits
----------

The check bits of the voted value are tested wherever a stored command or duty
is used:

=====================  =================================  ========================
Where                  Tested                             On a mismatch
=====================  =================================  ========================
Limiter, at release    staged value and applied value     applied value set to
                                                          zero with good check bits
Limiter, every cycle   applied value                      applied value set to
                                                          zero, and a zero frame
                                                          sent to the wheel
Wheel, frame start     applied command                    frame waits one cycle for
                                                          the zeroed value
Wheel, byte load       command byte of the frame copy     frame cut at once, line
                       before it enters the shifter       idle for the gap, resent
Torquer, period start  applied duty                       zero taken for the period
Torquer, every cycle   duty held for the period           every gate off until the
                                                          period ends
=====================  =================================  ========================

Each mismatch raises ``err_o`` for one cycle and sets the sticky bit of the
channel in ``CHECK_ERR``. The detail is given below. Mismatches in the same
cycle leave one per cycle, lowest channel first, and none is lost. Two
mismatches of one channel in the same cycle give one event.

========  ============================================================
Detail    Meaning
========  ============================================================
2:0       channel: wheel ``w`` is ``w``, torquer ``m`` is ``4 + m``
8         the applied value failed its check and is now zero
9         a resent frame was cut again and is not sent a third time
========  ============================================================

Because every one of these registers is triplicated, a single upset never fails
a check. A failure needs two copies upset the same way, or a fault in the logic.
A staged value that fails its check makes the command of its channel zero at
every release until software writes ``CMD`` again. It raises one event at the
first such release, and the next one only after that write, to avoid filling
the fault log with one event per control step. An applied value that fails
its check is set to zero in the next cycle, with one event, and a wheel then
gets a zero frame at once. It stays zero until the next release, which starts
again from zero, so the slew limit counts from zero as well. A torquer takes
the zero at its next period start. Until then the duty held for the current
period keeps driving, because it has its own check bits. For example, flipping
bit 9 in two copies of torquer 0's applied duty of 300 gives one event with
detail 0x104, the gates stay as they are until the period ends and then stay
low until the next release. The same flip in one copy changes nothing and
raises nothing.

Transmitter state
~~~~~~~~~~~~~~~~~

An upset in the wheel transmitter changes what the wheel gets without touching
the command. For example, one flipped data bit of the shift register sends a
frame whose CRC the wheel rejects, a flipped start or stop bit makes the wheel
drop the frame for a framing error, and a flipped sequence number sends every
later frame under another number. So all of the transmitter's registers are
held in three copies, 93 bits a copy, and a single upset is outvoted in the
cycle it happens and rewritten at the next edge. Nothing reaches the line, no
frame is cut and no event is raised.

Each copy also carries the parity bits below, and the checks are tested on the
voted value in every cycle. They catch two copies upset the same way or a fault
in the logic, and then cut the frame as described next.

.. list-table::
   :header-rows: 1

   * - Register
     - Check
     - Tested
   * - shift register
     - parity
     - while a frame is sent
   * - CRC register
     - parity
     - until the CRC low byte is in the shift register
   * - frame state: state, byte and bit counters, bit-time counter, gap counter, safe-frame flag
     - one parity bit over all of them
     - always
   * - frame command
     - the command's two check bits
     - when a command byte enters the shift register
   * - sequence number
     - parity
     - always
   * - sequence number of the frame
     - parity, taken at the frame start
     - when its byte enters the shift register
   * - queue flags: pending, resend, frame in flight, frame is a resend
     - none (a separate triplicated register)
     - not tested

A failed check of the shift register, the CRC or the frame state cuts the
frame, as a failed command check does. The line goes high in the next cycle
and stays idle for 32 bit times, the gap of safe mode, so the wheel drops the
stub under its 16-bit-time rule before anything else is sent.

After the gap the cut frame is sent again, built from the applied command
(whose check bits are tested at the start, as for any frame) and under the
sequence number of the cut frame. That number is taken from the counter minus
one with a fresh parity bit, because the frame's own copy of it may be the
register that failed. The wheel thus receives the command it would have
received without the upset, about 32 bit times plus one frame later. Only a
frame in flight is sent again. A failed check while the wheel is idle or in
the gap raises the error and holds the line idle for a whole gap from that
cycle. It sends nothing itself, and a resend or a queued frame waits for the
end of the new gap.

The resend is given up in three cases:

* A release arrives during the cut frame or the gap. The next frame then
  carries the newest command under a new number, as any queued frame does, and
  the cut frame's command is not sent.
* Safe mode arrives. The zero frame follows after the gap, and nothing is sent
  when safe mode ends.
* The resent frame is cut as well. The line goes idle for the gap, the event
  has detail bit 9 set, and the next frame waits for the next release. This
  bounds the traffic of a stuck flop to two cut frames per release.

Note that a cut that lands in the second half of the last stop bit comes after
the wheel has sampled every bit of the frame. The wheel then gets the same
frame twice under the same number, and must take a repeated number as the same
command.

Note also that a cut late in a frame can lose the cut command, because a
release that comes during the gap replaces the resend, and that a cut in the
data bits of the last character leaves the wheel a complete frame with a wrong
CRC. These cases need a voted value to fail, so no single upset leads to them.

The queue flags decide whether a frame starts at all, so they are triplicated
rather than checked. A failed check of such a flag could only drop or send a
frame on a guess, and either guess loses or adds a command. A failed check of
the sequence number cuts nothing: the count goes on from the failed value, so
the wheel sees a gap in the numbers and a correct command.

A failed check of a register that did not matter at that moment, such as the
bit-time counter of an idle wheel, is reported all the same.

Report flags
~~~~~~~~~~~~

The flags that raise ``ERR_ACT_CHECK`` or send a frame carry no check bits, so
they are triplicated as well. A single upset of one of them would otherwise
send a frame that no release asked for, or raise an event that never happened.
``ERR_ACT_CHECK`` is of log class at reset, but software can raise its class to
rollback, and then a false event costs a rollback.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits per copy
     - An upset of a single flop would
   * - limiter flags: applied error, check error, staged value reported, both
       clamp flags (one group per channel)
     - 5
     - send a frame with the applied command, raise the event, report a bad
       staged value twice or never, or set a clamp flag
   * - transmitter report: check error, resend given up, frame done, safe frame
       sent (one group per wheel)
     - 4
     - raise the event or the frame-done interrupt, or skip the zero frame of
       safe mode
   * - torquer check error (one per torquer)
     - 1
     - raise the event
   * - report queue: pending error, applied and abandon marks per channel, the
       event valid bit, the busy state and the frame-done interrupt
     - 27
     - raise the event or the interrupt
   * - ``CLAMP``
     - 16
     - set a clamp flag that software may act on

The event detail and its parity bit stay single. Both are written in every
cycle and read only in a cycle that presents an event. An upset in such a cycle
is caught by the safety manager's parity check on the way into the fault log,
so the entry is logged with the detail-bad flag and nothing else changes. An
upset in any other cycle is overwritten at the next edge unseen.

Stages without a check
~~~~~~~~~~~~~~~~~~~~~~

Every register between the verified store and the pins is triplicated, and the
commands and duties carry their check bits as well. The line of a wheel is
driven from the voted bit 0 of the shift register and the voted state and
safe-frame flag through a few gates, and the torquer gates from the voted gate
flops, so no single flop drives a pin. The only single registers of the unit
are the event detail with its parity bit and the release count.

Safe mode
---------

While ``safe_mode_i`` is high, every ``wheel_inhibit_o`` is high and every gate
is low, both driven straight from the input in the same cycle. A frame in flight
is cut in that cycle and the TX line goes high. The wheel transmitter then holds
the line idle for 32 bit times, so the wheel finishes any cut character and
drops the stub, and sends one frame with command zero and the next sequence
number. Safe mode that arrives during the gap of a cut starts a new gap. A
waiting resend is dropped. Releases are ignored and every applied
value is held at zero, so leaving safe mode does not bring back an old command. The inhibit lines are what meets
the safe-pattern deadline, because a frame alone is longer than 2,000 cycles.

A wheel must drop a partial frame when its line stays idle for 16 bit times.

Reset
-----

The power-on reset drives every TX line high and every gate low, clears the
applied values, staging registers, sequence numbers and flags, and returns the
limits to full scale. A frame cut by reset is not resent.

Registers
---------

All registers are 32 bits. Writes follow the byte strobes and must come from a
released store; any other write gets an error response. An offset that is not
listed gives an error response. A write to a read-only register is ignored.
The protection column gives how each register is held: ``TMR`` is a
triplicated register whose copies load their majority every cycle, so one
upset copy is outvoted at once and rewritten at the next edge with no event,
and ``TMR parity`` adds the two check bits described above to every copy.

======  ==========  ======  ======  =======  ==========  ===============================
Offset  Register    Bits    Access  Reset    Protection  Meaning
======  ==========  ======  ======  =======  ==========  ===============================
0x000   RELEASE     15:0    RW      0        none        a write releases every staged
                                                         value; reads the number of
                                                         releases
0x004   STATUS      3:0     RO      0        \-          wheel busy (frame in flight,
                                                         queued or waiting to be resent)
\                   31      RO      0        \-          safe mode
0x008   CLAMP       7:0     W1C     0        TMR         magnitude clamp per channel
\                   23:16   W1C     0        TMR         slew clamp per channel
0x00C   CHECK_ERR   7:0     W1C     0        TMR         check-bit mismatch per channel
0x010   BAUD_DIV    11:0    RW      64       TMR         cycles per bit of the wheel UARTs
======  ==========  ======  ======  =======  ==========  ===============================

Channel bit ``w`` is wheel ``w``, bit ``4 + m`` is torquer ``m``. The release
count is for software's information and shapes no output, so it is a single
register. An upset changes the count that ``RELEASE`` reads until the next
reset, and none of the programs of this release reads it. The clamp flags are triplicated, since software may decide on its
next commands from them.

Wheel ``w`` at ``0x100 + 0x10 * w``:

======  ==========  ======  ======  =======  ==========  ===============================
Offset  Register    Bits    Access  Reset    Protection  Meaning
======  ==========  ======  ======  =======  ==========  ===============================
+0x0    CMD         15:0    RW      0        TMR parity  staged command, signed
+0x4    LIMIT       15:0    RW      0x7FFF   TMR         M, magnitude limit
\                   31:16   RW      0xFFFF   TMR         S, slew limit per release
+0x8    APPLIED     15:0    RO      0        TMR parity  applied command
\                   23:16   RO      0        TMR parity  next sequence number
======  ==========  ======  ======  =======  ==========  ===============================

Torquer ``m`` at ``0x200 + 0x10 * m`` (large build only):

======  ==========  ======  ======  =======  ==========  ===============================
Offset  Register    Bits    Access  Reset    Protection  Meaning
======  ==========  ======  ======  =======  ==========  ===============================
+0x0    CMD         15:0    RW      0        TMR parity  staged duty, signed, in cycles
+0x4    LIMIT       15:0    RW      0x7FFF   TMR         M, magnitude limit
\                   31:16   RW      0xFFFF   TMR         S, slew limit per release
+0x8    APPLIED     15:0    RO      0        TMR parity  applied duty
\                   31:16   RO      0        \-          sign extension of the duty
                                                         (-102 reads 0xFFFF_FF9A)
+0xC    PWM         15:0    RW      6400     TMR         PERIOD in cycles
\                   23:16   RW      16       TMR         DEAD_TIME in cycles
======  ==========  ======  ======  =======  ==========  ===============================

A parity failure of the voted ``CMD`` or ``APPLIED`` makes the command of that
channel zero (a zero-torque frame, or every gate of the torquer low) and raises
``ERR_ACT_CHECK``, as described under Check bits. A failed ``CMD`` stays in
force until software writes it again, a failed ``APPLIED`` until the next
``RELEASE``.

Verification
------------

The testbench (``dv/actuator/tb_actuator.sv``) decodes every wheel line into
frames and checks their CRC, number and sequence, counts cut frames, watches
every gate pair for overlap and dead time, and predicts applied values and
clamp flags with a limiter model written from this document. Its register
offsets, fields, reset values, build sizes and line timing are written from this
document too. It takes only the port types from the RTL packages, so a wrong
package constant fails the tests instead of moving the design and the checks
together. Tests run with seed 1 through ``make test-act_NAME``
(``test-act_small_NAME`` for the small build).

We measure the line timing at the pins. The start bit of every frame's sync
byte must last one bit time, and its seven characters must start ten bit times
apart. After a cut, the line must be high from the first cycle of the cut to the
next start bit for at least 32 bit times and at most 32 bit times and 2 cycles.
A cut is placed in the cycle after the failing flip, or at the start of the
character whose load finds the failure. In safe mode the first cycle is the one
in which ``safe_mode_i`` rises, and when safe mode comes during the gap of a
cut, the upper bound counts from safe mode. A start bit one cycle early still
meets this window, so all cuts of one kind in a test (safe mode, or a failed
shift register, CRC or frame state check) must also give the same number of
cycles. The gap counts from the cut and not from the end of the bit it cut, so
its length cannot depend on where in a bit the cut lands. The rows below number
the bits of a frame from 0, the start bit of the sync byte, and the cycles of a
bit from 0, the first cycle in which the line shows the bit. A torquer gate
must turn on after ``DEAD_TIME`` to ``DEAD_TIME`` + 2 cycles with its leg off.

============  =====================================================================
Test          Stimulus and checks
============  =====================================================================
limits        directed, boundary and random commands and limits over 26 releases;
              frames, applied values and clamp flags against the model, bit time
              and character spacing at the pins
access        host writes to commands, limits and RELEASE refused; reads allowed;
              no frame without a release
queue         two releases during one frame give exactly one more frame with the
              latest command
safe          safe mode raised four times with frames in flight, at 64 cycles a
              bit: in cycle 32 of bit 25, and after leaving safe mode and a new
              release, in cycle 0 of bit 33, cycle 63 of bit 24 and cycle 32 of
              bit 45 (data bits of characters 2 to 4). Every time the inhibit
              and idle line in the same cycle, one cut frame per wheel, a zero
              frame after the gap with the same gap on every wheel and at every
              entry, and the reset bit time at the pins; releases ignored in
              safe mode and nothing sent when it ends
pwm           positive, negative and zero duties, on-time per period, reversal with
              dead time, safe mode gates low; then a PERIOD and DEAD_TIME of its own
              for each torquer at +0xC, with the high side on exactly once per
              PERIOD and every gate on after DEAD_TIME off cycles
check         the same bit flipped in two copies of a staged command, a frame
              command, an applied command while idle, a held duty and an applied
              duty; zero frames and gates, error details, recovery at the next
              write or release, one event per bad staged command until it is
              written again; the gap at the pin before the resent frame
reset         power-on reset during a frame, access in the first cycle after reset,
              sequence restarting at zero
upset         the same bit flipped in two copies of wheel 0's shift register, CRC,
              bit-time counter and frame sequence number during a frame, and of
              its sequence number while idle, and one copy of each queue flag;
              cut frames resent whole after the gap under their own number,
              errors, the sequence number going on after its failure, a queued
              frame sent in place of the resend; the gap at the pin before each
              resent or queued frame. The shift register, CRC and bit-time
              counter flips are repeated one cycle before the middle of bit 25,
              so that these cuts come in cycle 4 of an 8-cycle bit as well as in
              cycle 0, with the same gap
tmr           one copy of every triplicated group flipped while frames and periods
              run: bit time, limits, PWM settings, CHECK_ERR, release pulse, period
              counter, gate and dead-time flops, staged and applied commands and
              duties, held duty, and 32 random bits of the first and last
              transmitter's registers during a frame; voted value unchanged, copy
              rewritten at the next edge, frames and gate on-time as without
              upsets, no check error
resend        a resent frame cut again (given up, detail bit 9), a release and safe
              mode during the gap, an applied command that fails its check during
              the gap (zero frame, detail bit 8), each failure planted in two
              copies; the gap at the pin before every frame that follows a cut.
              Safe mode in the gap comes twice, first in cycle 7 of a bit of the
              other wheels' frames with the cut in cycle 0, then in cycle 6 of
              bit 31 with the cut in cycle 4 of bit 25, and the other wheels
              must give the same gap both times
report_upset  the limits test while one copy of a report group is flipped every
              seven cycles, each copy in turn: limiter flags of the first and last
              wheel (and torquer 0), report queue, transmitter reports of the first
              and last wheel, ``CLAMP``, torquer 0's PWM check. Voted value
              unchanged, copy rewritten at the next edge, the same frames, clamp
              flags and interrupts as the limits test, and no check error
regs          every register's reset value at its offset; an error for core and
              host reads and released writes at 49 unlisted offsets (47 in the
              small build), among them the byte offsets inside registers such as
              a torquer's +0xD, the free word of each wheel, and wheels and
              torquers that the build lacks, and no change from those writes;
              every field of the read-write registers with its own value per
              channel; released writes to read-only registers ignored without an
              error; ``CLAMP`` cleared bit by bit; the release count; ``STATUS``
              busy and safe-mode bits; a torquer's applied duty of -102 read as
              0xFFFF_FF9A; frames at ``BAUD_DIV`` 13 and at 0, 5 and 7, which send
              8-cycle bits
============  =====================================================================

In the safe test the inhibit lines and the idle TX level appear in the cycle
safe mode is asserted (0 cycles), and the zero frames are complete about 6,500
cycles later at 1 Mbaud (6,497 cycles measured). Their start bits come 2,049
cycles after safe mode rises, one cycle over the gap of 2,048, at each of the
four entries. At 8 cycles a bit every cut measured 257 cycles to the next start
bit, in cycle 0 and in cycle 4 of a bit alike. When safe mode came during the
gap of a cut, the zero frame started 257 cycles after safe mode (296 and 307
cycles after the cut).

Sensor input unit
=================

The sensor unit (``dor_sensor_unit``, device block SENSOR at offset 0x4000)
reads the gyros and the magnetometer over SPI once per control tick, checks
every axis of every sample, votes the gyro axes and receives star-tracker
frames over UART. Software never reads live data. It latches a snapshot and
reads a frozen copy of every sample, flag and frame, so the registers read
after one latch belong together.

The large build has four SPI channels (gyros on channels 0 to 2, the
magnetometer on channel 3) and two UART channels. The small build has two SPI
channels (one gyro on channel 0, the magnetometer on channel 1) and one UART
channel. The gyros are always the first ``NumGyro`` channels. The unit runs on
the power-on reset only.

Ports
-----

==================  =========  ==================================================
Port                Direction  Meaning
==================  =========  ==================================================
``clk_i``           in         64 MHz clock
``rst_ni``          in         power-on reset, asynchronous, active low
``tick_i``          in         control tick, one-cycle pulse
``time_i``          in         32-bit timestamp from the control-cycle timer
``reg_req_i``       in         register request (``reg_req_t``), low 12 bits decoded
``reg_rsp_o``       out        response, exactly one cycle after the request
``spi_sclk_o``      out        SPI clock per channel
``spi_cs_no``       out        SPI chip select per channel, active low
``spi_mosi_o``      out        SPI data to the device per channel
``spi_miso_i``      in         SPI data from the device per channel
``uart_rx_i``       in         star-tracker UART line per channel, asynchronous
``inj_i``           in         ``sensor_inj_t`` fault injection
``irq_sample_o``    out        VIC source 1, one-cycle pulse per sample set
``irq_frame_o``     out        VIC source 2, one-cycle pulse per good frame
``tmr_mismatch_o``  out        copies of a triplicated register differ (*System
                               blocks*, "Copy mismatch reports")
==================  =========  ==================================================

SPI acquisition
---------------

On each tick every enabled SPI channel that is idle starts its programmed read.
Chip select goes low, one half period later the first SCLK edge follows, and the
manager clocks out the command byte followed by ``NBYTES`` zero bytes while it
shifts in MISO, most significant bit first. Chip select rises one half period
and one cycle after the last edge. The SCLK half period is ``HALF_PERIOD``
cycles (values below 2 act as 2), so the reset value of 4 gives an 8 MHz clock
and a six-byte gyro read takes about 460 cycles. CPOL sets the idle level of
SCLK. With CPHA at 0 the data is sampled on the leading edge and the first bit
is driven with chip select; with CPHA at 1 it is driven on the leading edge and
sampled on the trailing one.

MISO is sampled in the clock domain without a synchronizer. It changes only on
our own shift edge, at least two cycles before the sampling edge, so the path is
timed as a normal input with an external delay under one half period.

Each sample is stamped with ``time_i`` of the cycle the tick started the read.
The data bytes are taken in order: bytes 0 and 1 are x, 2 and 3 are y, 4 and 5
are z (big-endian, signed), and bytes 6 and 7 are kept as ``EXTRA``. Bytes past
``NBYTES`` read as zero. The magnetometer uses the same format.

A channel that is still busy when a tick arrives skips that tick.

Sample checks
-------------

The sample is checked in the cycle the read ends and is available one cycle
later. The limits are per channel and apply to all three axes. For each axis
with value ``v``:

=======  =====================================================================
Check    Fails when
=======  =====================================================================
Range    ``v < MIN`` or ``v > MAX`` (signed)
Rate     ``|v - r| > RATE`` where ``r`` is the last good value of the axis. The
         check is skipped while there is no such value (after reset) and while
         the channel is stale, so a channel can come back after an outage.
Stuck    ``STUCK_N`` is not zero and the axis has had the same raw value for
         ``STUCK_N`` reads in a row, this read included. A read whose data bytes
         are all ones (an absent device with MISO pulled high) fails the stuck
         check on every axis, whatever ``STUCK_N`` is.
=======  =====================================================================

The repeat count compares raw values of consecutive reads, good or bad. An axis
is good when none of its checks fails, and only a good axis updates its
reference ``r``. A sample is good when all three axes are good.

Each channel counts ticks since its last good sample. The count goes up by one
at every tick and returns to zero when a good sample arrives. The channel is
stale while the count is above ``STALE_TICKS``. With the reset value of 1, a
channel that stops answering is stale from the second tick without a good
sample, which meets the requirement of two tick periods. A disabled channel goes
stale the same way.

Sample sets and the gyro vote
-----------------------------

A tick opens a sample set made of the channels it started. When all of them have
delivered their checked samples, we vote and raise ``irq_sample_o`` one cycle
later, and the set counter ``SET_SEQ`` advances. A tick with no channel enabled
gives an empty set at once. A tick that arrives before the previous set is
complete replaces it, and the old set is never voted.

A gyro takes part in the vote on an axis when it belongs to the set, its axis is
good and the channel is not stale. For each axis:

==========  ==========================================================  ===========
Good gyros  Result                                                      Status
==========  ==========================================================  ===========
3           median of the three                                         MEDIAN (3)
2           ``(a + b) >>> 1`` on the 17-bit sum, rounded toward minus   MEAN (2)
            infinity (for example 5 and -2 give 1, -5 and 2 give -2)
1           that value                                                  SINGLE (1),
                                                                        degraded
0           zero                                                        NONE (0),
                                                                        invalid
==========  ==========================================================  ===========

The vote carries the stamp of the tick that opened the set.

Star-tracker frames
-------------------

Each UART receiver takes 8N1 characters with a bit time of ``BAUD_DIV`` cycles
(reset 64, 1 Mbaud at 64 MHz; values below 8 act as 8). The line passes through
three two-flop synchronizer chains, and the receiver takes the majority of the
three. A start bit is confirmed at its middle, and data and stop bits are
sampled at their middles. A bit ends when the bit counter is at or past the end
of the bit time, so a ``BAUD_DIV`` lowered in the middle of a character ends the
current bit at once. A low stop bit is a framing error, after which the receiver
waits for the line to be high again.

A frame is laid out as follows. The CRC is CRC-16/CCITT (polynomial 0x1021,
initial value 0xFFFF, no reflection, no final XOR) over the length byte and the
payload, sent high byte first.

======  ==============  ======================================
Byte    Content         Notes
======  ==============  ======================================
0       0x7E            sync
1       N               payload length, 0 to 32
2..N+1  payload
N+2     CRC bits 15..8
N+3     CRC bits 7..0
======  ==============  ======================================

Outside a frame, bytes other than 0x7E are skipped and counted as junk. A good
frame is copied to the frame buffer with its length and the time of the start
bit of its sync byte. Because of the synchronizer and the start-bit detector,
the stamp is ``time_i`` of a cycle two to three cycles after the falling edge on
the pin. A good frame raises ``irq_frame_o``. A frame is dropped, counted and
never reaches the buffer in these cases:

==========  ================================================================
Counter     Cause
==========  ================================================================
CRC         received CRC differs from the computed one
FRAMING     a character of the frame has a low stop bit (also counted
            outside a frame)
OVERRUN     the length byte is above 32
TIMEOUT     the line stays idle for ``GAP`` cycles between two characters of
            a frame (reset 1280, 20 bit times)
==========  ================================================================

Payload bytes past N read as zero.

Snapshots
---------

A read of ``SNAP_LATCH``, or a write to ``CTRL`` with ``LATCH`` set, copies in
one cycle the checked sample and flags of every SPI channel, the vote, the set
counter and the frame buffer of every UART channel into the snapshot. Every
register marked snapshot below reads that copy until the next latch. The
``FRESH`` flags tell whether a channel delivered a new sample (or a new good
frame) since the previous latch. A latch returns ``SET_SEQ`` of the copy it
made.

The copy is taken from live state, and the samples of a set reach it a few
cycles before the set's vote and ``SET_SEQ``. A latch in the three cycles that
end with the set's ``irq_sample_o`` pulse therefore copies the new samples,
with ``FRESH`` set, beside the previous ``SET_SEQ``, and in the first two of
these cycles beside the previous vote as well. Software that pairs channel
samples with ``SET_SEQ`` latches after the set's interrupt (VIC source 1), as
the control law does.

The register fabric passes one request per cycle, so a latch by the host
and one by the core never meet. Both requesters share the single snapshot, and
the host should latch only while the core software is stopped.

A latch is a read with a side effect, so the core reads ``SNAP_LATCH`` as a
logged device load. A re-executed latch after a rollback takes the logged value
and does not latch again, and the registers read after it return the same copy.

Fault injection
---------------

``inj_i`` with ``channel`` below ``NumSpi`` flips bit ``bit_index`` of the next
read of that SPI channel, counting in the 64-bit data field where data byte 0
takes bits 63 to 56. A ``channel`` of ``NumSpi + u`` flips bit
``bit_index[2:0]`` of byte ``bit_index[5:3]`` of the next frame of UART channel
``u``, counting the length byte as byte 0; a hit inside the frame makes it fail
its CRC. The injection is dropped when the read or frame ends.

Reset
-----

The power-on reset stops a read at once (chip select high, SCLK at 0), drops a
frame in progress and returns every register to its reset value. Counters,
samples, snapshot and frame buffers read zero, except ``VOTE_STATUS``, which
reads 0x0000_7000 because the vote kind resets to NONE (invalid). The receiver
waits for the line to be high before it looks for a start bit, so a frame cut by
reset is never taken as good.

Upset protection
----------------

A single upset of a register that holds a value software reads, or that decides
what it reads, is either outvoted or corrected before the value is used, and no
error is raised for it. Control state, flags and counters sit in triplicated
registers (``dor_tmr_reg``). Each copy loads the majority of the three every
cycle it is not written, so an upset copy is outvoted at once and rewritten at
the next edge. Wide data words carry SECDED (39,32) check bits instead, with the
code of the TCMs, which is cheaper than three copies.

A word gets its check bits where its value is formed, in the same cycle and
from the same signals as the logic that checks it, so there is no cycle in
which an upset could slip in unseen. The two data words of a sample (x and y,
z and ``EXTRA``) are encoded from the data of the read in the cycle the read
ends and its checks run. A tracker payload byte is merged into its word, and the word is encoded
again, in the cycle the byte arrives and enters the CRC. The old word is
corrected on the way in, so a single upset of an earlier byte is written back
corrected. Stamps are encoded from ``time_i`` in the cycle they are taken. The
words then move with their check bits through the checked sample, the frame
buffer and the snapshot, and are corrected after the register read mux by one
decoder for the whole unit. The gyro words are also corrected on their way into
the vote.

A double error in one word is not corrected. A register read of such a word
gets an error response, and a gyro whose word has one is left out of the vote
on every axis. A tracker frame is dropped and counted as a CRC error when a
byte is merged into a working word with a double error.

In the large build the unit holds 10,119 flop bits, against 5,823 when only the
settings were triplicated. The table counts every copy and check bit.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Registers
     - Bits (large)
     - Protection
   * - Settings (``CTRL`` enables, ``SPI_CFG``, ``RANGE``, ``CHECK``,
       ``UART_CFG``)
     - 1,236
     - triplicated
   * - SPI transfer copy of ``NBYTES``, ``CPHA``, ``HALF_PERIOD``, and the
       transfer state (shift register, counters, pins)
     - 1,284
     - triplicated
   * - Check state per channel (last raw and last good value, repeat
       counts), stale count, flags and their snapshot, sample valid,
       injection flag and bit index, health counters
     - 2,436
     - triplicated
   * - Checked sample words and their stamp, and their snapshot
     - 1,092
     - SECDED per word
   * - Sample set (pending, members, stamp, ``SET_SEQ``), vote, snapshot of
       the vote and of ``SET_SEQ``
     - 738
     - triplicated
   * - Tracker working buffer, stamps, frame buffer and its snapshot
     - 2,184
     - SECDED per word
   * - Tracker length, ``VALID`` and ``FRESH`` with their snapshot, health and
       frame counters, done pulse, frame interrupt
     - 525
     - triplicated
   * - Register response
     - 102
     - triplicated
   * - UART receivers (state, bit counter, bit index, shift register, byte
       valid, framing and line-idle flags), frame parsers (state, position,
       CRC and received CRC byte, gap count, bad-word flag, injection flag and
       bit index)
     - 510
     - triplicated
   * - Line synchronizers
     - 12
     - three chains per line, voted

Every flop of the unit belongs to one of these groups, so none is single
without check bits. The receivers and parsers are triplicated although the CRC
would catch an upset there, because the frame would still be dropped, and the
program would then compute its command from the older attitude. The bit index
of a pending injection is triplicated for a similar reason. It acts only while
the pending flag is set, but an upset in that window would flip another bit
than the one asked for.

The stamp of a read in progress (``start_stamp_q`` with ``start_check_q``) is a
SECDED word like the others and is corrected at the register read, so a single
upset of it never changes a sample.

Registers
---------

All registers are 32 bits. Writes follow the byte strobes. An offset that is not
listed gives an error response, and so does a read of a snapshot word with an
uncorrectable error (see Upset protection). A write to a read-only register is
ignored. Every requester has the same access. *Snapshot* means the value comes
from the last latch.

Global registers:

======  ===========  ======  ======  =======  ===============================================
Offset  Register     Bits    Access  Reset    Meaning
======  ===========  ======  ======  =======  ===============================================
0x000   CTRL         7:0     RW      0        SPI_EN, one bit per SPI channel
\                    11:8    RW      0        UART_EN, one bit per UART channel
\                    30:12   RO      0        reserved
\                    31      W       0        LATCH: writing 1 latches a snapshot; reads 0
0x004   STATUS       7:0     RO      0        SPI channel busy (live)
\                    15:8    RO      0        SPI channel stale (live)
\                    31:16   RO      0        SET_SEQ, sample sets completed (live)
0x008   SNAP_LATCH   15:0    RO      0        reading latches a snapshot and returns its
                                              SET_SEQ
0x00C   SNAP_SEQ     15:0    RO      0        SET_SEQ of the snapshot
0x010   VOTE_XY      15:0    RO      0        voted x (snapshot)
\                    31:16   RO      0        voted y (snapshot)
0x014   VOTE_Z       15:0    RO      0        voted z (snapshot)
0x018   VOTE_STATUS  5:0     RO      0        2-bit vote kind per axis, x at bits 1:0
\                    10:8    RO      0        DEGRADED per axis (one good gyro)
\                    14:12   RO      0x7      INVALID per axis (no good gyro)
0x01C   VOTE_TIME    31:0    RO      0        stamp of the set (snapshot)
======  ===========  ======  ======  =======  ===============================================

SPI channel ``c`` at ``0x100 + 0x20 * c``:

======  ===========  ======  ======  =======  ===============================================
Offset  Register     Bits    Access  Reset    Meaning
======  ===========  ======  ======  =======  ===============================================
+0x00   SPI_CFG      7:0     RW      0x00     CMD, command byte
\                    11:8    RW      6        NBYTES, data bytes after the command (max 8)
\                    12      RW      0        CPOL
\                    13      RW      0        CPHA
\                    23:16   RW      4        HALF_PERIOD, SCLK half period in cycles
+0x04   RANGE        15:0    RW      0x8000   MIN, signed
\                    31:16   RW      0x7FFF   MAX, signed
+0x08   CHECK        15:0    RW      0xFFFF   RATE, largest step from the last good value
\                    23:16   RW      0        STUCK_N, repeated reads that fail, 0 is off
\                    31:24   RW      1        STALE_TICKS
+0x0C   HEALTH       7:0     RW      0        bad samples by range (live, saturating)
\                    15:8    RW      0        bad samples by rate
\                    23:16   RW      0        bad samples by stuck value
\                    31:24   RW      0        entries into stale; any write clears all four
+0x10   SNAP_XY      15:0    RO      0        x (snapshot)
\                    31:16   RO      0        y (snapshot)
+0x14   SNAP_Z       15:0    RO      0        z (snapshot)
\                    31:16   RO      0        EXTRA, data bytes 6 and 7 (snapshot)
+0x18   SNAP_FLAGS   2:0     RO      0        AXIS_GOOD per axis (snapshot)
\                    3       RO      0        GOOD, all axes good
\                    4       RO      0        STALE
\                    5       RO      0        FRESH, new sample since the previous latch
\                    6       RO      0        VALID, at least one read completed
\                    10:8    RO      0        RANGE_FAIL per axis
\                    14:12   RO      0        RATE_FAIL per axis
\                    18:16   RO      0        STUCK_FAIL per axis
+0x1C   SNAP_TIME    31:0    RO      0        stamp of the sample (snapshot)
======  ===========  ======  ======  =======  ===============================================

UART channel ``u`` at ``0x400 + 0x80 * u``:

=============  ============  ======  ======  =======  ==========================================
Offset         Register      Bits    Access  Reset    Meaning
=============  ============  ======  ======  =======  ==========================================
+0x00          UART_CFG      11:0    RW      64       BAUD_DIV, cycles per bit
\                            31:16   RW      1280     GAP, idle cycles that end a frame
+0x04          UART_HEALTH   7:0     RW      0        CRC errors (live, saturating)
\                            15:8    RW      0        framing errors
\                            23:16   RW      0        overruns
\                            31:24   RW      0        timeouts; any write clears all four
+0x08          UART_COUNT    15:0    RW      0        good frames (live, saturating)
\                            31:16   RW      0        junk bytes; any write clears both
+0x0C          SNAP_INFO     5:0     RO      0        LENGTH of the frame (snapshot)
\                            8       RO      0        VALID, a good frame was received
\                            9       RO      0        FRESH, new frame since the previous latch
+0x10          SNAP_TIME     31:0    RO      0        stamp of the frame (snapshot)
+0x40..+0x5C   SNAP_DATA0-7  31:0    RO      0        payload, byte 4k in bits 7:0 of word k
=============  ============  ======  ======  =======  ==========================================

Verification
------------

The testbench (``dv/sensor/tb_sensor.sv``) has a behavioural SPI device per
channel for all four modes, a UART frame transmitter and reference models of the
checks, the stale count and the vote written from this document. Every test
runs in both builds where it applies, with seed 1, through
``make test-sens_NAME`` (``test-sens_small_NAME`` for the small build).

=========  ===================================================================
Test       Stimulus and checks
=========  ===================================================================
modes      four SPI modes, dividers and eight data bytes on every channel;
           command byte seen by the device, data, stamps, flags
checks     150 ticks of noisy gyros with spikes, out-of-range values, stuck
           runs and dropouts; every snapshot register, health counter and the
           vote against the models (vote within 1 LSB)
stale      dropout on channel 0 flagged stale within two ticks; disabled
           channel goes stale
snapshot   frozen copy until the next latch, latch by read and by CTRL, FRESH
           flags, unmapped offset
uart       14 frames per channel at 1 Mbaud: lengths 0 to 32, junk, CRC,
           framing, overrun and gap errors; counters, payload, length, stamp
uart_fast  the same at the shortest bit time
inject     flipped SPI bit reaches the sample once; flipped frame bit counted as
           a CRC error
reset      power-on reset during a read and a frame, access in the first cycle
           after reset, traffic after it
upset      every bit of each copy of every triplicated setting inverted in
           turn during 40 noisy sample sets compared with the models. The voted
           value never moves, the copies agree after the next edge, and every
           setting reads back as written.
frame\_    one upset in each of 39 good frames, a random bit of a coded tracker
upset      register or of one copy of a triplicated one, every register of the
           path in turn. Every UART register reads as sent, no CRC error is
           counted, and a double error in a snapshot word is refused.
sample\_   one upset every two ticks during noisy sample sets, a random bit of
upset      every coded or triplicated register from the SPI transfer copy to
           the snapshot and the vote, on every channel. Every snapshot register
           and the vote match the models.
uart\_     42 good frames at the shortest bit time, each with six upsets of
upset      one copy of a receiver or parser register, or of one flop of one
           line synchronizer chain, at random moments of the frame. The voted
           value and the voted line never move, the copies agree after the
           next edge, and every UART register reads as sent with no error
           counted.
=========  ===================================================================

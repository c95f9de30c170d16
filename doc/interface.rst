Scutum-DSP interface
====================

Scutum-DSP takes four ADC lanes (XI, XQ, YI, YQ) of ``ADC_PAR`` 8-bit samples per cycle and
delivers 4-bit LLRs of the payload of each polarization to an external FEC decoder. Software
controls it through 32-bit APB4 registers, and it signals events on one interrupt line and fades
on ``fade_detect``. Everything runs on one clock, ``clk`` (480 MHz), and every port is sampled or
driven on its rising edge.

The block comes in two builds of the same RTL. The full build has ``ADC_PAR`` = 128 and
``OUT_LANES`` = 64, and the reduced build has ``ADC_PAR`` = 16 and ``OUT_LANES`` = 8. Widths below
are given in these parameters.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 16 6 30 30

   * - Port
     - Width
     - Dir
     - Timing
     - Reset behaviour
   * - ``clk``
     - 1
     - in
     - 480 MHz core clock
     -
   * - ``rst_n``
     - 1
     - in
     - Synchronous, active low
     - Resets the datapath, see Resets
   * - ``preset_n``
     - 1
     - in
     - Synchronous, active low
     - Resets the register block, see Resets
   * - ``adc_valid``
     - 1
     - in
     - Sampled every cycle
     - Ignored while ``rst_n`` is low
   * - ``adc_data``
     - 4 × ``ADC_PAR`` × 8
     - in
     - Sampled when ``adc_valid`` is high
     - Ignored while ``rst_n`` is low
   * - ``out_x_valid``, ``out_y_valid``
     - 1
     - out
     - Registered, one word per cycle when high
     - Low while ``rst_n`` is low and until the first frame in lock
   * - ``out_x_frame_start``, ``out_y_frame_start``
     - 1
     - out
     - Registered, qualified by the valid of its stream
     - Low in reset
   * - ``out_x_erasure``, ``out_y_erasure``
     - ``OUT_LANES``
     - out
     - Registered, qualified by valid
     - Not reset, meaningless while valid is low
   * - ``out_x_llr``, ``out_y_llr``
     - ``OUT_LANES`` × 2 × 4
     - out
     - Registered, qualified by valid
     - Not reset, meaningless while valid is low
   * - ``psel``, ``penable``, ``pwrite``
     - 1
     - in
     - APB4
     - Ignored while ``preset_n`` is low
   * - ``paddr``
     - 16
     - in
     - APB4 byte address, bits 1:0 ignored
     -
   * - ``pwdata``, ``pstrb``
     - 32, 4
     - in
     - APB4 write data and byte strobes
     -
   * - ``pprot``
     - 3
     - in
     - Not used, every access is served alike
     -
   * - ``pready``, ``pslverr``
     - 1
     - out
     - Registered, high for one cycle to end an access
     - Low while ``preset_n`` is low
   * - ``prdata``
     - 32
     - out
     - Registered, valid with ``pready``, zero otherwise
     - Zero while ``preset_n`` is low
   * - ``irq``
     - 1
     - out
     - Registered level, one cycle after the status or enable change
     - Low while ``preset_n`` is low
   * - ``fade_detect``
     - 1
     - out
     - Registered level
     - Low while ``rst_n`` is low

Every output is driven from a flip-flop. The input and output delays that the block is timed
against are in the constraints in ``syn/``.

ADC input
---------

``adc_data[lane][k]`` is sample ``k`` of lane ``lane`` (0 to 3 for XI, XQ, YI, YQ), and sample 0 is
the oldest of the cycle. Codes are 8-bit two's complement, and a code of -128 or +127 is taken as
saturated. The bus is valid-only. The block accepts a block in every cycle in which ``adc_valid`` is
high and never stalls the source. At 2 samples per symbol the full build receives 64 symbols per
polarization per cycle (30.72 GBd).

Soft-bit output
---------------

Each polarization has its own output stream. A word carries ``OUT_LANES`` payload symbols, lane 0
first, with two LLRs per symbol. The X and Y streams leave in the same cycles, so their valids are
equal. There is no backpressure, so the FEC side must take a word in every cycle in which valid is
high. A cycle with valid low carries nothing.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``out_*_llr[lane][0]``
     - LLR of Gray bit b1, taken from the in-phase component
   * - ``out_*_llr[lane][1]``
     - LLR of Gray bit b0, taken from the quadrature component (zero in BPSK)
   * - ``out_*_erasure[lane]``
     - The symbol is erased, and both its LLRs are zero
   * - ``out_*_frame_start``
     - Lane 0 of this word is payload symbol 0 of a frame

An LLR is 4-bit two's complement from -7 to +7, and a positive value means that the bit is more
likely 0. One LLR step is about 4 nats when the noise estimate has settled (the monitor section
gives the scaling). Gray bit b1 is set for a negative in-phase component and b0 for a negative
quadrature component. A lane that is not erased never carries LLR 0. A bit whose scaled value
rounds to zero is sent as +1 or -1 by the sign of its rotated component, so it keeps its hard
decision even with a noise scale of 0. With ``DIFF_DECODE`` set, every frame that starts afterwards
is decoded differentially: the LLRs of a payload symbol describe its quarter turns from the symbol
before it, with the magnitude of the weaker of the two (the demapper section gives the rule).

A frame has 3,906 payload symbols per polarization. Its payload starts at lane 0 of the word that
carries ``frame_start``, and its last word is padded with erased lanes (LLR 0), so the next frame
again starts at lane 0. In the full build a frame is 62 words and the last word holds 2 symbols, and
in the reduced build it is 489 words with 2 symbols in the last. A frame that has begun is always
completed, with erasures if lock is lost, and a new frame starts only in frame lock. Symbols that
were clipped, received at low power, or lie in a pilot interval that the pilot rules reject are
erased. So are the symbols of an interval from the first to the last one whose phase estimate was
doubted, with two more on each side, and, after a low-power block, every interval until 16 pilots in a row agree (the frame unit section has the
rules, and those of a differential frame). The word format is taken from the demapper's RTL as it stands; its section has the detail.

Registers
---------

Register accesses take one wait state. ``pready`` rises in the second cycle of the access phase
with the read data and ``pslverr``. A write takes effect at the end of the first cycle of the access
phase, and a read returns the register as it stood in that cycle. Byte strobes are honoured for
every writable field, and a field that spans bytes takes each of its bytes from its own strobe.
Writes to read-only registers are ignored and complete without an error.

The datapath's status reaches the register block through one stage of registers, so the ``STATUS``
fields, the ``ACTIVE_*`` registers and every readout show the datapath as it stood in the cycle
before the first access cycle. The fields of one read, and ``ACTIVE_*`` against ``LINK_STATE``,
therefore always come from the same cycle. ``rst_n`` clears this copy together with the datapath, so
a read whose first access cycle follows an ``rst_n`` cycle returns the reset values, while
``preset_n`` leaves it running. ``DATAPATH_READY`` is taken in the first access cycle itself,
because it tells whether the window accepts an access in that cycle. A cause that comes with a
change of ``LINK_STATE``, ``FADE``, ``COMMIT_PENDING`` or ``ACTIVE_*`` (``COMMIT_DONE``, for
example) is set in ``IRQ_STATUS`` one cycle after that change can be read.

The 64 KiB map has two halves. The lower half holds the registers below. The upper half
(``0x8000`` to ``0xFFFF``) is the datapath window, which is routed to the datapath and holds the
histograms (``0x8000`` to ``0xBFFF``) and the logs (``0xC000`` to ``0xFFFF``).

.. list-table::
   :header-rows: 1

   * - Address
     - Contents
     - Unmapped or reserved behaviour
   * - ``0x0000`` to ``0x00FF``
     - Registers (table below)
     - An address that the table does not list completes with ``pslverr``. A read returns zero
       and a write is ignored.
   * - ``0x0100`` to ``0x01FF``
     - Jones snapshot (``0x100`` to ``0x11C``) and histogram control (``0x1C0``, ``0x1C4``) in the
       table below. The rest is reserved (FFT ``0x140``, rate and BPSK controls beyond the
       configuration ``0x180``).
     - An offset without a register reads zero, writes are ignored, no error
   * - ``0x0200`` to ``0x7FFF``
     - Unmapped
     - ``pslverr``, reads zero, writes ignored
   * - ``0x8000`` to ``0xFFFF``
     - Datapath window
     - See Datapath window

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x53435644``
     - Identification ("SCVD")
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010001``
     - Major version in 31:16, minor in 15:0
   * - ``0x008``
     - ``CONTROL``
     - WO
     - ``0x00000000``
     - Commit request, reads zero
   * - ``0x00C``
     - ``STATUS``
     - RO
     - ``0x00000000``
     - Link state, frame lock, fade, commit pending, datapath ready
   * - ``0x010``
     - ``IRQ_STATUS``
     - W1C
     - ``0x00000000``
     - Interrupt causes seen
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - ``0x00000000``
     - Interrupt mask, 1 enables
   * - ``0x020``
     - ``CFG_MODE``
     - RW
     - ``0x00003400``
     - Shadow configuration: rate, modulation, decoding, phase window, frame miss limit
   * - ``0x024``
     - ``CFG_SKEW``
     - RW
     - ``0x00000000``
     - Shadow configuration: lane deskew
   * - ``0x028``
     - ``CFG_LOOP``
     - RW
     - ``0x40698640``
     - Shadow configuration: loop targets and gains
   * - ``0x02C``
     - ``CFG_LOS``
     - RW
     - ``0x10100810``
     - Shadow configuration: loss-of-signal drop, rise, block count and return margin
   * - ``0x030``
     - ``CFG_LOS_FLOOR``
     - RW
     - ``0x00000040``
     - Shadow configuration: absolute loss-of-signal floor
   * - ``0x034``
     - ``CFG_SLIP_RATE``
     - RW
     - ``0x00000804``
     - Shadow configuration: slip-rate interrupt window and limit
   * - ``0x038``
     - ``CFG_DOPPLER``
     - RW
     - ``0x00000016``
     - Shadow configuration: Doppler-rate window
   * - ``0x040`` to ``0x058``
     - ``ACTIVE_MODE``, ``ACTIVE_SKEW``, ``ACTIVE_LOOP``, ``ACTIVE_LOS``, ``ACTIVE_LOS_FLOOR``,
       ``ACTIVE_SLIP_RATE``, ``ACTIVE_DOPPLER``
     - RO
     - as ``CFG_*``
     - Active configuration, same layout as the shadow register 0x20 below it
   * - ``0x080``
     - ``CLIP_COUNT_X``
     - RO
     - 0
     - Clip counts of XI (15:0) and XQ (31:16)
   * - ``0x084``
     - ``CLIP_COUNT_Y``
     - RO
     - 0
     - Clip counts of YI (15:0) and YQ (31:16)
   * - ``0x088``
     - ``POWER``
     - RO
     - 0
     - Input power (8:0), log2 of the mean square in steps of 1/16
   * - ``0x08C``
     - ``AGC_GAIN``
     - RO
     - 0
     - Gain of the gain control (15:0), format of the rate adapter section
   * - ``0x090``
     - ``FREQ_OFFSET``
     - RO
     - 0
     - Carrier offset, 24-bit two's complement sign-extended to 32
   * - ``0x094``
     - ``DOPPLER_RATE``
     - RO
     - 0
     - Doppler rate, 24-bit two's complement sign-extended to 32 (fields below)
   * - ``0x098``
     - ``COARSE_FREQ``
     - RO
     - 0
     - Coarse offset estimate, 24-bit two's complement sign-extended to 32
   * - ``0x09C``
     - ``NOISE_VAR``
     - RO
     - 0
     - Noise variance of X (15:0) and Y (31:16)
   * - ``0x0A0``
     - ``PILOT_ERRORS``
     - RO
     - 0
     - Pilot error counts of X (15:0) and Y (31:16)
   * - ``0x0A4``
     - ``FRAME_COUNTS``
     - RO
     - 0
     - Slip count (15:0) and frame count (31:16)
   * - ``0x0A8``
     - ``FRAME_ALIGN``
     - RO
     - 0
     - Quadrant correction of X (1:0) and Y (3:2), polarization swap (4)
   * - ``0x0AC``
     - ``PILOT_COUNTS``
     - RO
     - 0
     - Judged pilots of X (15:0) and Y (31:16)
   * - ``0x0B0``
     - ``SIGNAL_AMPLITUDE``
     - RO
     - 0
     - Mean signal amplitude per component of X (15:0) and Y (31:16), symbol LSBs with 6 fraction
       bits
   * - ``0x0B4``
     - ``SNR``
     - RO
     - 0
     - SNR per component of X (15:0) and Y (31:16), 16-bit two's complement in 1/16 dB
   * - ``0x0B8``
     - ``PILOT_BER``
     - RO
     - 0
     - Pilot errors of X (15:0) and Y (31:16) in the last window of 4,096 to 4,098 judged pilots
   * - ``0x0BC``
     - ``TIME``
     - RO
     - 0
     - Cycles since ``rst_n`` was released, wrapping, the time base of the logs. A read whose first
       access cycle is the first cycle with ``rst_n`` high returns 0
   * - ``0x100``
     - ``JONES_CONTROL``
     - WO
     - ``0x00000000``
     - Jones snapshot request, reads zero
   * - ``0x104``
     - ``JONES_STATUS``
     - RO
     - 0
     - Snapshot taken since ``rst_n`` and snapshot count
   * - ``0x110`` to ``0x11C``
     - ``JONES_XX``, ``JONES_XY``, ``JONES_YX``, ``JONES_YY``
     - RO
     - 0
     - Snapshot of the center tap ``w_pq`` (output p, input q): real part (15:0), imaginary part
       (31:16), each the 12-bit tap sign-extended
   * - ``0x1C0``
     - ``HIST_COMMAND``
     - WO
     - ``0x00000000``
     - Histogram clear request, reads zero
   * - ``0x1C4``
     - ``HIST_CONTROL``
     - RW
     - ``0x00000000``
     - Histogram source polarization

The units of the frequency registers are those of the frequency estimator's section, and the
monitor section gives how ``NOISE_VAR`` and ``SIGNAL_AMPLITUDE`` are estimated and how the SNR and
the pilot error ratio follow from them and the counters. Counters are
free-running 16-bit counters that wrap and are cleared only by ``rst_n``, so software takes
differences. Two readouts are never captured together, so a pair read from two registers can come
from different cycles. The Jones registers are the exception: they hold one snapshot until the next
``JONES_CONTROL.CAPTURE``.

Fields
~~~~~~

Bits that no table lists read zero and ignore writes.

.. list-table:: ``CONTROL`` and ``STATUS``
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``CONTROL``
     - 0
     - ``COMMIT``
     - Writing 1 (with ``pstrb[0]``) requests a commit of the shadow configuration. While ``rst_n``
       is low the request is refused with ``pslverr``.
   * - ``STATUS``
     - 3:0
     - ``LINK_STATE``
     - Link state (table below)
   * - ``STATUS``
     - 4
     - ``FRAME_LOCKED``
     - The frame unit is in frame lock
   * - ``STATUS``
     - 5
     - ``FADE``
     - Loss of signal is declared (same as ``fade_detect``)
   * - ``STATUS``
     - 8
     - ``COMMIT_PENDING``
     - A commit waits for its frame boundary
   * - ``STATUS``
     - 9
     - ``DATAPATH_READY``
     - The datapath window can be accessed
   * - ``JONES_CONTROL``
     - 0
     - ``CAPTURE``
     - Writing 1 (with ``pstrb[0]``) copies all four center taps into the snapshot registers in one
       cycle
   * - ``JONES_STATUS``
     - 0
     - ``VALID``
     - A snapshot has been taken since ``rst_n``
   * - ``JONES_STATUS``
     - 15:8
     - ``COUNT``
     - Snapshots taken since ``rst_n``, wrapping
   * - ``HIST_COMMAND``
     - 0
     - ``CLEAR``
     - Writing 1 (with ``pstrb[0]``) clears both histograms and ``HIST_SAMPLES``
   * - ``HIST_CONTROL``
     - 0
     - ``POL``
     - Polarization whose symbols the histograms count, 0 for X and 1 for Y

The link states are 0 reset, 1 gain settling (AGC), 2 timing acquisition, 3 CMA, 4 FFT search,
5 fine frequency, 6 switch to DD, 7 frame search, 8 locked, 9 fade and 10 mode change.

.. list-table:: Configuration fields (shadow at ``CFG_*``, active at ``ACTIVE_*``)
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``CFG_MODE``
     - 1:0
     - ``RATE``
     - 0
     - 0 is 30.72 GBd, 1 is 15.36 GBd, 2 is 7.68 GBd. A write of 3 leaves the field unchanged.
   * - ``CFG_MODE``
     - 4
     - ``MODULATION``
     - 0
     - 0 is QPSK, 1 is BPSK
   * - ``CFG_MODE``
     - 5
     - ``DIFF_DECODE``
     - 0
     - Differential decoding
   * - ``CFG_MODE``
     - 11:8
     - ``CPE_N``
     - 4
     - Phase-estimator half window N, 2 to 8. A write outside that range leaves the field unchanged.
   * - ``CFG_MODE``
     - 15:12
     - ``FRAME_MISS_LIMIT``
     - 3
     - Missed training words before frame lock is dropped
   * - ``CFG_SKEW``
     - 4i+3:4i
     - ``SKEW_INT`` of lane i
     - 0
     - Integer deskew in samples, lanes XI, XQ, YI, YQ for i = 0 to 3
   * - ``CFG_SKEW``
     - 17+2i:16+2i
     - ``SKEW_FRAC`` of lane i
     - 0
     - Fractional deskew in quarter samples
   * - ``CFG_LOOP``
     - 7:0
     - ``AGC_TARGET``
     - 64
     - Output RMS amplitude of each sample component at the gain control, 45 to 90. A write outside
       that range leaves the field unchanged. The timing, CMA and DD errors go with the square of the
       target, so those loops add k = round(log2(``AGC_TARGET`` · ``AGC_TARGET`` / 4096)) to their
       shifts (k is -1 for 45 to 53, 0 for 54 to 76 and 1 for 77 to 90). Each of them then runs at
       0.71 to 1.41 times its gain at target 64 with the same field.
   * - ``CFG_LOOP``
     - 11:8
     - ``TIMING_GAIN``
     - 6
     - Timing loop gain. A write of any value but 6 leaves the field unchanged. Both shifts of the
       loop include k.
   * - ``CFG_LOOP``
     - 15:12
     - ``CMA_STEP``
     - 8
     - CMA step size. A write of any value but 8 leaves the field unchanged. The equalizer's gradient
       sums are shifted right by min(15, max(0, ``CMA_STEP`` + k)).
   * - ``CFG_LOOP``
     - 19:16
     - ``DD_STEP``
     - 9
     - DD LMS step size, 8 to 10. A write outside that range leaves the field unchanged. The gradient
       sums are shifted right by min(15, max(0, ``DD_STEP`` + k)), so the DD loop runs at 0.35 to
       2.83 times its default gain.
   * - ``CFG_LOOP``
     - 23:20
     - ``FREQ_GAIN``
     - 6
     - Frequency loop gain exponent, 4 to 8. A write outside that range leaves the field unchanged.
       The loop's time constant is about 2^(``FREQ_GAIN`` + 1) cycles, whatever the target.
   * - ``CFG_LOOP``
     - 31:24
     - ``BPSK_GATE``
     - 64
     - Lowest normalized square-law correlation that ends CMA in BPSK, in units of 1/256
       (``bpsk_gate``), 32 to 64. A write outside that range leaves the field unchanged.
   * - ``CFG_LOS``
     - 5:0
     - ``DROP``
     - 16
     - Loss of signal below the reference, in steps of 1/16 of log2 power (16 is 3 dB)
   * - ``CFG_LOS``
     - 13:8
     - ``RISE``
     - 8
     - Rise above the lowest low block of an acquisition attempt that starts it again, same steps
   * - ``CFG_LOS``
     - 23:16
     - ``BLOCKS``
     - 16
     - Consecutive low power blocks that declare loss of signal
   * - ``CFG_LOS``
     - 29:24
     - ``RETURN``
     - 16
     - Rise above the noise floor of a fade that declares the signal back, same steps
   * - ``CFG_LOS_FLOOR``
     - 8:0
     - ``FLOOR``
     - 64
     - Absolute power floor, same format as ``POWER``
   * - ``CFG_SLIP_RATE``
     - 3:0
     - ``WINDOW``
     - 4
     - Slip-rate window of 2^``WINDOW`` frames (``slip_rate_window``)
   * - ``CFG_SLIP_RATE``
     - 15:8
     - ``LIMIT``
     - 8
     - Slips within one window that raise ``SLIP_RATE``, 0 disables it (``slip_rate_limit``)

The meaning of the loop fields and of the slip-rate fields is given in the section of the unit that
uses them (the supervisor for ``CFG_SLIP_RATE``).

A ``FREQ_OFFSET`` reading is the frequency loop's value in the cycle read. It moves with the loop's
tracking (about ±2.4 MHz between reads on a clean DP-BPSK link at 15.36 GBd), so software averages
reads for the offset.

``DOPPLER_RATE`` is the slope of ``FREQ_OFFSET`` over a window of 2^\ ``WINDOW`` cycles in which the
frequency loop tracks in lock, measured as the difference of the means of the window's two halves.
The window length follows the active configuration, so a new ``WINDOW`` takes effect through a
commit like every other field, and it abandons the running window. The LSB is 2^-48 turn per symbol
per cycle, which is 52.39 kHz/s at 30.72 GBd, 26.20 kHz/s at 15.36 GBd and 13.10 kHz/s at 7.68 GBd on
the full build (a cycle of 2.083 ns). A ramp of 100 MHz/s at 30.72 GBd reads 1,909, and the default
window of 2^22 cycles lasts 8.74 ms. A cycle holds ``ADC_PAR`` samples of 61.44 GS/s, so the reduced
build (``ADC_PAR`` 16) reads a given ramp 8 times smaller.

.. list-table:: Doppler-rate readout
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``CFG_DOPPLER``
     - 4:0
     - ``WINDOW``
     - 22
     - Window of 2^\ ``WINDOW`` cycles, 13 to 26. A write outside that range leaves the field
       unchanged.
   * - ``DOPPLER_RATE``
     - 31:0
     - ``VALUE``
     - 0
     - Slope of the last full window, saturated to 24 bits and sign-extended. It changes once per
       full window, 5 cycles after the window's last cycle (4 in the frequency estimator and 1 in
       the status snapshot), and holds otherwise. A window runs only
       while the frequency loop runs in lock and is not held for a fade, and any other cycle
       abandons it. The first full window after such a break is dropped. ``rst_n`` and every cold
       start, including a change of rate or modulation, clear the value to 0.

A fade therefore keeps the last reading, and the next one comes two windows after the loop is locked
again. For example, with the default window and a steady ramp of +100 MHz/s at 30.72 GBd, the
register reads about ``0x00000775`` (1,909) from 17.5 ms after lock on, updated every 8.74 ms.

.. list-table:: Interrupt causes (``IRQ_STATUS`` and ``IRQ_ENABLE``)
   :header-rows: 1

   * - Bit
     - Cause
     - Raised when
   * - 0
     - ``LOCK``
     - The link state enters locked
   * - 1
     - ``LOCK_LOST``
     - The link state leaves locked
   * - 2
     - ``FADE``
     - Loss of signal is declared
   * - 3
     - ``SIGNAL_BACK``
     - The signal is declared back after a fade
   * - 4
     - ``SLIP``
     - The frame unit confirms a slip
   * - 5
     - ``RESEED``
     - The equalizer is re-seeded with the next start matrix
   * - 6
     - ``COLD_START``
     - A cold start begins, including the one after ``rst_n``
   * - 7
     - ``COMMIT_DONE``
     - A commit is applied to the active configuration
   * - 8
     - ``CLIP``
     - Ingest counts a clipped sample
   * - 9
     - ``LOG_OVERFLOW``
     - A clip or fade log entry is dropped because its log is full, once per dropped entry
   * - 10
     - ``SLIP_RATE``
     - The slips confirmed in the current slip-rate window reach ``CFG_SLIP_RATE.LIMIT``, once per
       window

The register header ``sw/include/scv_regs.h`` gives every offset, field shift, mask and reset value
of these tables. A unit test reads it and checks it against the RTL.

Interrupt
---------

A cause sets its bit in ``IRQ_STATUS``, and the bit stays set until software writes 1 to it. ``irq``
is the OR of the status bits that ``IRQ_ENABLE`` enables, one cycle after the status or the enable
changes. Masking a cause does not stop it from being recorded, so unmasking it later raises ``irq``
at once. Causes that arrive while ``preset_n`` is low are lost.

Configuration and commit
------------------------

Software writes the shadow configuration and then writes ``CONTROL.COMMIT``. The commit copies
the shadow registers into two places. One is the committed set in the register block, which
``preset_n`` resets. The other is a pending set in the datapath, which only ``rst_n`` resets, and
``COMMIT_PENDING`` is set. A set that keeps ``RATE`` and ``MODULATION`` is applied at the next frame
boundary in frame lock, and without frame lock as soon as no frame is in progress at the output,
which is at once unless lock was lost within the last frame. Then the ``ACTIVE_*`` registers show
it, ``COMMIT_PENDING`` clears and ``COMMIT_DONE`` is raised. Shadow writes after the commit, and a
register reset, change nothing that the commit applies.

For example, to move a locked link to N = 8, software writes ``CFG_MODE`` with ``CPE_N`` = 8, writes
``CONTROL`` = 1, and waits for ``COMMIT_DONE`` or for ``COMMIT_PENDING`` to clear. The phase
estimator takes N = 8 from the first block it receives after the boundary, which at 30.72 GBd holds
frame symbols of about 1,170 to 1,235 of the next frame, because the estimator lies upstream of the
frame unit. Every estimate uses one window, so no symbol is decided across the change.

Loop fields take effect at the boundary. ``DIFF_DECODE`` changes how symbols are decoded, so the
frame unit and the demapper switch it at the first symbol of a frame, and the frame after the
boundary is the first one decoded in the new way. A set that changes ``RATE`` or ``MODULATION`` is
a cold start in the new mode once the running frame has left the output. At a boundary in frame
lock the link state shows the mode change (10) for 77 cycles in the full build and 177 in the
reduced one, every loop holds, the datapath keeps the old mode, the ``ACTIVE_*`` registers show the
old set and ``COMMIT_PENDING`` stays set. In the cycle after the drain the whole set is applied
together with the cold start, ``COMMIT_DONE`` and ``COLD_START`` are raised together and
``COMMIT_PENDING`` clears. For example, ``STATUS`` reads ``0x31A`` through the drain of a locked
link, up to and including a read whose first access cycle is the cycle after the drain, and no read
returns link state 10 with ``COMMIT_PENDING`` clear. Without frame lock and with no frame in
progress the set is applied with a cold start at once. During a fade such a set waits, and it is
taken at the first apply point after the fade has ended. The supervisor section gives the frame counts behind these numbers.

When ``rst_n`` is released, the active configuration is loaded from the committed set in the first
cycle after the release. A configuration therefore takes effect only through a commit, and one
committed before a datapath reset is running again after it. A commit cannot be written while
``rst_n`` is low.

``fade_detect``
---------------

``fade_detect`` is high while loss of signal is declared. It rises when the input power has stayed
``DROP`` below the reference for ``BLOCKS`` consecutive valid blocks. It falls when the signal is
declared back, which takes 4 consecutive blocks at least ``RETURN`` above the noise floor measured
in the fade and at or above ``FLOOR``, or when the fade has lasted 4,000 cycles (32,000 in the
reduced build). Every loop holds its state meanwhile, and the output marks erasures until frames
stop. When the signal is back, the link starts a warm reacquisition from the loop state saved while
the pilots were good, or a cold start when no such copy is valid. A fade that times out ends in a
cold start and leaves no reference, so until the next lock or return the loss threshold is ``FLOOR``
alone, as it is after ``rst_n``. A fade in those periods is seen only if the receiver noise lies
below ``FLOOR``, so software sets ``FLOOR`` about 16 steps (3 dB) above the ``POWER`` reading with
no signal at the input. The supervisor section gives the reference, the floor, the return rule and
the saved state.

Resets
------

The two resets are synchronous and independent, and either may be asserted alone.

``rst_n`` returns every datapath unit to its cold state. The ADC input is ignored and no output is
valid while it is low. The active configuration returns to its reset value during the reset and is
loaded from the committed set when it ends, and a cold start follows. A pending commit is dropped,
but the committed set already holds it. Counters, estimates, readouts, the Jones snapshot and both
logs of the monitor are cleared, and the histograms are cleared by the sweep that follows. The
register block keeps its shadow registers, committed set, mask and interrupt status and goes on
answering register accesses, which show the datapath's reset values. A commit written while
``rst_n`` is low completes with ``pslverr`` and is ignored. A window access during ``rst_n``
completes with ``pslverr`` and never reaches the datapath.

``preset_n`` returns the shadow registers, the committed set, ``IRQ_ENABLE``, ``IRQ_STATUS`` and
``HIST_CONTROL`` to their reset values, drops ``irq``, and ends any access in progress without ``pready``. It never
changes the running mode, because the active and pending configurations live in the datapath. Note
that the next ``rst_n`` then starts the datapath in the default configuration.

An access whose first access cycle is the first cycle after either reset works. After ``preset_n``
it is a normal register access with one wait state, a commit there commits the reset shadow, and a
window access is served, because the datapath and its histograms, logs and snapshot are untouched.
After ``rst_n`` a register access is normal, a commit is accepted and applies at once, and a window
access completes with ``pslverr``, because the datapath is ready only once the histogram clear sweep
is done (see Datapath window).

Datapath window
---------------

A window access is accepted when ``rst_n`` is high and ``DATAPATH_READY`` is set, and a write must
have every strobe set. The register block sends one request to the datapath in the cycle after the
first access cycle, and the datapath answers in the following cycle, so a window access takes three
wait states. An access that is not accepted completes with ``pslverr`` after one wait state. An
access that the datapath refuses, that gets no answer, or whose datapath is reset while it is in
flight, completes with ``pslverr`` after three. A read refused by the datapath returns zero, and a
refused write changes nothing. The read data of an access whose datapath is reset in flight is free
(zero or the answer).

.. list-table:: Window map
   :header-rows: 1

   * - Address
     - Name
     - Read
     - Write
   * - ``0x8000`` to ``0x8FFC``
     - Constellation bins
     - 32-bit count of bin ``32 q + i``, at ``0x8000 + 4 (32 q + i)``
     - ``pslverr``
   * - ``0x9000`` to ``0x93FC``
     - Correlation bins
     - 32-bit count of bin ``b`` at ``0x9000 + 4 b``
     - ``pslverr``
   * - ``0x9400``
     - ``HIST_SAMPLES``
     - Samples counted since the last clear
     - ``pslverr``
   * - ``0xC000``, ``0xC100``
     - ``CLIP_LOG_STATUS``, ``FADE_LOG_STATUS``
     - ``FILL`` (6:0), entries in the log, and ``OVERFLOW`` (8)
     - 1 in bit 8 clears ``OVERFLOW``
   * - ``0xC004``, ``0xC104``
     - ``CLIP_LOG_TIME``, ``FADE_LOG_TIME``
     - Start time of the oldest entry, in ``TIME`` units
     - ``pslverr``
   * - ``0xC008``, ``0xC108``
     - ``CLIP_LOG_LENGTH``, ``FADE_LOG_LENGTH``
     - Length of the oldest entry in cycles, and the entry leaves the log when the read ends with
       ``pready``
     - ``pslverr``

Every other window address completes with ``pslverr``. Counts, ``HIST_SAMPLES`` and lengths
saturate at 2^32 - 1. The monitor section gives which symbols are counted, the bin rules, what an
entry stands for and the times in cycles that the tests use.

The histograms count lane 0 of the polarization that ``HIST_CONTROL.POL`` selects, one symbol per
valid block, after the phase estimate has been taken off. Bin ``i`` of the constellation is 16 LSB
of the in-phase component wide and bin ``q`` 16 LSB of the quadrature component, with the outer bins
taking everything beyond ±256. The correlation histogram counts the projection of the symbol on its
own decision in bins of 4 LSB. For example, a symbol that leaves the phase rotation at (179, -169)
counts in constellation bin ``32 × 5 + 27`` = 187 (address ``0x82EC``) and in correlation bin 87
(address ``0x915C``).

After ``rst_n`` both histograms are cleared by a sweep of 1,024 cycles, in both builds.
``DATAPATH_READY`` is set from the 1,025th cycle after the release, and until then every window
access completes with ``pslverr``. A write of ``HIST_COMMAND.CLEAR`` starts the same sweep two
cycles after the first access cycle of the write, and ``DATAPATH_READY`` stays set. While it runs,
histogram reads complete with ``pslverr`` and log accesses are served. The sweep runs from A + 2 to
A + 1,025, with A the first access cycle of the clear write, and a window read sends its request in
the cycle after its own first access cycle. So a histogram read whose first access cycle comes at
least 1,025 cycles after A reads the cleared histograms, and one at A + 1,024 still completes with
``pslverr``.

A log holds up to 64 entries. An entry that finds its log full is dropped, which sets ``OVERFLOW``
and raises ``LOG_OVERFLOW``. A read of the time or length of an empty log completes with
``pslverr``. A length read takes its entry off the log in the cycle in which its ``pready`` is high.
An access that ends without ``pready`` because ``preset_n`` cut it has taken nothing, so the read
that is served after the reset returns the same entry.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Event and ``IRQ_STATUS`` clear of the same bit in one cycle
     - The bit stays set, a set wins over a clear
   * - Commit and frame boundary in one cycle, in frame lock, no commit pending
     - The commit is pending and applies at the next boundary
   * - Commit while a commit is pending
     - The new commit replaces the pending set, and one ``COMMIT_DONE`` follows
   * - Commit during the drain of a mode change (link state 10)
     - The new commit replaces the pending set, the drain is not restarted, and the newest set is
       applied with the cold start at the end of the drain
   * - Commit in the cycle that applies the pending one, also at the end of a drain
     - The older set is applied, and the new one is pending for the next apply point
   * - Shadow write after a commit, before it applies
     - Not applied, the pending set keeps the values of the commit
   * - ``preset_n`` while a commit is pending
     - The commit applies as written. The committed set returns to the defaults, which the next
       ``rst_n`` loads
   * - ``rst_n`` while a commit is pending
     - The pending set is dropped, and the release loads the same values from the committed set
   * - Commit while ``rst_n`` is low
     - ``pslverr``, nothing is committed
   * - Frame lock lost while a commit is pending
     - Applied when the frame in progress at the output has ended, at once if none is
   * - Mode change commit and loss of signal in one cycle
     - The mode change wins, into the drain at a boundary or into the cold start at an empty output
   * - Mode change pending when loss of signal is declared
     - The set waits through the fade, and the first apply point after it takes it
   * - ``preset_n`` during an access
     - The access ends without ``pready`` and takes no log entry. If the requester still holds it
       after the reset, it is served as a new access.
   * - ``rst_n`` during a window access
     - The access completes with ``pslverr``
   * - Register read and a status change in the same cycle
     - The read returns the value before the change
   * - APB read of a histogram bin and an update of that bin
     - The read returns every update whose sample reached the histograms before the request
       cycle. The sample that reaches them in the request cycle is counted nowhere, in either
       histogram or in ``HIST_SAMPLES``, whatever histogram word is read.
   * - Two updates of one bin in consecutive cycles
     - Both count
   * - Histogram read during a clear sweep
     - ``pslverr``, log accesses are served
   * - ``HIST_COMMAND.CLEAR`` during a clear sweep
     - The sweep starts again from bin 0 and runs its full length
   * - ``HIST_COMMAND.CLEAR`` and a sample in the same cycle
     - The sample is not counted
   * - ``HIST_CONTROL.POL`` written while samples arrive
     - Samples that reach the histograms from the third cycle after the first access cycle of the
       write on are taken from the new polarization. Nothing is cleared, so software clears after
       changing it.
   * - ``rst_n`` during a clear sweep
     - The sweep starts again after the release
   * - ``JONES_CONTROL.CAPTURE`` in the cycle of a tap update
     - The snapshot takes all four taps of that cycle, so it is never torn. pol_demux updates all
       four in one cycle.
   * - A capture between reads of the four Jones registers
     - Later reads return the newer snapshot. ``JONES_STATUS.COUNT`` shows that a capture came
       between.
   * - ``JONES_CONTROL.CAPTURE`` or ``HIST_COMMAND.CLEAR`` while ``rst_n`` is low
     - Completes without error and has no effect
   * - Log entry and the log full, in a cycle that pops an entry
     - The new entry is dropped, ``OVERFLOW`` is set and ``LOG_OVERFLOW`` raised
   * - ``OVERFLOW`` clear and a dropped entry in the same cycle
     - ``OVERFLOW`` stays set
   * - Log read and an entry written in the same cycle
     - The read sees the log as it was before the entry, so a read of an empty log completes with
       ``pslverr``
   * - Log read and the end of a clip or fade run
     - Order free: the run's entry appears one cycle after its last cycle

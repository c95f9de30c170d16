Rate adapter
============

The rate adapter sits between ingest and timing recovery. At full rate it passes every block on.
In the /2 and /4 modes one or two half-band decimators bring the 4 or 8 samples per symbol of the
15.36 and 7.68 GBd signals back to 2, and an assembler packs the decimated samples of 2 or 4
input blocks into one block of ``ADC_PAR`` samples. Downstream then sees a valid block every
second or fourth cycle. The power of every block that leaves the assembler (or of every input
block at full rate) is measured, a digital gain brings the output RMS amplitude to
``cfg.agc_target``, and blocks whose power is below the loss-of-signal threshold are marked as
low power. The latency is 13 cycles at full rate, and the decimated modes add the filter and
assembly delay given under `Latency by mode`_. Every output leaves from a register of its own, so
timing recovery and the supervisor see no logic of this unit behind its ports.

Ports
-----

======= ============ ==========================================================================
Port    Direction    Description
======= ============ ==========================================================================
clk     in           Core clock
rst_n   in           Synchronous reset, active low
in      sink         ``scv_sample_if`` from ingest (``in.low_power`` is not used)
out     source       ``scv_sample_if`` to timing recovery, with the low-power flag set here
control rate_adapter ``scv_ctrl_if``: cfg and ctrl in, power, gain and settled out
======= ============ ==========================================================================

======================== ==============================================================
Field                    Use
======================== ==============================================================
cfg.agc_target           Output RMS amplitude in sample units (default 64)
cfg.rate                 ``RATE_FULL``, ``RATE_HALF`` (/2) or ``RATE_QUARTER`` (/4); code 3
                         acts as /4
ctrl.agc_run             The gain adapts while this is high and hold is low
ctrl.hold                Freezes the gain and the settled state
ctrl.cold_start          Returns the gain to 1.0 and clears settled
ctrl.snapshot            Copies the gain accumulator into the snapshot register
ctrl.promote             Copies the snapshot register into the saved gain
ctrl.warm_start          Loads the gain accumulator from the saved gain, clears settled
ctrl.los_threshold       Low-power threshold in the power format
power                    Power of the last valid block, held until the next
power_valid              High in the cycle in which a block and its power leave
power_sat                With power_valid, the block held at least one saturated sample
agc_gain                 Gain in Q4.12, unsigned (4096 is 1.0)
agc_settled              The gain has settled (rule below)
======================== ==============================================================

Half-band decimators
--------------------

Both modes use one half-band filter of 11 taps, of which the four even taps beside the center
are zero and are skipped::

   h = [2, 0, -9, 0, 39, 64, 39, 0, -9, 0, 2] / 128

The taps sum to 128, so the DC gain is exactly 1. Each product is a shift or a sum of shifts
(39 = 32 + 8 - 1, 9 = 8 + 1), and the symmetric pairs are added before they are scaled. For an
output centered on input sample ``x[c]``::

   s = 64*x[c] + 39*(x[c-1] + x[c+1]) - 9*(x[c-3] + x[c+3]) + 2*(x[c-5] + x[c+5])
   y = clamp(floor((s + 64) / 128), -512, 511)

The /2 mode runs one stage on the 61.44 GS/s input. The /4 mode runs a second, identical stage
on the output of the first. Every lane (XI, XQ, YI, YQ) is filtered on its own.

The filter was chosen for these bands:

========= ============== ======================= ================ =============================
Mode      Signal band    Passband ripple         Alias band       Alias rejection
========= ============== ======================= ================ =============================
/2        ±9.216 GHz     -0.07 to +0.07 dB       21.50 - 30.72    41.3 dB
                                                 GHz
/4        ±4.608 GHz     -0.08 to +0.05 dB       10.75 - 20.99    42.4 dB
                         (both stages)           and 26.11 -
                                                 30.72 GHz
========= ============== ======================= ================ =============================

The signal band is that of the 15.36 and 7.68 GBd signals with roll-off 0.2. The alias bands
hold every input frequency that folds into the signal band on decimation. The figures are
those of the exact coefficients. The required figures, which the tone sweep checks on the
bit-exact output, are a passband ripple within ±0.1 dB and an alias rejection of at least 40 dB.
The filter is a half-band, so its response at a quarter of the input rate is 0.5 (-6 dB). That
region lies between the signal band and the alias band, folds onto frequencies outside the
signal band, and is removed later by the equalizer.

Each stage keeps the last 10 samples of its input as history, taken only from valid input and
held across bubbles. The window of a valid input of ``K`` samples is the history followed by the
new samples, ``w[0]`` to ``w[K+9]``, and output ``j`` (0 to ``K/2 - 1``) is centered on
``w[2j + 5]``. An output therefore lags the newest input sample by at least 5 samples, which
is the look-ahead of the filter. The first stage sees ``K = ADC_PAR`` and the second
``K = ADC_PAR/2``, so in the reduced build (``K = 8``) the second stage's history spans more
than one input. The histories are reset to zero.

The saturation flag of an output is the OR of the flags of ``w[2j + 3]`` to ``w[2j + 7]``, the
center and its two neighbors on each side. The outer taps never set it, so an occasional clip
does not flag a whole filter span. The low-power flags of the input are not used.

Each stage is three register stages deep. The first adds the symmetric pairs and ORs the flags,
the second forms the shifted terms and adds them two levels deep, and the third makes the last
add, rounds and saturates. The rounding constant 64 enters as one of the terms, so no stage
holds more than two adds of at most 18 bits. A stage output is valid 3 cycles after its input.
Both stages run on every valid input in every mode, so a change of mode finds their histories
filled.

Block assembly
--------------

In the /2 mode every valid output of the first stage is one part of ``ADC_PAR/2`` samples, and
two parts make a block. In the /4 mode every valid output of the second stage is a part of
``ADC_PAR/4`` samples, and four parts make a block. Parts fill the block from sample 0 upward in
the order they arrive, and the block is valid in the cycle after its last part arrived. With a
valid input in every cycle the assembler therefore delivers a block every second or fourth
cycle, and a bubble at the input delays the next block by one cycle.

The assembler reads ``cfg.rate`` in every cycle. When it differs from the value of the cycle
before, a partly assembled block is dropped and the next part starts a new block. A block from
the assembler is passed on in any cycle in which ``cfg.rate`` is not ``RATE_FULL``, and an input
block is passed on directly in any cycle in which it is ``RATE_FULL``, so a block in flight
across a mode change is dropped, never mixed. For example, with a valid input in every cycle
from cycle 0 in the /2 mode, the first stage delivers parts in cycles 3, 4, 5 and so on, and
blocks are passed on in cycles 5, 7, 9 and so on. If ``cfg.rate`` changes to /4 in cycle 6, the
part of cycle 6 starts a new block. The second stage, which has run all along, delivers its
parts in cycles 6, 7, 8 and 9, and the first /4 block is passed on in cycle 10.

Blocks that are already in the power and gain pipeline when ``cfg.rate`` changes are dropped
ahead of the output registers, so timing recovery never sees a block of the old rate at the new
cadence. The drop acts in the cycle in which ``cfg.rate`` differs from the cycle before and in the
12 cycles after it, and the output registers pass it on a cycle later. ``out.valid``,
``power_valid``, ``power_sat`` and the low-power flag are therefore low in the 13 cycles after the
cycle of the change. Every block that entered the pipeline up to and including the cycle of the
change is dropped this way, and the gain control takes no update from its power. ``power`` itself
still shows the dropped block's value, which no unit reads without ``power_valid``. Note that the
output registers still pass a block in the cycle of the change itself, which timing recovery
drops. In the example above, the /2 block passed on in cycle 5, which would leave in cycle 18, is
dropped, and the first block to leave is the /4 block passed on in cycle 10, in cycle 23. A change
from full rate drops the input blocks of the 12 cycles before the change and of the cycle itself.
The register that holds the rate of the cycle before is loaded with ``cfg.rate`` by reset, so a
reset alone never starts a drop.

Latency by mode
---------------

The latency is counted from the input block that completes an output block.

======== ========================================= =========
Mode     Path                                      Cycles
======== ========================================= =========
full     input, power and gain                     13
/2       first stage 3, assembly 1, power and      17
         gain 13
/4       two stages 6, assembly 1, power and       20
         gain 13
======== ========================================= =========

Power format and estimate
-------------------------

Power is 16 times log2 of the mean square of the block's samples, rounded to an integer and
limited to 0 .. 511 (``POWER_W`` = 9 bits). A saturated sample counts as full scale, with a
square of 2^18, so a clipped burst never looks like a fade. The hardware forms it without a
divide, because the block holds ``4 * ADC_PAR`` samples, a power of two:

#. ``Q`` is the sum of the squares of all samples of the block, 28 bits.
#. ``L`` is the position of the leading one of ``Q`` and ``m`` the five bits below it, filled
   with zeros below bit 0.
#. ``power = 16 * (L - log2(4 * ADC_PAR)) + T[m]``, or 0 when ``Q`` is 0 or ``L`` is below
   ``log2(4 * ADC_PAR)`` (a mean square below 1).

``T[m] = round(16 * log2(1 + (m + 0.5) / 32))``::

   m     0  1  2  3  4  5  6  7  8  9 10 11 12 13 14 15
   T[m]  0  1  2  2  3  4  4  5  5  6  7  7  8  8  9  9
   m    16 17 18 19 20 21 22 23 24 25 26 27 28 29 30 31
   T[m] 10 10 11 11 11 12 12 13 13 14 14 14 15 15 15 16

The result lies within one step (0.19 dB) of the exact value. For example, a reduced-build block
with every sample at amplitude 64 has ``Q = 64 * 4096 = 2^18``, ``L = 18`` and power
``16 * (18 - 6) = 192``, which is 16 * log2(4096). A block of saturated samples reads 288.

The squares are one stage, the 512-input sum is a tree of nine stages with one add each (the
sums grow past 20 bits), the leading-one search is one stage, and the table and the threshold
compare are the last. The power and the flag then pass the output registers. The block itself
waits in a delay line so that it leaves in the same cycle as its own power, which is why the
latency is 13 cycles.

Gain control
------------

The gain is kept as a log value ``G``, 32 times log2 of the amplitude gain. This is the same
step as the power format, so the output power of a block is simply its input power plus ``G``.
The target power ``T_p`` is the power format applied to ``agc_target^2`` with no offset (192 for
the default target of 64). For every valid block, while ``ctrl.agc_run`` is high and
``ctrl.hold`` is low, the accumulator ``A`` (14-bit signed, ``G`` with 6 fraction bits) moves a
fraction ``2^-k`` of the way toward ``T_p`` minus the block power::

   e = 64 * (T_p - power) - A
   A = clamp(A + floor(e / 2^k), -8192, 8191)
   G = floor(A / 64)

The power is measured before the gain, so the gain does not feed back into its own measurement.
The only recursion is the accumulator, and the settling time in blocks is the same at every
signal level.

The loop is designed in cycles. At full rate ``k = 3``, so a step in input level decays by 7/8
per block. The /2 and /4 modes deliver a block every second or fourth cycle, so ``k`` is 2 and 1
there. A step then decays by 3/4 per two cycles and by 1/2 per four, against 0.77 and 0.59 at
full rate over the same cycles. ``k`` follows ``cfg.rate`` in the cycle of the update.

The linear gain is ``M[G mod 32]`` shifted left by ``floor(G / 32)`` (right, truncating, for a
negative exponent) with ``M[k] = round(4096 * 2^(k/32))``, 4096 to 8016. It is 16-bit unsigned
Q4.12 from 256 (1/16) to 64,128 (15.66). Each output sample is::

   y = clamp(floor((x * gain + 2048) / 4096), -512, 511)

and keeps its saturation flag.

``agc_settled`` is high once 8 updates in a row had ``|e| <= 1024``, that is the block power
within 16 steps (about 3 dB) of where the gain puts it on target. An update outside that range
clears it, and ``ctrl.cold_start`` clears it together with ``A``. While the gain does not adapt
(hold, or agc_run low) the settled state stays as it was. The tolerance is wide because the
power of a single block of the reduced build scatters by about 4 steps, while the gain itself,
smoothed over eight blocks, is much closer to its target.

Gain loop timing
----------------

Counting from the cycle in which a block is accepted (cycle 0):

===== =========================================================================
Cycle Event
===== =========================================================================
12    The power and the low-power flag are formed
13    ``power``, ``power_valid``, low-power flag and the block leave together,
      and ``T_p - power`` is registered
14    ``A`` holds the update
15    The new linear gain is registered
16    The copies of the gain for the multipliers are registered
===== =========================================================================

The gain is copied into one register for every 8 samples, so that no register drives every
multiplier of the block. A block is multiplied in its cycle 11 by the copy, which holds the gain
of cycle 10, so the power of the block accepted in cycle c first scales the block accepted in
cycle c + 5. The loop latency of the gain control is 5 cycles, and
the recursion of ``A`` is a single cycle. ``agc_target`` reaches ``T_p`` two cycles after it
changes. ``ctrl.hold``, ``ctrl.agc_run`` and ``ctrl.cold_start`` act on the update in cycle 13.

Saved gain and warm start
-------------------------

The supervisor keeps the gain of the last good lock for a warm reacquisition. Two registers of
the width of ``A`` hold it, the snapshot and the saved gain, and both are cleared only by
``rst_n``.

================ =================================================================
Pulse            Effect at the end of its cycle
================ =================================================================
ctrl.snapshot    The snapshot register takes ``A``
ctrl.promote     The saved gain takes the snapshot register. With a snapshot in the
                 same cycle it takes the older snapshot, and the snapshot register
                 the new ``A``.
ctrl.warm_start  ``A`` takes the saved gain, the settled count is cleared, and an
                 update in the same cycle is dropped
ctrl.cold_start  ``A`` and the settled count are cleared, the two registers are kept
================ =================================================================

A warm start loads ``A`` even while ``ctrl.hold`` is high, and the gain then stays frozen at
the loaded value until hold falls. The linear gain follows ``A`` two cycles later, as after any
update. The supervisor never pulses ``warm_start`` and ``cold_start`` in the same cycle. If it
did, the cold start would win.

Low-power flag
--------------

Every bit of ``out.low_power`` is set on a valid block whose power is below
``ctrl.los_threshold``, compared two cycles before the block leaves. The flag is zero on
cycles without a valid block. The flagged block is the one that was measured, so the demapper
can erase the first blocks of a fade before loss of signal is declared.

Reset
-----

While ``rst_n`` is low the input is ignored, and ``out.valid`` and ``power_valid`` are low from
the cycle after the first low ``rst_n`` until the first accepted block has gone through the
latency of its mode. Reset returns ``power`` to 0, the gain to 1.0, settled to low, the snapshot
and saved gain to zero (a gain of 1.0), the decimator histories to zero and the assembler to an
empty block. Blocks and parts in flight are dropped. A valid input in the first cycle after reset
is taken like any other, and in the /2 mode it is the first part of the first block.

In the chain there is one exception. The supervisor holds the default configuration (full rate) during
``rst_n`` and loads the committed one in the first cycle after the release, so with a committed rate
other than full rate ``cfg.rate`` changes in the second cycle after the release. That change drops the
full-rate block of the first cycle after the release, as any rate change drops the blocks in flight. A
cold start follows, so the gain control loses nothing it would keep.

Verification
------------

The testbench compares every output sample, flag, power, gain and settled value in every cycle
with a cycle model written from this section, in every rate mode. Checker assertions cover the
fixed latency from a block that goes on to its output unless a rate change drops it, no output
in the 13 cycles after a rate change, no valid output after a reset cycle,
decimated blocks never in consecutive cycles, the power leaving with its block, unchanged
saturation flags, a uniform low-power flag that agrees with the power and threshold, the gain
range, the gain frozen on hold unless a warm start loads it or ``rst_n`` was low in one of the two
cycles before, settled low after a cold or warm start, and the gain returned to 1.0 after a cold
start and after a reset cycle.

================================ ========================================================
Test                             What it checks
================================ ========================================================
test_power_estimate              300 random blocks from zero to saturated, against the model
                                 and within one step of a floating-point log
test_agc_step                    Input RMS of 30, 120 and 8: output RMS within 0.6 dB of
                                 the target, settled within 128 cycles of each step
test_agc_hold_and_cold_start     Gain and settled frozen on hold and with agc_run low,
                                 cold start returns 4096
test_reset_during_hold           rst_n of one, two and three cycles while the gain is held,
                                 the gain 4096 in the 20 cycles after each
test_low_power_flag              Flag on every sample of exactly the blocks below a
                                 threshold that changes midway, with bubbles
test_clipped_burst_after_fade    A full-scale clipped burst after a fade reads 288, never
                                 low power, the fade blocks are flagged
test_reset_and_first_cycle       Random start, reset under traffic, block in the first cycle
test_settle_tolerance_edges      Blocks 16 and 17 power steps either side of the target from
                                 a cold gain: an error of 1024 counts toward settled, 1088
                                 does not
test_agc_warm_start              Snapshot and promote in separate cycles and in one cycle,
                                 saved gain kept through a cold start, warm start under
                                 hold, settled cleared, saved gain cleared by reset
test_tone_sweep                  Tones across the signal band and the alias bands of both
                                 decimated modes with the gain at 1.0: ripple within
                                 ±0.1 dB, alias rejection at least 40 dB
test_half_rate_random            700 cycles of random blocks at /2 with clipped samples,
                                 bubbles and level steps, gain control running
test_quarter_rate_random         The same at /4 and then with rate code 3
test_decimated_gain_settling     Level steps at /2 and /4: output RMS within 0.6 dB of the
                                 target, settled within 128 cycles of each step
test_mode_change                 Changes between full rate, /2, /4 and code 3 on a block
                                 boundary and with a part in flight, with bubbles, and
                                 nothing out in the 13 cycles after each change
test_decimated_reset_mid_stream  Reset under traffic at /2 and /4, first output exactly 18
                                 and 23 cycles after the first block after reset
test_gain_limits                 The accumulator clamps at 1/16 and at 15.66
================================ ========================================================

All sixteen tests run in CI on the reduced build (``make test-rate_adapter``, about two minutes
with the build), and all pass. The power, step, /2, /4 and mode-change tests also run on the
full-size build outside CI (``make test-rate_adapter-full``), and all five pass. The unit's own
test run collects line and branch coverage.

========================================= =========================== ===================
Result (reduced build)                    Figure                      Required
========================================= =========================== ===================
Passband ripple at /2 (tone sweep)        -0.070 to +0.070 dB         within ±0.1 dB
Alias rejection at /2                     41.9 dB                     at least 40 dB
Passband ripple at /4                     -0.080 to +0.049 dB         within ±0.1 dB
Alias rejection at /4                     42.4 dB                     at least 40 dB
Settled after a level step, full rate     28 to 36 cycles             128 cycles
Settled after a level step, /2            41 to 49 cycles             128 cycles
Settled after a level step, /4            24 to 62 cycles             128 cycles
Output RMS after a step at /2 and /4      60.4 to 64.5 (64)           within 0.6 dB
Line coverage of the unit, own tests      247 of 247 lines (100%)     90%
========================================= =========================== ===================

========== ================================= ===============================
Build      Output RMS after a step (target)  Settled after the step
========== ================================= ===============================
Reduced    64.0 to 64.1 (64)                 28 to 36 cycles
Full size  63.1 to 63.5 (64)                 27 to 37 cycles
========== ================================= ===============================

The tone sweep measures each tone on the bit-exact output with a little noise added to the input
(1 LSB RMS), so that the rounding of a small aliased tone does not correlate with it, and averages
the power over the four lanes. The alias figures agree with those of the exact coefficients
within the measurement scatter of a few tenths of a dB.

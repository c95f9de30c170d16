Rate adapter
============

The rate adapter sits between ingest and timing recovery. It measures the power of every valid
block, applies a digital gain that brings the output RMS amplitude to ``cfg.agc_target``, and
marks blocks whose power is below the loss-of-signal threshold as low power. This release has
the full-rate path only. The half-band decimators of the /2 and /4 modes will sit between the
input and the power estimate, so that the power, the gain and the low-power flag all work on
the decimated blocks. The latency at full rate is 12 cycles from ``in.valid`` to ``out.valid``
in both builds.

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
cfg.rate                 Not used in this release, every mode runs at full rate
ctrl.agc_run             The gain adapts while this is high and hold is low
ctrl.hold                Freezes the gain and the settled state
ctrl.cold_start          Returns the gain to 1.0 and clears settled
ctrl.los_threshold       Low-power threshold in the power format
power                    Power of the last valid block, held until the next
power_valid              High in the cycle in which a block and its power leave
power_sat                With power_valid, the block held at least one saturated sample
agc_gain                 Gain in Q4.12, unsigned (4096 is 1.0)
agc_settled              The gain has settled (rule below)
======================== ==============================================================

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
compare are the last. The block itself waits in a delay line so that it leaves in the same
cycle as its own power, which is why the latency is 12 cycles and not 4.

Gain control
------------

The gain is kept as a log value ``G``, 32 times log2 of the amplitude gain. This is the same
step as the power format, so the output power of a block is simply its input power plus ``G``.
The target power ``T_p`` is the power format applied to ``agc_target^2`` with no offset (192 for
the default target of 64). For every valid block, while ``ctrl.agc_run`` is high and
``ctrl.hold`` is low, the accumulator ``A`` (14-bit signed, ``G`` with 6 fraction bits) moves an
eighth of the way toward ``T_p`` minus the block power::

   e = 64 * (T_p - power) - A
   A = clamp(A + floor(e / 8), -8192, 8191)
   G = floor(A / 64)

The power is measured before the gain, so the gain does not feed back into its own measurement.
The only recursion is the accumulator, and the settling time in blocks is the same at every
signal level. A step in input level decays by 7/8 per valid block.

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
12    ``power``, ``power_valid``, low-power flag and the block leave together
13    ``T_p - power`` is registered
14    ``A`` holds the update
15    The new linear gain is registered
===== =========================================================================

A block is multiplied in its cycle 10, so the power of the block accepted in cycle c first
scales the block accepted in cycle c + 5. The loop latency of the gain control is 5 cycles, and
the recursion of ``A`` is a single cycle. ``agc_target`` reaches ``T_p`` two cycles after it
changes. ``ctrl.hold``, ``ctrl.agc_run`` and ``ctrl.cold_start`` act on the update in cycle 13.

Low-power flag
--------------

Every bit of ``out.low_power`` is set on a valid block whose power is below
``ctrl.los_threshold``, compared in the cycle before the block leaves. The flag is zero on
cycles without a valid block. The flagged block is the one that was measured, so the demapper
can erase the first blocks of a fade before loss of signal is declared.

Reset
-----

While ``rst_n`` is low the input is ignored, and ``out.valid`` and ``power_valid`` are low from
the cycle after the first low ``rst_n`` until 12 cycles after the first accepted block. Reset
returns ``power`` to 0, the gain to 1.0 and settled to low.

Verification
------------

The testbench compares every output sample, flag, power, gain and settled value in every cycle
with a cycle model written from this section. Checker assertions cover the fixed latency,
no valid output after a reset cycle, the power leaving with its block, unchanged saturation
flags, a uniform low-power flag that agrees with the power and threshold, the gain range, and
the gain frozen on hold and returned to 1.0 after a cold start.

================================ ========================================================
Test                             What it checks
================================ ========================================================
test_power_estimate              300 random blocks from zero to saturated, against the model
                                 and within one step of a floating-point log
test_agc_step                    Input RMS of 30, 120 and 8: output RMS within 0.6 dB of
                                 the target, settled within 128 cycles of each step
test_agc_hold_and_cold_start     Gain and settled frozen on hold and with agc_run low,
                                 cold start returns 4096
test_low_power_flag              Flag on every sample of exactly the blocks below a
                                 threshold that changes midway, with bubbles
test_clipped_burst_after_fade    A full-scale clipped burst after a fade reads 288, never
                                 low power, the fade blocks are flagged
test_reset_and_first_cycle       Random start, reset under traffic, block in the first cycle
test_settle_tolerance_edges      Blocks 16 and 17 power steps either side of the target from
                                 a cold gain: an error of 1024 counts toward settled, 1088
                                 does not
================================ ========================================================

All seven tests run in CI on the reduced build (``make test-rate_adapter``, under a minute with
the build), and all seven pass. The power and step tests run on the full-size build outside CI
(``make test-rate_adapter-full``, about a minute), and both pass. Line and branch coverage has
not been measured yet.

========== ================================= ===============================
Build      Output RMS after a step (target)  Settled after the step
========== ================================= ===============================
Reduced    64.0 to 64.1 (64)                 28 to 36 cycles
Full size  63.1 to 63.5 (64)                 27 to 37 cycles
========== ================================= ===============================

Known issues
------------

* ``cfg.rate`` other than ``RATE_FULL`` runs at full rate, because the half-band decimators
  are not built yet.
* The latency is 12 cycles, so ``RATE_LAT`` in the shared package (4) does not describe this
  unit.

Ingest
======

The ingest unit takes the four ADC lanes (XI, XQ, YI, YQ), ``ADC_PAR`` 8-bit codes each per
cycle, and hands the rate adapter one block of 10-bit samples per accepted block. On the way
every lane is delayed by a whole and a quarter-sample amount to remove the skew between lanes,
its DC offset is removed, and in each polarization Q is made orthogonal to I. Every code of
-128 or +127 sets a saturation flag that travels with its sample, and the saturated codes are
counted per lane. The latency is ``INGEST_LAT`` = 6 cycles from ``adc_valid`` to ``out.valid``
in both builds.

Ports
-----

============== ========= =====================================================================
Port           Direction Description
============== ========= =====================================================================
clk            in        Core clock
rst_n          in        Synchronous reset, active low
adc_valid      in        The ADC block in ``adc_data`` is valid
adc_data       in        4 lanes x ``ADC_PAR`` signed codes, sample 0 the oldest
out            source    ``scv_sample_if``: valid, data, sat, low_power (always zero here)
control        ingest    ``scv_ctrl_if``: cfg and ctrl in, clip_count and clip_event out
============== ========= =====================================================================

========================= ===============================================================
Field                     Use
========================= ===============================================================
cfg.skew_int[lane]        Whole-sample delay of the lane, 0 to 15
cfg.skew_frac[lane]       Quarter-sample delay of the lane, 0 to 3 (0, 1/4, 1/2, 3/4)
ctrl.hold                 Freezes the DC and orthogonalization estimates
clip_count[lane]          Saturated codes of the lane, free-running 16 bits, wraps
clip_event                High in a cycle in which a counter advanced
========================= ===============================================================

Sample format
-------------

An output sample is four times the code, so it carries two fraction bits (quarter codes). With
no skew and the estimates at zero, code -37 leaves as -148, and the saturated codes -128 and
+127 leave as -512 and +508. After the corrections every sample is saturated to the 10-bit
range -512 to 511.

Pipeline
--------

We count cycles from the cycle in which ``adc_valid`` is high and ``rst_n`` is high (cycle 0).

===== ====================================================================================
Cycle Register stage
===== ====================================================================================
1     Input codes, saturation flags and skew fields
2     Whole-sample delay, one 16-way selection per sample over history and block
3     Interpolator sum and the flag of the main taps
4     Rounding to quarter codes and DC subtraction in one add
5     Product of the orthogonalization coefficient and I
6     Q minus the rounded product, saturation to 10 bits, ``out.valid``
===== ====================================================================================

The skew fields are registered together with the codes, so a block is deskewed with the skew of
the cycle in which it was accepted, and a change of skew applies to whole blocks.

Deskew
------

Number the valid codes of one lane in order since reset (sample ``n`` of the ``b``-th accepted
block is ``k = b * ADC_PAR + n``). Output sample ``k`` of that lane is the lane signal at time
``k - 1 - d - f/4``, where ``d`` is ``skew_int`` and ``f`` is ``skew_frac``. The extra sample of
delay is common to every lane and lets the interpolator use ``x(k - d)`` without waiting for the
next block.

Each lane keeps the last 18 codes and flags of earlier valid blocks, so every delay reaches back
across block boundaries, over two earlier blocks in the reduced build. The history is cleared
to code 0 with no flag by ``rst_n``, and bubbles leave it unchanged.

The quarter delays come from a four-tap cubic Lagrange interpolator over
``p0 .. p3 = x(k-d-3), x(k-d-2), x(k-d-1), x(k-d)``. Its coefficients are exact in 1/128:

===== ================================ ==============================
f     Coefficients on p0, p1, p2, p3   Flag from
===== ================================ ==============================
0     0, 0, 128, 0                     p2
1     -5, 35, 105, -7                  p1 or p2
2     -8, 72, 72, -8                   p1 or p2
3     -7, 105, 35, -5                  p1 or p2
===== ================================ ==============================

With ``S`` the sum of the products (in 1/128 codes), the deskewed sample in quarter codes is
``floor((S + 16) / 32)``, which for f = 0 is exactly four times the code. The coefficients sum
to more than one in magnitude, so an interpolated sample can overshoot to about 608 quarter
codes before the final saturation.

Saturation flag
---------------

A sample carries the flag of its main taps only, as the table above shows (p2, or the two
samples around the interpolation point). The clipping analysis in chapter 3.3 of the reference
finds occasional light clipping harmless, so ORing the flag over all four taps would only erase
good symbols downstream. DC removal and orthogonalization leave the flags alone. The corrected Q
of a polarization also depends on its I sample, but downstream units combine the I and Q flags
of a symbol, so we keep the flags per lane.

DC removal
----------

The deskewed sample is rounded and the applied DC estimate ``D`` (12-bit signed, quarter
codes) subtracted in one step::

   y = floor((S + 16 - 32 * D) / 32)

Each lane has an accumulator ``A`` with ``F = log2(ADC_PAR) + 7`` fraction bits. The sum of
``y`` over a valid block is added to ``A`` once the adder tree has formed it, unless
``ctrl.hold`` is high in that cycle. ``D`` is ``A`` rounded half up to an integer. The loop gain
is 2^-7 of the block mean per valid block, so an offset decays with a time constant of 128 valid
blocks, about 16,000 samples per lane. The block sum of a block accepted in cycle c enters ``A``
at the end of cycle c + 8, and ``D`` follows a cycle later. The new ``D`` is first applied to
the block accepted in cycle c + 7, which is the DC loop latency.

I/Q orthogonalization
---------------------

In each polarization the unit removes the part of Q that is correlated with I
(Gram-Schmidt without the amplitude normalization)::

   I' = sat(y_I)
   Q' = sat(y_Q - floor((C * y_I + 1024) / 2048))

``C`` is a 12-bit coefficient in Q1.11, and ``sat`` limits to -512 .. 511. An accumulator ``B``
with ``G = log2(ADC_PAR) + 21`` fraction bits, limited to -1 .. 1 - 2^-G, adds the block sum
of ``I' * Q'`` of every valid block unless ``ctrl.hold`` is high in that cycle. ``C`` is ``B``
rounded half up to 11 fraction bits and limited to 2047. The fixed point settles where the
outputs are uncorrelated, that is ``C = E[y_I y_Q] / E[y_I^2]``.

There is no divide, so the loop gain per valid block is the mean square of I' times 2^-21. At
an I amplitude of 32 codes RMS (128 quarter codes) that is 2^-7, and it stays stable up to
full-scale signals, where it is about 2^-4. A weak signal adapts more slowly. The correlation
of a block accepted in cycle c enters ``B`` at the end of cycle c + 14 and ``C`` two cycles
later, and the new ``C`` is first applied to the block accepted in cycle c + 12. The
orthogonalization loop latency is therefore 12 cycles.

Clip counters
-------------

Each lane counts the saturated codes of every accepted block into a 16-bit counter that wraps.
The counter includes a block from cycle 6, the cycle in which the block leaves, and
``clip_event`` is high in that cycle when any lane of the block had a saturated code. A full
clipped lane adds ``ADC_PAR`` per block, so software that reads the counters should take
differences often enough to see fewer than 65,536 clips between reads.

Reset and hold
--------------

While ``rst_n`` is low the ADC input is ignored, and ``out.valid`` is low from the cycle after
the first low ``rst_n`` until 6 cycles after the first accepted block. ``rst_n`` clears the
history, both estimates and the clip counters, so a block accepted in the first cycle after
reset sees a zero history. The unit has no other reset. ``ctrl.hold`` stops the estimates and
nothing else, and ``ctrl.cold_start`` is not used here, because the DC offsets and the I/Q skew
belong to the receiver front end, not to the link.

Verification
------------

The testbench compares every output sample, flag, counter and event in every cycle with a cycle
model written from this section. Checker assertions cover the fixed latency of ``out.valid``,
no output valid after a reset cycle, each saturation flag against its main taps at the matching
input position, and counters that advance by at most ``ADC_PAR`` per cycle, only with
``clip_event``.

=============================== ==========================================================
Test                            What it checks
=============================== ==========================================================
test_reset_and_first_cycle      Random start, reset under traffic, block in the first cycle
test_deskew                     All 64 delays across block boundaries with the estimates held
                                at zero, also against a floating-point Lagrange reference
                                (within half a quarter code)
test_dc_removal                 Offsets of +20, -15, +7 and -30 codes removed to a mean below
                                one code, held on hold, removed again after it
test_orthogonalization          I/Q correlation of 0.35 and -0.25 removed to below 0.03,
                                coefficient frozen on hold
test_clip                       Flags and counts with a full-scale clipped burst after a fade,
                                counter wrap
test_random_traffic             Bubbles, hold, skew changes, clipping and a reset together
=============================== ==========================================================

The reduced build (``ADC_PAR`` = 16) runs all six tests in CI (``make test-ingest``, under a
minute with the build), and all six pass. The full-size build runs the reset and deskew tests
outside CI (``make test-ingest-full``, about three minutes, most of it the build), and both
pass. Line and branch coverage has not been measured yet.

Monitor
=======

The monitor (``scv_monitor``) gathers what software reads from the datapath and estimates the
noise and signal amplitude of each polarization. It counts pilots, pilot errors, slips and frames, snapshots the status of every
unit into ``scv_status_t`` for the register block, merges the interrupt causes into one event vector,
and sends the demapper the LLR scale of each polarization. It also answers the datapath window. The
histograms, the Jones-matrix snapshot and the logs come in the next release.

Ports
-----

========= ========= ======================================================================
Port      Direction Description
========= ========= ======================================================================
clk       in        Core clock
rst_n     in        Synchronous datapath reset, active low
cpe_tap   monitor   ``scv_sym_if`` after the phase estimator, not used in this release
frame_tap monitor   ``scv_sym_if`` after the frame unit, source of the noise estimate
control   monitor   ``scv_ctrl_if``: status of every unit in, noise variance and LLR scale out
registers datapath  ``scv_reg_if``: status, events, ready and window answers out
========= ========= ======================================================================

Parameters: ``LANES`` (65 or 9), ``MON_LANES`` (sampled lanes per polarization, 4) and
``WINDOW_LOG2`` (valid blocks per estimate as a power of two, 8).

Noise variance
--------------

We estimate the noise from the decision error of the symbols that leave the frame unit. Only lanes
0 to ``MON_LANES`` - 1 of each block are used, because 1,024 symbols per estimate are plenty and
the rotation costs three multipliers per lane. Each symbol is turned back by its own ``phase`` field
and then folded into the first quadrant, which takes the decision by the signs of the rotated
components. Folding makes the estimate blind to the quadrant correction and the polarization swap,
so the frame unit's corrections need not be applied first.

The rotation uses the top 8 bits of the phase, rounded (``(phase + 2) >> 2``), and a quarter-wave
table of ``round(127 cos(2πk/256))``. With ``c`` = cos and ``d`` = -sin of the phase, and the symbol
``a + jb``, the three-multiplier form gives ``k1 = c(a + b)``, ``k2 = a(d - c)`` and ``k3 = b(c + d)``,
and the rotated symbol is ``x = (k1 - k3 + 64) >> 7`` and ``y = (k1 + k2 + 64) >> 7`` (arithmetic
shifts). The table's gain of 127/128 lowers both the amplitude and the noise by 0.07 dB and is not
corrected.

Per symbol we add an amplitude ``|x| + |y|`` and an energy ``x² + y²`` (in BPSK ``2|x|`` and
``2x²``, because the quadrature part carries no signal). The sums over the sampled lanes of
``2^WINDOW_LOG2`` valid blocks give ``A`` and ``E``, over ``2N`` components with
``N = MON_LANES × 2^WINDOW_LOG2`` = 1,024 symbols. A block is left out, and does not count toward
the window, when any of its sampled lanes has ``sat``, ``erased`` or ``low_power`` set. The window
of each polarization runs on its own.

At the end of a window, with ``L = log2(N) = 10``:

* ``mean = A >> (L - 7)``, the mean folded component with 8 fraction bits
* ``mean_square = E << (15 - L)``, the mean square component with 16 fraction bits
* ``variance = max(mean_square - mean², 0)``, 16 fraction bits
* ``noise_var = min(variance >> 16, 65535)``

``noise_var`` is therefore the noise variance per component, in squared symbol LSBs, truncated. The
complex noise variance is twice that. We keep 8 fraction bits on the mean because its rounding
error reaches the variance multiplied by twice the mean, and with 2 fraction bits that alone was
worth 90 LSB² at an amplitude of 180. At high SNR the estimate reads a little high, about 2 LSB²,
from the 8-bit phase of the rotation. At low SNR the fold at the decision boundary makes it read low,
which is the usual bias of a decision-directed estimate.

The mean goes out as ``signal_amplitude = min(mean >> 2, 65535)``, the mean folded component in
symbol LSBs with 6 fraction bits, updated in the same cycle as ``noise_var``. Software forms the
SNR per component as ``(signal_amplitude / 64)² / noise_var``. For example, an amplitude of 180 at
σ = 20 reads about 11,430 and 401, which gives 79.5 (19.0 dB). The pilot error ratio is the
difference of ``pilot_errors`` over the difference of ``pilot_count`` between two reads.

LLR scale
---------

The LLR of a Gray bit from a received component ``y`` is ``2 m y / σ²`` in nats, where ``m`` is the
mean folded amplitude and ``σ²`` the per-component noise variance. The demapper forms

``LLR = sat7((y × llr_scale + 512) >> 10)``

with ``y`` in symbol LSBs after its own final rotation, saturating to -7 to +7, as its section
states. The monitor sends

``llr_scale = min(round(2^9 × m / σ²), 255)`` (8 bits, unsigned)

so one LLR step is 4 nats. At the operating point of pre-FEC BER 10^-3 (``m/σ`` = 3.09) and an
amplitude of 180, ``llr_scale`` is 27 and a symbol at the nominal amplitude gets an LLR of 4.8,
which leaves room on both sides of the 4-bit range. The scale saturates when ``m/σ²`` exceeds 0.5,
that is above 19.5 dB per component at an amplitude of 180, where every LLR saturates anyway.

The division is done with a small table. The variance is normalized to a 5-bit mantissa ``M``
(16 to 31) at the position ``p`` of its leading one, and

``llr_scale = min(round(mean × R[M] × 2^(11 - p)), 255)`` with ``R[M] = round(1024 / M)``,

where a right shift rounds half up. A variance of zero gives 255. The mantissa is truncated, so the
scale can read up to about 6% high. The three outputs are updated a few cycles after the last block
of a window. After ``rst_n`` the variance and the amplitude are 0 and the scale is 32 until the
first window of 256 valid, unflagged blocks has completed, in both builds.

Readouts and counters
---------------------

The status snapshot is registered, one cycle behind its sources. Link state, fade and frame lock
come from the supervisor and the frame unit, clip counts from ingest, power and gain from the rate
adapter, the frequency readouts from the frequency estimator, and the quadrant correction and swap
from the frame unit. The monitor keeps these 16-bit counters, which wrap and are cleared only by
``rst_n``:

* ``pilot_count`` per polarization, which adds ``control.pilot_count`` (0 to 3 judged pilots per
  block)
* ``pilot_errors`` per polarization, which adds ``pilot_error_count`` in the same way
* ``slip_count``, one per ``slip_event``
* ``frame_count``, one per valid block of ``frame_tap`` with ``frame_first`` on any X lane

Events
------

``registers.event_pulse`` is ``sup_event``, with ``slip_event`` ORed into ``IRQ_SLIP`` and
``clip_event`` into ``IRQ_CLIP``, registered once, so every cause reaches the register block one
cycle after its source pulse.

Window and ready
----------------

``datapath_ready`` is low during ``rst_n`` and rises in the second cycle after the release. The
histogram clear sweep has length zero in this release, and will be the number of bins to clear when
the histograms exist. Every window request is answered with ``window_err`` in the next cycle, and
``window_ack`` stays low.

Tests
-----

``make test-monitor`` runs ``dv/unit/monitor/test_monitor.py`` on the 9-lane build. The noise test
compares against ``noise_model.py``, a bit-exact model written from this section.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``noise_variance``
     - Synthetic QPSK at noise σ of 8, 20, 40, 58 and 60 LSB and BPSK at 25, with a random phase
       per symbol, 10% bubbles and random flagged lanes, on both polarizations. ``noise_var``,
       ``signal_amplitude`` and ``llr_scale`` must equal the model bit for bit, ``signal_amplitude``
       must lie within 2% of the true amplitude for σ up to 20, ``noise_var`` must lie within 12% of the true
       variance for σ up to 40, and ``llr_scale`` within 15% of ``2^9 m/σ²``.
   * - ``events_counters_status``
     - 600 random cycles of events, status, pilots, slips, frame starts and window requests, with
       both pilot counters against a count kept by the test, then ``rst_n`` alone with
       ``datapath_ready`` low in the first cycle after it and every counter cleared

Result of the last run: 2 passed, 0 failed. The checker ``scv_monitor_checker`` asserts the
one-cycle window answer, that no answer comes without a request, that ready stays high and is low
after a reset cycle, and the event merge. Not run: the full-size build (65 lanes), which only
changes the frame-start OR.

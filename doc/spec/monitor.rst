Monitor
=======

The monitor (``scv_monitor``) gathers what software reads from the datapath. It estimates the noise,
signal amplitude and SNR of each polarization, counts pilots, pilot errors, slips and frames, keeps
a pilot error count per window, snapshots the status of every unit into ``scv_status_t`` for the
register block, merges the interrupt causes into one event vector, and sends the demapper the LLR
scale of each polarization. It also holds the Jones-matrix snapshot, the constellation and
correlation histograms and the clip and fade logs, and it answers the datapath window.

Ports
-----

========= ========= ======================================================================
Port      Direction Description
========= ========= ======================================================================
clk       in        Core clock
rst_n     in        Synchronous datapath reset, active low
cpe_tap   monitor   ``scv_sym_if`` after the phase estimator, not used
frame_tap monitor   ``scv_sym_if`` after the frame unit, source of the noise estimate
control   monitor   ``scv_ctrl_if``: status and center taps in, noise variance and LLR scale out
registers datapath  ``scv_reg_if``: requests and completions in, status, events, ready and window
                    answers out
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
the window, when any of its sampled lanes has ``sat``, ``burst``, ``erased`` or ``low_power`` set.
A ``burst`` symbol took clipped samples in the equalizer's outer taps, so its error is not noise. The window
of each polarization runs on its own. Because the window counts valid blocks, an estimate covers
the same 1,024 symbols at every rate and takes 256, 512 or 1,024 cycles at 30.72, 15.36 and
7.68 GBd when no block is left out.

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
σ = 20 reads about 11,430 and 401, which gives 79.5 (19.0 dB). In BPSK the whole symbol amplitude
lies on one axis, so at the same symbol energy and noise the amplitude reads √2 times the QPSK
component and the ratio 3 dB higher, which is Es/σ² of the BPSK symbol. The pilot error ratio is the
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
scale can read up to about 6% high. ``noise_var`` and ``signal_amplitude`` are updated together a
few cycles after the last block of a window, and ``llr_scale`` exactly three cycles after them. After
``rst_n`` the variance and the amplitude are 0 and the scale is 32 until the first window of 256
valid, unflagged blocks has completed, in both builds.

SNR
---

The SNR readout turns ``signal_amplitude`` (``A``, 6 fraction bits) and ``noise_var`` (``V``) of
each polarization into the SNR per component, ``(A/64)² / V``, in steps of 1/16 dB. We take both to
log2 with six fraction bits and multiply the difference by a constant, so no divider is needed.

For a nonzero 16-bit value ``v`` with its leading one at bit ``p``, ``m`` is the six bits below the
leading one, ``(v << (15 - p)) >> 9`` modulo 64, and ``L(v) = 64p + T[m]`` with
``T[k] = round(64 log2(1 + k/64))``. Then

``D = 2 L(A) - L(V) - 768`` and ``SNR = (D × 49321 + 32768) >> 16`` (arithmetic shift),

where 768 removes the six fraction bits of the amplitude and 49321 is ``160 log10(2) / 64`` in units
of 2^-16. The readout is 0 while ``A`` is 0 (after ``rst_n`` and until the first noise window) and
32767 when ``A`` is nonzero and ``V`` is 0. The six-bit mantissas and the table put the readout
between 0.22 dB below and 0.15 dB above the exact ratio of its inputs. For example, ``A`` = 11,430
and ``V`` = 401 (the example of the noise section) give ``L(A)`` = 862, ``L(V)`` = 553, ``D`` = 403
and a readout of 303, which is 18.94 dB against the exact 19.01 dB. Software reads the word as
signed and divides by 16. The pipeline is five cycles long and runs continuously from the registered
``A`` and ``V``, so the readout settles five cycles after each noise window.

Pilot error window
------------------

Per polarization, the monitor adds ``pilot_count`` and ``pilot_error_count`` of every cycle into a
window. In the cycle in which the window holds 4,096 or more judged pilots, its error count becomes
``pilot_ber`` and the window starts again empty. A window therefore covers 4,096 to 4,098 pilots,
and the pilot symbol error ratio is ``pilot_ber`` / 4,096 to within 0.05%. A wrong pilot is a
quadrant error of one QPSK symbol, and with Gray labels nearly all of those cost one bit in two, so
the pilot bit error ratio is about half the symbol error ratio. In BPSK a wrong pilot is a half
turn and costs its one bit, so the two ratios are equal. ``pilot_ber`` is 0 until the first
window has completed after ``rst_n`` (about 33 frames, at any rate).

Jones-matrix snapshot
---------------------

pol_demux drives ``eq_center_tap[p][q]``, the short center tap ``w_pq[4]`` of output ``p`` and input
``q`` (12 bits per part), and updates all four taps in one cycle. A one-cycle ``jones_capture``
request from the register block copies all eight parts into the snapshot at the end of that cycle.
The snapshot therefore holds the taps of exactly one cycle, before or after any update, and is never
torn. It changes only on the next capture, however long software takes to read the four registers.
A capture in the cycle of a tap update takes the taps that pol_demux drives in that cycle, which are
the updated ones. ``jones_valid`` is set by the first capture after ``rst_n``, and the 8-bit
``jones_count`` counts captures and wraps, so software can tell whether a capture came between two
reads. ``rst_n`` clears the snapshot and a capture while ``rst_n`` is low is lost.

Histograms
----------

Both histograms count the same samples: lane 0 of the polarization that ``hist_pol`` selects, after
the rotation of the noise estimator (``x``, ``y`` before folding), one sample per valid block. A
block that the noise estimator leaves out (any sampled lane with ``sat``, ``burst``, ``erased``
or ``low_power``) is left out here too. A symbol that leaves the frame unit in cycle ``t`` reaches the
histograms in cycle ``t + 6``.

.. list-table::
   :header-rows: 1

   * - Histogram
     - Bins
     - Bin of a sample
   * - Constellation
     - 1,024 (32 × 32)
     - ``32 c(y) + c(x)`` with ``c(v) = min(max(v >> 4, -16), 15) + 16``, so 16 LSB per bin and the
       outer bins take everything beyond ±256
   * - Correlation
     - 256
     - ``min(r >> 2, 255)`` with ``r = |x| + |y|`` (QPSK) or ``2|x|`` (BPSK), the correlation of the
       sample with its own decision, 4 LSB per bin

On a static QPSK link in lock, ``x`` and ``y`` are the decision point plus the noise of the link, so
the correlation histogram is close to a normal distribution with mean ``2m`` and standard deviation
``√2 m / √ρ``, where ρ is Es/N0 and ``m`` the mean folded component. The decision-directed equalizer
minimizes the error against decision points of radius 256 LSB, which scales signal and noise
together by ``ρ / (1 + ρ)``. With the table's gain of 127/128 this gives ``m = 179.6 ρ / (1 + ρ)``
LSB. The width of the histogram is set by the link, so at a moderate SNR many samples lie well
away from the peak:

======== ================== ================== ======================================
Es/N0    Mean of ``r``      Standard deviation Share within ±12 bins of the mean's bin
======== ================== ================== ======================================
10 dB    326.6 LSB (bin 81) 73.0 LSB           51%
14 dB    345.5 LSB (bin 86) 48.7 LSB           70%
18 dB    353.6 LSB (bin 88) 31.5 LSB           89%
20 dB    355.7 LSB (bin 88) 25.1 LSB           95%
======== ================== ================== ======================================

The chain adds some noise of its own, from quantization, the equalizer and the phase estimate, so the
histogram reads a little wider than the table. On a static link at Es/N0 from 10 to 18 dB and with at
least 800 samples, the mean of ``r`` lies within 2% of ``2m``, and the SNR of the spread lies between
1.5 dB below and 0.5 dB above Es/N0. We take the SNR of the spread as ``mean² / (2 (variance - 4²/12))``
over the bin centres ``4b + 1.5``, where the last term removes the width of the bins. A histogram
that is clearly narrower than this at a known Es/N0 is a fault, because no receiver takes out the
noise of the link.

Each bin is a 32-bit count that saturates at 2^32 - 1. A RAM word holds two neighbouring bins, bin
``2k`` in bits 31:0 and bin ``2k + 1`` in bits 63:32 of word ``k``, so the histograms are a
``scv_ram_1r1w`` of 512 × 64 and one of 128 × 64. The RMW needs a read and a write in every cycle, so
both are two-port RAMs. In synthesis the wrapper tiles them onto 8 and 2 of the platform's 64 × 64
register files, selected by the upper address bits, and every file is used at its full width.
``hist_samples`` counts the samples taken since the last clear and saturates in the same way. At full
rate one sample is taken per valid block, so a bin saturates after 9 s at the earliest.

An update is a read-modify-write over two cycles. In the cycle in which a sample arrives, the word
of its bin is read. In the next cycle the bin's count is incremented and the whole word is written
back, with the other bin as it was read. The RAM returns the old word when a word is read in the
cycle in which it is written, so the word written in the cycle before is forwarded whenever its word
address matches. Two updates of one bin, or of the two bins of one word, in consecutive cycles
therefore both count, and any longer run does too. The correlation histogram works the same way with its own RAM.

A window read of a bin takes the read port in its request cycle and gets the same forwarding. The
sample that arrives in that cycle waits one cycle and is counted in the next one, unless that cycle
brings a sample or a histogram read of its own, in which case the waiting sample is dropped from
both histograms and from ``hist_samples``. So a read returns every update whose sample arrived
before the request cycle. At 15.36 and 7.68 GBd a sample never follows a sample, and an APB
access takes at least two cycles, so a read never costs a sample there. Software that polls bins
every fourth cycle at 7.68 GBd would otherwise meet every sample and stop the histograms. At full
rate the waiting sample is dropped unless a bubble follows, so one read every four cycles, the
fastest the APB allows, skips at most one sample in four. Software that needs the exact loss can
compare ``hist_samples`` with the number of valid blocks.

The clear sweep writes zero to word ``k`` of both RAMs in its cycle ``k``, for ``k`` = 0 to 1,023
(the constellation RAM ignores ``k`` above 511 and the correlation RAM ``k`` above 127). It lasts 1,024 cycles in both builds, because the
histograms have the same size in both. It runs after every ``rst_n`` and after every ``hist_clear``
request. While it runs no sample is counted and an update in flight is dropped, and a window access
to the histogram area is answered with an error. A clear request also zeroes ``hist_samples`` and
restarts a sweep that is running. The sweep after ``rst_n`` starts in the first cycle after the
release, and ``datapath_ready`` rises in cycle 1,025 after the release, when it is done. A requested
sweep starts in the cycle after the request and leaves ``datapath_ready`` high.

Logs
----

There are two logs, one for clips and one for fades, each a FIFO of 64 entries in a
``scv_ram_1r1w`` of 64 × 64. An entry stands for one run of consecutive cycles in which the event
input was high: ``clip_event`` from ingest for the clip log and the ``fade`` level from the supervisor
for the fade log. It holds the start time, the value of ``TIME`` in the first cycle of the run, and
the length of the run in cycles, saturating at 2^32 - 1. ``TIME`` counts cycles from 0 in the first
cycle after ``rst_n`` is released and wraps after 2^32 cycles (8.9 s). Times and lengths are in
cycles at every rate. Ingest sees the ADC in every cycle whatever the rate, so a clip run is as long
as the clipped input, while the fade level follows valid power blocks, so at 7.68 GBd a fade entry
starts and ends on the 4-cycle block grid. The entry is written in the
first cycle after the run and can be read from the cycle after that. A run in progress is not in
the log yet, and ``STATUS.FADE`` shows a fade in progress.

An entry that finds its log full is dropped, so the oldest entries are kept. The drop sets the log's
sticky ``OVERFLOW`` bit and raises ``IRQ_LOG_OVERFLOW`` one cycle later, once per dropped entry. An
entry is dropped even if the same cycle pops one, because the fill is taken at the start of the
cycle. ``OVERFLOW`` is cleared by a window write of 1 to it, and a drop in the cycle of the clear
leaves it set. ``rst_n`` empties both logs and clears both bits.

A length read does not pop at once. Its request goes down a two-stage shift register, and the
entry leaves the log in the cycle in which ``window_done`` arrives, which the register block raises
with the ``pready`` of that access, two cycles after the request. When ``preset_n`` cuts the access
short, ``window_done`` never comes, and the same entry answers the read that is served after the
reset. The entry was read from the RAM in the request cycle, and nothing else moves the head in the
meantime, so the pop always takes the entry that was returned.

Datapath window
---------------

The register block sends one request at a time and takes the answer in the next cycle. The monitor
answers every request in that cycle with exactly one of ``window_ack`` and ``window_err``, and
``window_rdata`` is zero unless the answer is an acknowledged read. Word addresses are
``window_addr``, which is the byte offset from ``0x8000`` divided by 4.

.. list-table::
   :header-rows: 1

   * - Word address
     - Contents
     - Read
     - Write
   * - ``0x000`` to ``0x3FF``
     - Constellation bins
     - Count, error during a sweep
     - Error
   * - ``0x400`` to ``0x4FF``
     - Correlation bins
     - Count, error during a sweep
     - Error
   * - ``0x500``
     - ``HIST_SAMPLES``
     - Samples taken since the last clear, error during a sweep
     - Error
   * - ``0x1000``, ``0x1040``
     - Clip and fade log status
     - ``FILL`` (6:0), ``OVERFLOW`` (8)
     - Bit 8 set clears ``OVERFLOW``
   * - ``0x1001``, ``0x1041``
     - Start time of the oldest entry
     - Time, error if the log is empty
     - Error
   * - ``0x1002``, ``0x1042``
     - Length of the oldest entry
     - Length, and the entry leaves the log with ``window_done``, error if the log is empty
     - Error

Every other word of the window is answered with an error. A window read of the histogram area,
including one that ends in an error, makes the sample of its cycle wait as described above. Log reads see the log as it
stood at the start of the request cycle.

Readouts and counters
---------------------

The status snapshot is registered, one cycle behind its sources. Link state, fade and frame lock
come from the supervisor and the frame unit, clip counts from ingest, power and gain from the rate
adapter, the frequency offset, Doppler rate and coarse estimate from the frequency estimator, and
the quadrant correction and swap from the frame unit. The SNR and the pilot error window are one
cycle behind their own registers. The monitor keeps these 16-bit counters, which wrap and are
cleared only by ``rst_n``:

* ``pilot_count`` per polarization, which adds ``control.pilot_count`` (0 to 3 judged pilots per
  block)
* ``pilot_errors`` per polarization, which adds ``pilot_error_count`` in the same way
* ``slip_count``, one per ``slip_event``
* ``frame_count``, one per valid block of ``frame_tap`` with ``frame_first`` on any X lane

Events
------

``registers.event_pulse`` is ``sup_event``, with ``slip_event`` ORed into ``IRQ_SLIP``,
``clip_event`` into ``IRQ_CLIP`` and a dropped log entry into ``IRQ_LOG_OVERFLOW``, registered once,
so every cause reaches the register block one cycle after its source pulse.

Resets
------

``rst_n`` clears every counter, estimate, readout, the snapshot and both logs, and starts the clear
sweep. ``datapath_ready`` is low during ``rst_n`` and until the sweep is done. The monitor has no
state on ``preset_n``. The ``hist_pol`` line returns to X with ``preset_n`` because the register
block holds it.

Tests
-----

``make test-monitor`` runs ``dv/unit/monitor/test_monitor.py`` on the 9-lane build with the checkers
bound. The noise test compares against ``noise_model.py`` and the other tests against
``monitor_model.py``, both written from this section.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``noise_variance``
     - Synthetic QPSK at noise σ of 8, 20, 40, 58 and 60 LSB and BPSK at 25, with a random phase
       per symbol, 10% bubbles and random flagged lanes, on both polarizations. ``noise_var``,
       ``signal_amplitude`` and ``llr_scale`` must equal the model bit for bit, ``signal_amplitude``
       must lie within 2% of the true amplitude where σ is at most 12% of it, ``noise_var`` must
       lie within 12% of the true variance for σ up to 40, and ``llr_scale`` within 15% of
       ``2^9 m/σ²``, in both modulations.
   * - ``noise_at_lower_rates``
     - The same comparison with a block in exactly every second and every fourth cycle, QPSK at σ
       of 20 and 40 and BPSK at 14 and 30 with an amplitude of 127, including the accuracy bounds
       (the BPSK amplitude taken as √2 times the component)
   * - ``events_counters_status``
     - 600 random cycles of events, status, pilots, slips, frame starts and window requests to an
       unmapped word, with both pilot counters against a count kept by the test, then ``rst_n``
       alone with ``datapath_ready`` low for exactly 1,024 cycles after it and every counter cleared
   * - ``jones_snapshot``
     - 600 cycles in which all four taps change together in 70% of cycles and 15% of cycles
       capture. The snapshot must equal the taps of the capture cycle in every later cycle, with the
       count and valid bit. A capture while ``rst_n`` is low, ``rst_n`` clearing the snapshot, and a
       capture in the first cycle after ``rst_n``
   * - ``snr_and_pilot_ber``
     - SNR bit-exact against the model for noise windows at σ of 0, 6, 20 and 45 LSB, within 0.22 dB
       of its inputs, within 0.6 dB of the true SNR for σ up to 20, and 32767 without noise.
       9,000 cycles of random pilot and error counts with the window readout against the model
       every cycle
   * - ``histogram_counts``
     - Over 6,000 cycles of samples, half of them repeating the previous bin, with 10% bubbles and
       5% flagged blocks, and random window reads of the bin just being updated, other bins, the
       sample count and the log. Every read must return the model's count of the samples that
       arrived before it. All bins are read back after the traffic from ``rst_n`` (whose sweep
       overlaps it), after a requested clear with the Y polarization selected, reads during the
       sweep and in its last and first cycle after, writes refused, and ``rst_n`` in mid-traffic
       with a read in the first cycle after it and every bin zero after the sweep. A sample met by
       a read waits one cycle as the model does
   * - ``histogram_at_lower_rates``
     - 2,000 cycles with a block every second and every fourth cycle and a bin read every fourth
       cycle, each landing on an update cycle. Every read returns the model's count, and
       afterwards ``HIST_SAMPLES`` equals the number of samples sent and every bin of both
       histograms equals the model
   * - ``clip_and_fade_logs``
     - 4,000 cycles of clip bursts and fades with reads of status, times and lengths against the
       model, the bench ending every answered access with ``window_done`` as the register block
       does and the model popping two cycles after a length read, then 2,000 cycles without reads until the clip log overflows, the interrupt cause one
       cycle after every drop, clearing ``OVERFLOW`` and a clear that meets a drop, writes refused,
       both logs drained in order, empty reads refused, and ``rst_n`` with a read in the first
       cycle after it

The same target runs ``dv/unit/monitor/test_monitor_apb.py`` on the register block and the monitor
joined by ``scv_reg_if`` (``scv_monitor_apb_tb``), with both checkers bound, so that the window is
seen as software sees it.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``window_through_apb``
     - A bin read in the first cycle after ``rst_n`` ends with ``pslverr``, ``DATAPATH_READY`` and
       the window closed for exactly the accesses whose first access cycle comes before cycle
       1,024 of the sweep, twelve reads of the constellation bin, the correlation bin and
       ``HIST_SAMPLES`` under an update in every cycle, each equal to the count of the samples
       that arrived before its request cycle, a requested clear with histogram reads refused to
       the last cycle of its sweep and log reads served, a bin read in the first cycle after
       ``preset_n`` alone that keeps the datapath's count, and ``rst_n`` alone in mid-traffic with
       ``TIME`` read in the first cycle after it
   * - ``jones_through_apb``
     - Five captures while the taps change in every cycle, each snapshot equal to the taps of the
       cycle after the write's first access cycle in all four registers, and the count
   * - ``polarization_switch_through_apb``
     - Different symbols on X and Y, ``HIST_CONTROL.POL`` written under traffic, the X bin holding
       exactly the samples up to the second cycle after the write's first access cycle and the Y
       bin the rest
   * - ``logs_through_apb``
     - 66 clip bursts and a fade of 100 cycles, ``LOG_OVERFLOW`` on ``irq``, the log status, the
       64 oldest entries with their times in order, an empty read refused, the fade entry, and
       both clears
   * - ``log_read_over_preset``
     - Entries of 1, 2 and 3 cycles in each log, and a length read cut by ``preset_n`` in the first
       or second cycle after its first access cycle, for one to three cycles, held by the
       requester. The served read returns 1, the next two 2 and 3, and the log is then empty

The checker ``scv_monitor_checker`` asserts the one-cycle window answer, that no answer comes
without a request, that ready stays high and is low after a reset cycle, the event merge including
dropped log entries, that no sample is taken during a sweep or a histogram read, the fill bound of
both logs, no pop from an empty log, no pop without ``window_done``, the sticky overflow bit, and that the Jones snapshot changes
only on a capture. ``scv_ram_checker`` asserts that every RAM access stays below the wrapper's
``DEPTH``.

Result of the last run: 9 and 5 passed, 0 failed. Line coverage of ``rtl/monitor`` in the first
run is 98.8% (477 of 483) and branch coverage 96.4%. Not run: the full-size build (65 lanes), which
only changes the frame-start OR, and the window through the top level. ``histogram_counts`` was
run once, before the deferred sample, with the RAM wrappers mapped onto the simulation models of
the macros, and passed.

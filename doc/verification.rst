Verification plan
=================

The top-level testbench drives ``scv_top`` with ADC codes from a channel generator and scores what
comes out of the two LLR streams. A NumPy floating-point model of the receiver runs on exactly the
same codes, so the design's BER is compared with the model's on one noise realization, and with the
theoretical DP-QPSK curve. Everything is in ``dv/model`` (channel, model, FEC-side model) and
``dv/top`` (cocotb 2.1 testbench and make fragment), and runs under Verilator through
``dv/sim/run_cocotb.py``.

.. code-block:: text

   FrameSource --> Channel --> AdcDriver --> scv_top --> OutputMonitor (X, Y) --> FecModel --> score
        |             |                                                                        ^
        |             +--> codes --> ReceiverModel --> FecModel --> model score ---------------+
        +--> transmitted payload ------------------------------------------------------------------+

Channel generator
-----------------

The generator (``dv/model/channel.py``) builds frames from the tables of ``dv/model/frame_tables.py``
with random payload, maps them to DP-QPSK or DP-BPSK (BPSK sends b1 of each label on I), and streams
8-bit codes for the four lanes XI, XQ, YI and YQ. It works on a fine grid of 8 points per ADC
sample, so 16 points per symbol at 30.72 GBd, 32 at 15.36 GBd and 64 at 7.68 GBd. The ADC always
samples at 61.44 GS/s, which gives 2, 4 and 8 samples per symbol. Long runs are generated in pieces,
and the codes do not depend on how a run is split, because every random quantity has its own stream.

The transmitter shapes each polarization with a root-raised-cosine filter of roll-off 0.2, truncated
to 32 symbols and normalized to unit energy. There is no matched filter at the receive end. The
receiver front end is a low-pass filter that is flat (within 1e-4 dB) to 23.04 GHz and passes less
than -90 dB from 30.72 GHz on, which is 0.75 Rs and Rs at full rate. Its edges are fixed in hertz, as
in a real front end, so at 15.36 and 7.68 GBd it still passes a signal with a 2.5 GHz offset and the
decimators remove the extra noise. The equalizer does the matched filtering. The elements are
applied in this order:

.. list-table::
   :header-rows: 1

   * - Step
     - Element
     - Parameter
   * - 1
     - Transmit shaping
     - ``roll_off`` (0.2)
   * - 2
     - Jones matrix (static, with steps at set symbols) and state-of-polarization rotation
     - ``jones``, ``sop_rate`` in rad/s about ``sop_axis`` on the Poincaré sphere
   * - 3
     - Laser phase noise, Wiener recursion of chapter 2.2 of the reference
     - ``linewidth_t`` (linewidth times symbol period)
   * - 4
     - Carrier offset, Doppler ramp and frequency steps
     - ``freq_offset`` in Hz, ``doppler_rate`` in Hz/s, ``freq_step`` events
   * - 5
     - Phase jumps
     - ``phase_jump`` events
   * - 6
     - Fade envelope
     - power envelope in dB with linear edges
   * - 7
     - AWGN at the receiver input
     - ``snr_db``
   * - 8
     - PDL element in the receiver front end
     - ``pdl_db``, ``pdl_angle``
   * - 9
     - Front-end low-pass, timing drift and jitter
     - ``timing_ppm``, ``timing_phase`` in symbols, ``jitter_rms`` in seconds
   * - 10
     - Lane skew, integer and fractional
     - ``skew`` in ADC samples per lane
   * - 11
     - DC offsets
     - ``dc_offset`` in LSB per lane
   * - 12
     - I/Q imbalance
     - ``iq_gain``, ``iq_phase`` per polarization, applied to the Q lane
   * - 13
     - 8-bit quantization with clipping
     - ``loading``

With ``pdl_before_noise`` set, the PDL element moves ahead of the noise (between steps 6 and 7). The
fade scales the signal ahead of the noise, so a fade of 10 dB lowers the SNR by 10 dB. Events and
fades are placed in transmit symbol time, so a phase jump at symbol 100 of a frame lands between
symbols 99 and 100 as the receiver sees them. The frame source can also rotate chosen pilots by a set
angle, which the slip and lock-quality tests use to put pilot errors exactly where they want them.

We define the SNR as Es/N0 per polarization: Es is the mean energy of a transmitted symbol of one
polarization and N0 the power spectral density of the complex noise of that polarization, both at
the receiver input ahead of PDL. A matched filter then sees an SNR of Es/N0, and the theoretical
Gray-coded QPSK bit error rate is ``0.5 erfc(sqrt(SNR/2))``, which is 1e-3 at 9.80 dB. The recursion
of chapter 2.2 is run on the fine grid with the increment variance ``2 pi linewidth_t / points per
symbol``. The PDL element has gains ``2/(1+r)`` and ``2r/(1+r)`` in power along an axis at
``pdl_angle`` (r is the loss ratio), so its mean gain is one. Lane ``l`` sample ``n`` is taken at
transmit time ``(n - skew[l]) (1 + ppm) / sps + timing_phase`` by cubic interpolation on the fine
grid. ``loading`` is the ratio of full scale (128 codes) to the RMS of one lane, computed from the
filter and noise power without fades. At the default loading of 4 and SNR near 10 dB almost no sample
clips, and a loading of 2.5 clips about 5e-4 of the samples.

Reference model
---------------

``dv/model/receiver.py`` runs the chain in floating point over 64-symbol blocks, with the loop
latencies of the specification. It stands for the design's algorithms, not its arithmetic.

.. list-table::
   :header-rows: 1

   * - Stage
     - Model
   * - Ingest
     - Deskew by the register values (cubic interpolation), DC removal and Gram-Schmidt
       orthogonalization over a running window of 4,096 samples, saturation flag for codes -128 and +127
   * - Rate adapter
     - Half-band filter (31 taps) and decimation by 2 per stage for the /2 and /4 modes, gain to unit power
   * - Timing recovery
     - Gardner detector summed over each block, second-order loop, cubic interpolation, two samples per symbol
   * - Equalizer
     - 2x2 butterfly of 9 T/2 taps, CMA with the Y filter held to the orthogonal complement of the X
       filter, then decision-directed LMS, gradients averaged over 8 blocks, the DD error applied
       33 blocks late (``FE_LAT`` + ``CPE_ERR_LAT`` + one block for the lagged lanes)
   * - Frequency
     - 256-point FFT of the fourth power over 4 captures of both polarizations, alias chosen by the
       T/2-lag autocorrelation, then the mean of shortest-path increments into a second-order loop with
       a latency of 8 blocks
   * - Phase estimator
     - The averaging cell and the A1 to A4 trees of the phase-estimator section, with its tie rule and
       reliability bits, jump numbers and unwrapping
   * - Frame and pilots
     - Training-word correlation of both outputs against both words (swap and quadrant), lock on two
       detections one frame apart. The training word and every pilot give an angle error against the
       correction in force, and ``dv/model/pilots.py`` applies the slip, erasure and lock-quality rules
       below.
   * - Demapper
     - LLRs scaled by the noise variance measured over the frame, erasures for erased intervals and
       saturated symbols

Pilot rules
~~~~~~~~~~~

The training word and the pilots of one polarization form one stream of reference points, and point
k opens interval k. For a point with angle error e (wrapped to (-π, π] against the correction in
force) and a candidate offset of m quarter turns (only m = 2 in BPSK), the margin is
t(m) = |e| - |wrap(e - mπ/2)|. A slip of m is confirmed when two consecutive points both show the
hard offset m and their margins sum past π/2, or, when two do not decide, when a third does too and
the three sum past 3π/4. The new correction applies from the first offset point on. Points that wait
in such a decision are decided when it ends. A point that disagrees with the correction in force
and is not explained by a confirmed slip is unexplained.

An interval is erased when either point that bounds it disagrees with the correction applied to
it. While two of the last four decided points are unexplained the polarization is suspect, and every
interval closed while it is suspect is erased. The suspect state ends after four consecutive
agreeing points. Loss of lock is declared when 8 of the last 16 decided points are unexplained.

For example, a phase jump of π between pilots 39 and 40 whose first two pilots carry extra errors of
+0.25 and -0.25 rad gives angle errors of -2.89 and +2.89 rad. Their plain sum is zero, but their
margins are 2.64 rad each, so the slip is confirmed at pilot 41 and only interval 39 is erased.

Where a unit section was not yet written (frame and pilot unit, demapper), the model follows the
architecture and the changes to it. Step sizes are the model's own: CMA 0.1 and DD 0.05 per averaged
update, 512 blocks of CMA before the FFT search, and DD from 256 blocks after it.

FEC-side model
--------------

``dv/model/fec.py`` takes the valid words of one polarization. A frame starts at the word with
``frame_start`` and takes ``ceil(3906 / OUT_LANES)`` words (62 in the full build, 489 in the reduced
one). It reports as a violation:

- a valid word outside a frame, or a ``frame_start`` before the previous frame is complete,
- a padding lane after payload symbol 3,906 that is not erased,
- an erased lane with a nonzero LLR,
- a pilot interval without erasures whose hard decisions a rotation of 90, 180 or 270 degrees
  explains in at least 60% of its symbols (a rotated span that was not erased),
- in BPSK, a nonzero LLR in slot 1.

It matches each frame to the transmitted frame it agrees with best, then expects the following frames
in order, and counts bit errors on unerased lanes (an LLR of zero counts as an error) and erased
payload symbols. It keeps the erasure map of every frame for the slip tests. The word format is that
of the interface: slot 0 of a lane carries b1 (sign of I), slot 1 carries b0 (sign of Q), and BPSK
sends b1 in slot 0 with slot 1 at zero.

Tests
-----

Functional tests run on the reduced build. ``make test-top`` is the CI set: the model self-tests and
``dv/top/test_top.py``. The slip and lock-quality tests, the BER points and the penalty have their own
targets, because each starts cold and runs for many frames. The register tests take offsets, fields,
reset values and interrupt bits by name from the tables of ``doc/interface.rst`` and fail when a name
they need is missing.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Make target
   * - Model self-tests
     - Front-end response, symbols and Es/N0 after a matched filter (within 0.3 dB), a 10 dB fade ahead
       of the noise, phase-noise increment variance, offset slope, clipping, piecewise streaming, the
       /2 and /4 rates with a 2.5 GHz offset, the averaging cell, the pilot rules on every case below,
       an error-free link at 20 dB, the four slip and lock-quality scenarios through channel and
       model at 22 dB, the FEC-side model's framing checks
     - ``test-top-model``
   * - ``register_reset_values``
     - With ``rst_n`` still low, every register reads its reset value; after the release every
       ``ACTIVE_*`` register equals its ``CFG_*`` register
     - ``test-top``
   * - ``register_access_types``
     - Every RW register under all ones, all zeros and 12 random writes with random strobes against the
       field rules (``RATE`` of 3 and ``CPE_N`` outside 2 to 8 leave the field unchanged), RO
       registers ignore writes without an error, ``CONTROL`` reads zero, reserved space is quiet,
       unlisted and unmapped offsets and the closed window answer ``pslverr`` and read zero
     - ``test-top``
   * - ``interrupt_set_mask_clear``
     - A commit without frame lock is applied at once and raises ``COMMIT_DONE``, which keeps ``irq``
       low while masked, raises it when enabled, clears on a written one and not on a zero
     - ``test-top``
   * - ``link_static_reduced``
     - From random initial state, no valid output before input, cold start on the static channel at
       14 dB with N = 8, 6 frames, each with ``frame_start``, no violation, no skipped frame, BER under
       1e-3, no unknown output bit, link state locked
     - ``test-top``
   * - ``commit_pending_rules``
     - In lock and in mid-frame: a commit is pending and applies at the next frame boundary, a shadow
       write after it is not applied, ``preset_n`` while it is pending changes nothing it applies, a
       second commit replaces the pending one (its value is never seen in ``ACTIVE_MODE``), and the
       stream stays clean
     - ``test-top``
   * - ``datapath_reset_in_traffic``
     - ``rst_n`` alone in mid-traffic. No valid output during reset, ``CFG_MODE`` keeps its value and
       reads it in the first cycle after, the active set is loaded from the shadow, frames resume with
       ``frame_start`` and no partial frame
     - ``test-top``
   * - ``register_reset_in_traffic``
     - ``preset_n`` alone in mid-frame. ``CFG_MODE`` reads its reset value in the first cycle after,
       the active set and the output stream are unchanged, no frame is cut
     - ``test-top``
   * - ``slip_pi_wrapped_errors``
     - At 22 dB, a phase jump of π whose first two pilots carry +0.25 and -0.25 rad, so their errors
       wrap to opposite signs. ``SLIP`` raised, slip count up, only the interval of the jump erased
       among the six around it, no rotated span, no ``LOCK_LOST``
     - ``test-top-pilots``
   * - ``slip_quarter_third_pilot``
     - At 22 dB, a phase jump of π/2 whose first two pilots sit 0.49 rad short of it, so the third
       pilot confirms it. Same checks as above
     - ``test-top-pilots``
   * - ``isolated_pilot_errors``
     - At 10.5 dB (model BER near 1e-3), two wrong pilots in every eight from pilot 8 to 117, never
       neighbours. Both intervals around each are erased, no slip, never ``LOCK_LOST``
     - ``test-top-pilots``
   * - ``pilot_burst_loses_lock``
     - At 22 dB, ten wrong pilots in a row with changing offsets. Every interval they bound is
       erased, no slip, ``LOCK_LOST`` raised, no rotated span
     - ``test-top-pilots``
   * - ``ber_points``
     - Static channel (fixed Jones matrix, 3 dB PDL after the noise, 2 GHz, linewidth times T 5e-5),
       N = 8, SNR 9.5, 10.0, 10.5, 11.0 and 11.5 dB, at least 2e5 bits each. No violation or rotated
       span, ``frame_start`` on every frame, and each point within 0.3 dB of the model's fitted curve
     - ``test-top-ber`` (reduced), ``test-top-ber-full``
   * - ``penalty``
     - SNR at BER 1e-3 from straight-line fits of log BER, at most 0.3 dB above the model and 0.8 dB
       above theory. Also reports the SNR with PDL ahead of the noise (three points, no target)
     - ``test-top-penalty``, ``test-top-penalty-full``

The slip checks count an interval as erased when all of its 31 payload symbols are. They hold the
design to the intervals that the pilot rules must erase and to the slip containment target, and
leave the extra erasures of the suspect state free, because its exact span depends on when the frame
unit decides a pilot. Every test has a cycle watchdog (``SCV_TIMEOUT_CYCLES`` overrides it). The
runner starts the design from random initial state with assertions on. ``make coverage-top`` runs the
CI set with line and branch coverage and writes annotated sources and a summary to
``build/top/coverage``. ``make model-ber`` runs the model's BER curve alone.

Cover points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Frame found after a cold start, both polarizations
     - ``link_static_reduced``, ``ber_points``
   * - Last word of a frame padded with erased lanes
     - every traffic test
   * - Slip confirmed on two pilots, errors of opposite signs
     - ``slip_pi_wrapped_errors``
   * - Slip confirmed only by a third pilot
     - ``slip_quarter_third_pilot``
   * - Suspect state entered and left, without loss of lock
     - ``isolated_pilot_errors``
   * - Loss of lock on 8 of 16 unexplained pilots
     - ``pilot_burst_loses_lock``
   * - Commit pending in lock, shadow write, ``preset_n`` and second commit while pending
     - ``commit_pending_rules``
   * - Commit without lock
     - ``interrupt_set_mask_clear``
   * - ``rst_n`` and ``preset_n`` alone in mid-traffic, access in the first cycle after each
     - ``datapath_reset_in_traffic``, ``register_reset_in_traffic``
   * - Interrupt cause set while masked, unmasked, cleared
     - ``interrupt_set_mask_clear``
   * - Unmapped, reserved and window addresses
     - ``register_access_types``

The other corner cases of the later releases (slip on a block boundary, symmetric false lock,
clipped burst at the edge of a fade, mode change in mid-frame, polarization tracking and acquisition
after a fade) have channel support (events, SOP rotation, fades, loading) but no top-level test yet.

Results
-------

The model self-tests pass. The model alone (``make model-ber``), on the static channel with N = 8
and about 2.6e5 bits per point, gives:

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - Model BER, PDL after the noise
     - Model BER, PDL ahead of the noise
     - Theory BER
   * - 9.5
     - 2.9e-3
     - 4.2e-3
     - 1.4e-3
   * - 10.0
     - 1.7e-3
     - 2.7e-3
     - 7.8e-4
   * - 10.5
     - 1.05e-3
     - 1.7e-3
     - 4.0e-4
   * - 11.0
     - 6.5e-4
     - 8.4e-4
     - 1.9e-4
   * - 11.5
     - 3.1e-4
     - 6.3e-4
     - 8.6e-5

A straight-line fit puts the model at 10.51 dB for BER 1e-3, 0.71 dB above the theoretical 9.80 dB.
With the PDL element ahead of the noise it needs 10.97 dB (1.17 dB above theory). The model alone
thus uses most of the 0.8 dB allowed against theory, leaving about 0.1 dB for the design. This is a
known issue of the model or of the target: the budget of the specification gives the phase estimator
0.25 dB at N = 8, and the rest of the model's gap (equalizer adaptation in the scored frames, the
frequency and timing loops) has not been taken apart yet.

``make test-top`` on the reduced build gives 6 model self-tests passed and, in ``test_top``, 3
passed and 4 failed. The register tests pass. The four tests that need a locked link fail, because
the chain never leaves CMA. After 40,960 cycles the link state is still CMA with ``RESEED``,
``COLD_START`` and ``COMMIT_DONE`` raised and no output word. A likely cause is that the equalizer
section expects CMA to take about 4,000 cycles in the reduced build at the default step, while the
supervisor gives each start matrix 1,024 cycles. The slip and
lock-quality tests, the BER points and the penalty have not run on the design, because they all need
a locked link. Coverage has not been measured.

Scutum-DSP receive block specification
======================================

Scutum-DSP is the receive DSP of a dual-polarization QPSK coherent modem. It runs on one 480 MHz
clock and takes, every cycle, a block of ``ADC_PAR`` samples of each of the four ADC lanes (XI, XQ,
YI, YQ). At full rate that is 2 samples per symbol and 64 symbols per polarization per cycle
(30.72 GBd). The block recovers timing, separates the polarizations, removes the carrier offset and
phase, finds the frame, checks the pilots and hands 4-bit LLRs of the payload to an external FEC
decoder, with frame-start and erasure markers. The port and register view is in ``interface.rst``.
The carrier path follows "Hardwareeffiziente Echtzeit-Signalverarbeitung für synchronen
QPSK-Empfang" (cited below as the reference, by chapter).

Chain
-----

.. code-block:: text

   adc -> ingest -> rate_adapter -> timing_recovery -> pol_demux -> freq_est -> cpe -> frame_pilot -> demapper -> LLR words
                         |                              ^    |                   |
                         |                              +----+---- DD error -----+
                         +---- power -----> supervisor (hold, restart, mode) ---> every loop
   monitor <- taps of every unit          regs (APB4) <-> shadow, pending and active configuration

Every unit is its own module tree with the prefix ``scv_``. Units talk through SystemVerilog
interfaces with modports (``rtl/common``). The top level ``scv_top`` has flat ports only.

Arrays over 4,096 bits sit behind the RAM wrappers of ``rtl/common``, which map to the PDK's
macros in synthesis and to behavioral models in simulation:

* ``scv_ram_1r1w``: one write and one read port; a read returns its word in the next cycle (the old
  word when the same address is written in that cycle), and ``rdata`` holds otherwise.
* ``scv_ram_1rw``: one port; a read returns its word in the next cycle, and ``rdata`` holds
  otherwise, also during writes. No unit uses it at present.

Build sizes
-----------

The parameter ``ADC_PAR`` sets the samples per lane per cycle. Everything after the elastic buffer
works on symbol blocks of ``LANES = ADC_PAR/2 + 1`` symbols per polarization, and the output carries
``OUT_LANES = ADC_PAR/2`` symbols per polarization per word.

.. list-table::
   :header-rows: 1

   * - Build
     - ``ADC_PAR``
     - ``LANES``
     - ``OUT_LANES``
     - File list
     - Use
   * - Full
     - 128
     - 65
     - 64
     - ``rtl/scv_full.f``
     - The product; acquisition times are measured here
   * - Reduced
     - 16
     - 9
     - 8
     - ``rtl/scv_reduced.f``
     - Regression in CI and place and route

The reduced build is the same RTL with the same pipeline depth per cycle.

The extra lane is needed because the transmit symbol clock may run 50 ppm fast against the ADC
clock. Then 64.0032 symbols arrive per cycle on average, and a 64-lane datapath would overflow the
elastic buffer by one symbol every 312 cycles. With 65 lanes the buffer sends a full block whenever it
holds at least 65 symbols and a bubble otherwise, so about one cycle in 65 is a bubble at nominal
rate. The output stays at 64 lanes because it carries payload only (3,906 of every 4,096 symbols).

Blocks, bubbles and tags
------------------------

Every interface is valid-only. There is no backpressure, and every unit accepts one block per cycle.
A cycle with valid low carries nothing and travels through every pipeline as an empty stage.

Lane 0 of a block is its oldest sample or symbol. Where a window needs later symbols (interpolator,
equalizer, phase-estimator trees), the unit sends its output shifted back by the look-ahead it needs
and keeps earlier symbols in a history register sized in symbols and kept across as many valid
blocks as it spans. Block boundaries therefore move from unit to unit, and nothing downstream relies
on where a block starts.

Every symbol block carries a valid-block tag of ``TAG_W`` = 8 bits, which counts valid blocks at the
elastic buffer output and wraps. A unit passes on the tag of the input block whose arrival produced
its output block. A unit that pairs a result with data it sent earlier pairs by tag and lane, never
by counting cycles, because the number of cycles between two valid blocks depends on bubbles and on
the rate mode.

Loops are designed in cycles, not in valid blocks, so that their convergence time in cycles is the
same in every rate mode. In the /2 and /4 modes a valid block arrives every second or fourth cycle,
and the loops scale their gain per valid block with the mode.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - ADC code
     - 8-bit two's complement. A code of -128 or +127 is saturated.
   * - Sample after ingest and gain control (``SAMPLE_W``)
     - 10-bit two's complement
   * - Symbol after the equalizer, derotator and phase estimator (``SYM_W``)
     - 10-bit two's complement per component
   * - DD error (``ERR_W``)
     - 10-bit two's complement per component
   * - Phase (``PHASE_W``)
     - 10-bit unsigned fraction of a turn (1024 is 2π)
   * - Decision
     - Quadrant number q. A QPSK symbol q lies at π/4 + qπ/2 and a BPSK symbol at qπ/2 with q = 0 or 2
   * - Gray label
     - Two bits b1 b0, b1 set for a negative I and b0 for a negative Q (q = 0, 1, 2, 3 have labels 00, 10, 11, 01)
   * - LLR (``LLR_W``)
     - 4-bit two's complement, positive when bit 0 is more likely
   * - Power (``POWER_W``)
     - log2 of the mean square of a block's samples before gain control, in steps of 1/16, 9 bits.
       Saturated samples count at full scale.
   * - Counters
     - 16-bit, free running, wrap, cleared only by ``rst_n``

Samples and symbols are two's complement carried in the unsigned packed vectors of the interfaces.

Flags
~~~~~

Every sample carries a saturation flag, and every symbol carries the flags of ``scv_flags_t``.

.. list-table::
   :header-rows: 1

   * - Flag
     - Set by
     - Meaning
   * - ``sat``
     - ingest
     - A main tap of this sample or symbol came from a saturated ADC code
   * - ``low_power``
     - rate adapter
     - The block's power was below the loss-of-signal threshold
   * - ``training``, ``pilot``, ``payload``
     - frame_pilot
     - The symbol's role in the frame
   * - ``frame_first``, ``frame_last``
     - frame_pilot
     - Frame symbols 0 and 4095
   * - ``erased``
     - frame_pilot
     - The symbol lies in an interval that the pilot rules erase

A filter carries the saturation flag only from its main taps: the two Farrow samples around the
interpolation point, and the equalizer's center T/2 sample with its two neighbours on each side.
ORing the flag over every tap would erase about 0.4% of symbols at full rate for clips that chapter
3.3 of the reference finds harmless. A burst is the exception. A symbol whose flag is set on both
polarizations marks every equalizer output within the filter's reach (two symbols either side),
because a full-scale burst clips every lane at once, while isolated clips almost never coincide on
both polarizations. Saturated symbols enter the phase-estimator trees with the
reliability bit cleared, are left out of every gradient and frequency estimate, and are erased by the
demapper. The loss-of-signal detector counts them as signal present.

Units and latencies
-------------------

Each unit has a fixed latency in cycles from an input valid to the output valid it produces (at full
rate). The values below are the budgets in ``scv_pkg``. The unit sections give the latency each unit
meets and every loop latency.

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Latency budget (cycles)
   * - ``scv_ingest``
     - Deskew, DC removal, I/Q orthogonalization, clip counting, saturation flags
     - 6
   * - ``scv_rate_adapter``
     - Half-band decimation for the /2 and /4 modes, gain control, power and low-power flag
     - 13 at full rate
   * - ``scv_timing_recovery``
     - Gardner detector, loop, Farrow interpolator, elastic buffer
     - see its section (the elastic buffer adds a variable fill)
   * - ``scv_pol_demux``
     - 2x2 butterfly of 9 T/2-spaced taps, CMA and DD LMS, singularity and false-lock detection,
       saved taps for warm starts
     - 10
   * - ``scv_freq_est``
     - Derotator, fine estimator, frequency loop, coarse estimate
     - 8
   * - ``scv_cpe``
     - Angle-domain averaging trees, unwrapping, decisions, DD error
     - 16 to the output, 24 to the DD error
   * - ``scv_frame_pilot``
     - Frame search, swap and quadrant resolution, pilots, slips, erasures
     - a delay line in valid blocks, see its section
   * - ``scv_demapper``
     - Final rotation, LLRs, erasures, payload packing
     - 6
   * - ``scv_monitor``
     - Noise variance, LLR scale, readouts, event merge
     -
   * - ``scv_supervisor``
     - Active configuration, acquisition sequence, hold and restart of every loop
     -
   * - ``scv_regs``
     - APB4 registers, interrupt
     -

The DD error of a symbol returns to the equalizer ``FE_LAT + CPE_ERR_LAT`` cycles after the equalizer
sent it, and for the last ``CPE_LAG`` = 8 lanes of a block only once the next valid block has passed
the phase estimator. The return interface carries, per phase-estimator output block with tag t, the
error of every lane. Error lane j belongs to the equalizer output symbol (tag t, lane j - 8) for
j ≥ 8 and (tag t - 1, lane ``LANES`` - 8 + j) for j < 8.

Timing rules
~~~~~~~~~~~~

A pipeline stage holds one multiply, or two adds of up to about 20 bits, or one wider add. At the
ASAP7 slow corner a 32-bit add takes about 1.1 ns and a 16x16 multiply about 1.5 ns against a period
of 2.083 ns. Wide recursions hold a single add, and what feeds them is computed a stage ahead. The
only single-cycle recursions are narrow ones: the unwrap carry, the elastic-buffer fill, NCO
accumulators and counters. Complex products use the three-multiplier form of appendix A.5 of the
reference.

Frame format
------------

A frame has 4,096 symbols per polarization, and the two polarizations are frame-aligned. Symbols 0
to 63 are the training word, which differs between X and Y. From symbol 64 on, every 32nd symbol is
a pilot (symbols 64, 96, ..., 4064, so 126 pilots), and the remaining 3,906 symbols are payload. The
interval of a pilot is the 31 symbols after it, and the last interval of a frame runs from symbol
4065 to 4095 and is closed by the next training word.

The training words and pilots come from a PRBS15 (x^15 + x^14 + 1, register all ones at start). The
first 8,626 bits are skipped, and successive pairs of bits form Gray labels (first bit b1): 64
labels of training word X, 64 of training word Y, 126 pilots of X and 126 pilots of Y, in that order.
The offset gives the lowest aperiodic sidelobes and cross-correlation of the two training words that
a search over the sequence found (11.2 against a peak of 64). In BPSK mode only b1 of each label is
sent. ``dv/model/frame_tables.py`` generates the table below and ``rtl/common/scv_frame_pkg.sv``.

.. include:: spec/frame_tables.rst

Valid frames
~~~~~~~~~~~~

The acquisition targets count cycles to the first valid frame on both polarizations. A frame is
valid when its ``frame_start`` marks the transmitted frame boundary, its payload is neither
rotated, swapped nor slipped, at most half of its 3,906 payload symbols are erased, and its kept bits
have a pre-FEC BER of at most 10\ :sup:`-2`. The time runs from the ADC block that carries the first
symbol after the fade to the later of the two ``frame_start`` markers. A frame just after a return
often carries erased intervals from the fade hold and the lock-quality rules, so the tests also
report the cycles to the first frame with no erased symbol at all, which no target bounds.

Configuration and modes
-----------------------

Software writes shadow registers. A commit copies them into a pending set in the datapath and into a
committed set in the register block. The active configuration is loaded from the pending set at the
next frame boundary, or at once when no frame is in progress. Differential decoding takes effect with
the first symbol of a frame at each unit that uses it. A set that changes the rate or the modulation
keeps the old mode running until the last word of the current frame has left the demapper, and is
then applied together with a cold start in the new mode. The active configuration is reset only by
``rst_n`` and is loaded from the committed set when ``rst_n`` is released. A register reset returns
the shadow registers, the committed set, the interrupt mask and status to their defaults and never
changes the running mode. Details are in the supervisor section and in ``interface.rst``.

Unit sections
-------------

.. include:: spec/ingest.rst
.. include:: spec/rate_adapter.rst
.. include:: spec/timing_recovery.rst
.. include:: spec/pol_demux.rst
.. include:: spec/freq_est.rst
.. include:: spec/cpe.rst
.. include:: spec/frame_pilot.rst
.. include:: spec/demapper.rst
.. include:: spec/monitor.rst
.. include:: spec/supervisor.rst
.. include:: spec/regs.rst
.. include:: spec/formal.rst

Channel model for verification
------------------------------

The channel generator of the testbench shapes the transmit symbols with a root-raised-cosine filter of
roll-off 0.2. The receiver front end is a low-pass filter that passes the signal with every carrier
offset up to 2.5 GHz undistorted (flat to 0.75 times the symbol rate, no response beyond the symbol
rate), so the equalizer does the matched filtering. We chose this because a matched receive filter
ahead of the equalizer cuts the band edge of a signal with a 2 GHz offset, which costs a 9-tap
equalizer about 0.5 dB, and because with roll-off 0.2 and this front end a 9-tap T/2 equalizer comes
within about 0.05 dB of a matched filter. The SNR of every test is Es/N0 per polarization, referred
to the noise density ahead of the front end.

The elements are applied in this order: transmit shaping, Jones rotation (static or rotating at a set
rate), laser phase noise by the Wiener recursion of chapter 2.2 of the reference (parameter linewidth
times symbol period), carrier offset and Doppler ramp, phase jumps, the fade envelope, AWGN at the
receiver input, PDL in the receiver front end, the front-end low-pass with timing drift and jitter,
lane skew, DC offsets, I/Q imbalance, and 8-bit quantization with clipping at a set loading (full
scale over signal RMS). A fade scales the signal ahead of the noise, so it lowers the SNR. Noise is
added ahead of the PDL element, so that a 3 dB PDL does not cost an ideal receiver 0.47 to 1.15 dB
of SNR. The penalty test also holds the design to the model with PDL ahead of the noise, and reports
the figure against theory in that order without a target.
``doc/verification.rst`` gives the test plan.

Implementation penalty budget
-----------------------------

The requirement is at most 0.3 dB more SNR than the floating-point model and 0.8 dB more than the
theoretical DP-QPSK curve at pre-FEC BER 1e-3, with linewidth times symbol period 5e-5, 2 GHz offset
and 3 dB PDL. We budget it as follows.

.. list-table::
   :header-rows: 1

   * - Contribution
     - Budget (dB)
   * - Phase estimator at N = 8
     - 0.25
   * - Quantization
     - 0.1
   * - Equalizer misadjustment
     - 0.1
   * - Timing jitter
     - 0.1
   * - Margin
     - 0.25

At the default window N = 4 the phase estimator alone costs about 0.48 dB, so the penalty is
measured with the window set to N = 8 through the registers.

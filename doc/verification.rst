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
     - power envelope in dB with linear edges, each edge its own length (a negative depth is a burst)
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
     - The 11-tap half-band filter of the rate-adapter section, decimating by 2 per stage for the /2 and
       /4 modes with every output on an odd input sample, gain to unit power
   * - Timing recovery
     - Gardner detector summed over each block, second-order loop, cubic interpolation, two samples per
       symbol. The loop starts at the first symbol instant of the mode (T/2 sample 2, 1.5 or 1.25 after
       the decimators) and its gains per block are 2 and 4 times (proportional) and 4 and 16 times
       (integral) those of full rate at /2 and /4
   * - Equalizer
     - 2x2 butterfly of 9 T/2 taps, CMA with the Y filter held to the orthogonal complement of the X
       filter, then decision-directed LMS, gradients averaged over 8 cycles (8, 4 or 2 blocks), the DD
       error applied 32 cycles (``FE_LAT`` + ``CPE_ERR_LAT``) and one block late. In BPSK, where CMA
       accepts any mix a s1 + b s2 with Re(a conj(b)) = 0, the model picks the unitary mix of the two
       CMA outputs with the largest square-law correlation \|<y_k² conj(y_(k-1)²)>\| / <\|y_k\|⁴>,
       re-seeds from the next of start matrices 0 to 3 when that stays below 0.25, and holds the
       taps from the FFT search to DD
   * - Frequency
     - 256-point FFT of the fourth power over 4 captures of both polarizations, alias chosen by the
       T/2-lag autocorrelation (the square in BPSK), then the mean of shortest-path increments into a
       second-order loop with a latency of 8 cycles, whose gains per block grow with the mode as in
       the frequency-estimator section
   * - Phase estimator
     - The averaging cell and the A1 to A4 trees of the phase-estimator section, with its tie rule and
       reliability bits, jump numbers and unwrapping. For the doubt rules it puts out, per symbol, the
       step from the previous estimate on the shorter arc and the unwrapped movement over 8 symbols
       (N = 4 and above), both in periods, and the erasure rules compare them with their own limits.
       It also forms the lean rule's residual of every leaf against the estimate 9 symbols earlier,
       adds those of X and Y and flags runs of 1 to 4 of the sums, each length against its own limit
       from the sum of both polarizations' levels. The one lean flag joins the step flags of both
       outputs.
       Only ``sat`` clears a leaf's reliability. A symbol within two of one clipped on both
       polarizations is marked as a burst, which the equalizer's gradients skip and the demapper
       erases, but which still averages in the trees. An output whose window holds no clean leaf (one
       neither saturated nor burst) repeats the last estimate whose window had one. Before the first
       such estimate the held value is zero and invalid, so nothing steps or jumps against it
   * - Frame and pilots
     - Training-word correlation of both outputs against both words (swap and quadrant), lock on two
       detections one frame apart. The training word and every pilot give an angle error against the
       correction in force, and ``dv/model/pilots.py`` applies the slip, erasure and lock-quality rules
       below.
   * - Demapper
     - LLRs scaled by the noise variance measured over the frame. Erasures come from one function of
       ``ERASURE_RULES`` in ``receiver.py``, chosen by ``ReceiverConfig.erasure`` (table below). The
       tests score the model under every set and compare the RTL with the set it applies
       (``SCV_ERASURE_RULES``, ``specified`` by default). Differential frames
       (``dv/model/differential.py``) erase saturated symbols, the doubt span of every flag that is
       not carried, the intervals of supported flags and of suspect slots of either output as the
       specified set does, every interval that an unexplained change of correction would erase in the
       absolute mode, and the difference after each erased symbol. A change is explained only when the
       changing output has a step flag in the interval before its pilot or on the pilot, its estimate
       moved from the grid symbol before the pilot to the pilot by the quarter turns that the change
       takes back, to within 25.3 degrees (an estimator slip of +90 degrees brings a change of 3, one
       of -90 degrees a change of 1), and the other output's estimate stayed within 25.3 degrees of a
       quarter turn over the same span. A pilot that disagrees on an output whose correction changes
       unexplained at the next pilot also erases the interval before it on both outputs

The sets of erasure rules are kept side by side, so that one run of the chain shows what each costs.
Every set also erases the symbols marked ``sat`` or burst.

.. list-table::
   :header-rows: 1

   * - Set
     - Rules
   * - ``specified``
     - The frame unit's section as it stands, and the default. Intervals erased by the pilot rules, in
       which a weak pilot does not disagree. A pilot is weak when its offset is within 67.5 degrees, no
       other pilot of its window repeats it and the same pilot on the other polarization was not taken
       with it, and weak pilots do not count toward the start of the suspect state. The pilot just
       before a confirmed slip disagrees when it leans toward the slip, unless both outputs confirm
       the same quarter turn from the same pilot and read the pilot before it with no offset, which
       then stays old on both. When one output confirms a quarter turn from pilot j (reading it at
       that turn) and the other from pilot j + 1 (reading pilot j at offset 0), the mean of both
       outputs' signed errors of pilot j decides: below 45 degrees toward the turn pilot j is old on
       both and does not lean, from 45 degrees it is new on both. The model rotates the symbols by the
       corrections of this run of the rules, since the split can move a slot's correction. A
       disagreeing pilot, the suspect flag and a change of correction of
       either output erase both outputs, except that a disagreeing pilot at which both outputs change
       their correction by the same quarter turn, read it at an offset of 0 or of that turn, and keep
       it at the next pilot, does not erase the interval after it. A step or lean flag (a step of 3/8 of a period, a quarter below N = 4) erases the
       span of its slot from the first to the last flag with two symbols either side. An excursion
       flag erases its whole interval, and the interval before when its first flag lies below offset
       8 + max(N, 4) and the estimate has moved less than 25.3 degrees, folded to a quarter turn,
       between the pilots on either side. The first 32 symbols of the next training word count as the
       interval after interval 125. The whole interval is also erased when a weak pilot bounds it and
       the slot on either side of that pilot holds a flag, and on both outputs when one output's
       polarization holds a flag in it and the other output supports it, with one of its next two
       pilots 33.75 degrees or more from a quarter turn or a flag of its own in the next interval.
       The flags of an interval erase nothing in it when a late one-way jump carried them across its
       pilot: the estimate moved across the interval (25.3 degrees or more between the pilots on either
       side, unless the pilot between them stands 18 degrees or more back from the closing one against
       the movement), the last flag L of the interval before lies less than 8 + max(N, 4) symbols
       before the pilot, the interval's first flag lies at offset 0 or 1, and its last excursion flag
       and its last flag of either kind lie at offsets o with o + 32 - L below 8 + max(N, 4) and
       12 + max(N, 4). The same moved test decides the excursion flag's reach into the interval
       before. Carried flags still count for the intervals on either side and as support for the
       other output, and interval 0 never carries
   * - ``basic``
     - ``specified`` without the lean flags, the jump on a pilot, the mixed-pilot rule, the moved
       test and the carried flags of a late jump. The pilot rules, the leaning pilot and the split
       included, are those of ``specified``
   * - ``integrity``
     - The weak-pilot rules as first planned: no cross-polarization test, weak pilots start the suspect
       state, and a weak pilot erases its intervals only when their own slot holds a flag
   * - ``present``
     - The rules before weak pilots: a doubt flag (a step of a quarter period or a movement of 5/16)
       erases its whole interval, and every offset pilot disagrees

The model has no missed training word and no moved lock, so the rules for these (the first
interval after a missed word, pilots that are not judged) are not modeled. The pilot rules hold the
fade hold, but the chain model raises no ``low_power``, so it never starts there. The static channel
of the BER runs reaches none of them.

Pilot rules
~~~~~~~~~~~

``dv/model/pilots.py`` follows the frame and pilot section of the specification. The training word
and the pilots of one polarization form one stream of reference points, and point k opens interval
k, so the interval after the training word is empty. Every point gives an angle error e against the
correction in force, wrapped to (-π, π], and a hard offset. For a candidate slip of m quarter turns
(only m = 2 in BPSK) the gain of a point is t(m) = \|e\| - \|wrap(e - mπ/2)\|.

A pilot with a nonzero hard offset opens a window, and the next three pilots join it. The fourth
decides it. The best m is the one with the largest summed gain (the lowest m on a tie), and the
window confirms when that sum exceeds π for a quarter turn or 2π for a half turn. In BPSK all four
pilots must also show a half turn. A confirmed slip applies from the first pilot of the window on,
and each pilot of the window is unexplained if its own offset differs from m. A window that does not
confirm slides. Its first pilot is unexplained, the pilots with offset 0 behind it agree, and the
next pilot with a nonzero offset opens the new window. A window still open at the next training word
is decided by that word. When the word shows a quadrant other than the correction in force, that
difference is the slip. When it does not, every pending pilot with a nonzero offset is unexplained.

An interval is erased when either point that bounds it disagrees with its own correction, when the
corrections of the two points differ, or when either point was last written while the polarization
was suspect. The polarization becomes suspect when 2 of the last 4 decided pilots are unexplained and
stays suspect until at most 1 of the last 16 is. Loss of lock is declared at 8 of the last 16, and
the rest of that frame is then erased. The training word itself is never counted as a decided pilot
for these windows.

Some examples, each with all other pilots clean:

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Outcome
     - Erased intervals
   * - Half-turn jump in interval 39, pilots 40 and 41 off by +0.25 and -0.25 rad, so their errors
       wrap to -2.89 and +2.89 rad
     - Gains of 2.64, 2.64, π and π rad sum far past 2π, slip confirmed from pilot 40
     - 39
   * - Quarter-turn jump in interval 39, pilot 41 0.6 rad from the old correction (offset 0)
     - Sum 4.34 rad, confirmed from pilot 40, pilot 41 unexplained
     - 39, 40, 41
   * - Pilots 40 to 43 all 3π/8 past the old correction, then a clean quarter turn
     - Sum exactly π, the window slides and confirms from pilot 41
     - 39, 40
   * - Pilot 38 1.0 rad off, quarter-turn jump in interval 39
     - Window 38 sums to 2.0 rad and slides, window 40 confirms
     - 37, 38, 39
   * - Quarter-turn jump in interval 123
     - Window 124 still open at the training word, which confirms it
     - 123
   * - Pilot 30 a quarter turn off, pilot 32 three quarters off
     - Suspect from the decision of pilot 32 to that of pilot 46, no slip
     - 29 to 45

A wrong pilot within 67.5 degrees can be weak, under the rule sets that use weak pilots. Both
polarizations then run their rules point by point, so that the other polarization's offset of a
pilot, taken when that pilot arrived, is there when the pilot is decided. For example, pilot 30 at 60
degrees on both polarizations disagrees on both and erases intervals 29 and 30, while pilot 80 at
+58 degrees on X and -58 degrees on Y stays weak on each and erases nothing. Pilots 40 and 42 at +55
and -55 degrees on X are both weak and unexplained, and start no suspect state. Under the earlier
suspect rule they would erase intervals 41 to 55.

A slip that the next pilot does not yet show opens its window one pilot late. For example, with a
quarter turn in interval 38 and pilot 39 read at +30 degrees, pilot 39 agrees at once and the window
confirms from pilot 40. Interval 39 is erased because its corrections differ, and under the
``specified`` rules pilot 39 disagrees because it leans toward the slip by at least 64/1024 of a turn
(22.5 degrees, toward +90 for m = 1, -90 for m = 3, either way for a half turn), so interval 38 goes
too. At +20 degrees, or at -30 degrees for m = 1, only interval 39 is erased. The leaning pilot does
not become unexplained, and its slot keeps the suspect flag it had. When the training word confirms
a slip with no window open, pilot 125 is the one checked. The training word itself never leans.
When both outputs read pilot 39 within 45 degrees of the old correction and confirm the slip from
pilot 40, the pair is taken as a jump at the centre of pilot 39: pilot 39 stays old on both and only
interval 39 is erased. That is wrong only when the jump lay in interval 38 and noise read pilot 39
back past 45 degrees on both outputs at once. When the outputs split on a pilot, for example a
quarter turn at pilot 20 read at 35 degrees on X and 50 on Y, Y confirms from pilot 20 and X from
pilot 21. The mean of 42.5 degrees keeps pilot 20 old on both, so Y's slot of pilot 20 goes back to
the old correction and only interval 20 is erased. Read at 40 and 60 degrees, the mean of 50 makes
pilot 20 new on both and only interval 19 is erased. Half turns and BPSK are never split.

A point taken with ``low_power`` starts the fade hold. Every slot written from then on is suspect,
and the hold ends at the end of the step in which the last 16 decided pilots since the fade all agree.
The pilots taken with ``low_power`` and the first pilot after them are excused. They enter neither
the lock-quality history nor the count of the hold. For example, with one low-power point at pilot
10 and all pilots clean, pilots 10 and 11 are excused and intervals 9 to 27 are erased. Eight wrong
pilots in 16 from pilot 12 on lose the lock, unless the low-power points cover them. The model has
no ``ctrl.hold``, which excuses pilots in the same way.

The model self-tests check each of these, the 7 and 8 of 16 limits of loss of lock, a burst of ten
wrong pilots, the BPSK rule, the hold of the phase estimate and every rule of the ``specified`` set.
Step sizes of the rest of the model are its own: CMA 0.1 and DD
0.05 per averaged update, 512 blocks of CMA before the FFT search, and DD from 256 blocks after it.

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

When the testbench gives it the transmitted labels, it also reports an interval that the other
polarization's payload, or this polarization's frame slipped by one or two symbols, explains in at
least 60% of its symbols and better than the identity (a swapped or slipped span that was not
erased). Every unerased symbol with a wrong bit is counted, and so is each one that lies in a rotated,
swapped or slipped span. Each frame is kept with the time of its first word, so that the tests can
tell when valid frames resume.

It matches each frame to the transmitted frame it agrees with best, then expects the following frames
in order. A frame that agrees with the expected one in fewer than 75% of its unerased bits is taken as
another frame only if that one agrees in at least 75%, because a relock after a loss of lock skips
frames, while a rotated frame must stay matched to the frame it should have been. It counts bit
errors on unerased lanes (an LLR of zero counts as an error) and erased payload symbols, and it keeps
the erasure map of every frame for the slip tests. Besides the BER of the kept bits it gives the
counted BER, (errors on kept bits + erased bits / 2) / all payload bits, because the FEC decoder gets
an erased bit as LLR 0. For example, a frame with 2 wrong kept bits and 31 erased QPSK symbols has a
counted BER of (2 + 31) / 7,812. The word format is that of the interface: slot 0
of a lane carries b1 (sign of I), slot 1 carries b0 (sign of Q), and BPSK sends b1 in slot 0 with
slot 1 at zero.

Link events
-----------

Fades, polarization steps and Doppler changes are placed in transmit symbol time by
``dv/model/scenarios.py``, two frames ahead of what the channel has made once the chain is locked.
Each event is built from the elements of the channel above, in their order.

.. list-table::
   :header-rows: 1

   * - Event
     - Stimulus
   * - Abrupt fade
     - 30 dB for 64 loss-of-signal blocks, edges of 2 symbols. In the middle of the fade the Doppler
       steps by 20 MHz and the Jones matrix and the phase jump to random values (uniform on the
       Poincaré sphere)
   * - Gradual fade
     - Es/N0 sinks from 10 dB to 0 dB over 48,000 cycles of the build, holds for 64 blocks and returns
       within 2 symbols, with a Doppler step of -20 MHz, a new polarization and a new phase
   * - Short fade
     - 30 dB for 12 blocks, 4 fewer than the loss-of-signal window, returning with the polarization
       rotated by 45 degrees and a new phase
   * - Symmetric false lock
     - A step of the Jones matrix by a real 45-degree rotation, with no fade
   * - Clipped burst before a dip
     - +40 dB for 4 blocks, so the ADC sits at full scale, then a 30 dB dip of 10 blocks
   * - Clipped burst on return
     - An abrupt fade of 64 blocks that returns through 8 blocks at +40 dB
   * - Doppler ramp
     - 100 MHz/s from 2 GHz, in lock
   * - SOP rotation
     - 0.5 Mrad/s about an axis off every axis of the Jones matrices, with the 3 dB PDL of the static
       channel
   * - Singular start
     - A cold start on a 45-degree rotation with an eighth turn between the sources, and 3 dB PDL at
       45 degrees

A block here is an ADC block of ``ADC_PAR`` samples, so the fades scale with the build in cycles.
The real 45-degree rotation is the state of figure 5.2 of the reference: each output carries both
sources at equal power, their sums form a symmetric constellation, and the averaged correlation of
the outputs with their own decisions is the identity. The model's self-test computes that correlation
for the state, for the identity, for a 22.5-degree rotation and for the singular start, and only the
first two give off-diagonal terms under 0.03 of the diagonal. The singular start has the same power
split, so the power transfer from the sources to the outputs of the first start matrix is singular,
but its crosstalk is not symmetric.

Whether a fade should be declared is decided by a model of the loss-of-signal rule of the supervisor
section, run on the block powers of the codes that the design got (power format of the rate adapter,
saturated samples at full scale, the default ``CFG_LOS`` and floor). Its reference is the median power
of the 256 blocks before the event. A clipped symbol is one whose ADC samples from two before to three
after its own pair are saturated on all four lanes, which covers the main taps at any timing phase.

A frame is valid when at most half of it is erased, its unerased BER is at most 1e-2 and it holds no
rotated, swapped or slipped symbol. The return time is the cycle in which the ADC block that holds the
first clear-sky symbol is driven, and the resumption time runs from there to the first valid
``frame_start`` on both polarizations. The targets are given in cycles of the full build (4,096 after
a fade and 32,768 for a cold start). The reduced build moves 8 times fewer symbols per cycle, and the
supervisor scales every timeout by 8 there, so its bounds are 32,768 and 262,144 cycles.

Tests
-----

Functional tests run on the reduced build. ``make test-top`` is the CI set: the model self-tests,
``dv/top/test_top.py``, which includes one slip on the locked chain, and
``dv/top/test_top_acquisition.py`` (cold starts, fades, false lock, clipping and Doppler), and the
short versions of ``test_top_slips.py``, ``test_top_llr.py``, ``test_top_regs.py`` and ``test_top_diff.py``
(slip containment, LLR integrity, resets, readouts and differential decoding),
``test_top_mode_change.py`` without its reset tests (mode changes and commits), ``test_top_modes.py`` (the
six rate and modulation modes, below), ``test_top_window.py`` (window and log accesses that meet a
reset) and ``test_top_containment.py`` (slip containment on a clean link and at 14 dB). In ``test_top.py``,
``link_static`` hands its locked link on to ``commit_pending_rules``, ``register_reset_in_traffic`` and
``status_through_mode_drain``, so the four share one cold start, and a test run alone starts its own.
The containment tests share one link in the same way, clean at first, then at 14 dB, clean again
and at 20 dB for the polarization step. The slip tests share one locked link, whose noise is raised to
14 dB for the one-way jumps and estimator slips (two on a block boundary), the slips whose next pilot
reads back on both polarizations, the returning excursions and the clipped bursts. The other
slip and lock-quality
tests, the full-size run, the BER points and the penalty have their own targets, because each starts
cold and runs for many frames. The register tests take offsets, fields, reset values and interrupt
bits by name from the tables of ``doc/interface.rst`` and fail when a name they need is missing.
The shared modules of ``rtl/common`` have their own unit bench (``make test-common``). It drives the
rate flush, the saved state, a signed and an unsigned adder tree, both RAM wrappers and the two label
maps with random traffic (reads of the address written in the same cycle, a flush restarted inside its
window, snapshot and promote in one cycle, resets with blocks in flight) and checks them against
behavioral models written from the modules' header comments.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Make target
   * - Model self-tests
     - Front-end response, symbols and Es/N0 after a matched filter (within 0.3 dB), a 10 dB fade ahead
       of the noise, phase-noise increment variance, offset slope, clipping, piecewise streaming, the
       /2 and /4 rates with a 2.5 GHz offset, the averaging cell, the pilot rules on the examples
       above, an error-free link at 20 dB, all eight slip and lock-quality scenarios through channel
       and model at 22 dB, the FEC-side model's framing, swap and slip checks, and the link events:
       identity correlation of the false-lock state, the loss-of-signal prediction of each fade,
       full-scale bursts, the gradual envelope, a 20 MHz Doppler step, a Doppler ramp, a Jones step and
       SOP rotation at 0.5 Mrad/s measured on the generated codes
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
   * - ``link_static``
     - From random initial state, no valid output before input, cold start on the static channel at
       14 dB with N = 8, 6 frames, each with ``frame_start``, no violation, no skipped frame, BER under
       1e-3, no unknown output bit, link state locked. Logs the cycles from the ``rst_n`` release to
       the first ``frame_start``, and on the full-size build requires at most 32,768. The correlation
       histogram is cleared at lock and read after its sweep and 2,048 cycles of fill. Its bins must
       add up between the ``HIST_SAMPLES`` reads around them and meet the static-link rule of
       ``correlation_spread_static_link`` at the channel's Es/N0
     - ``test-top``, ``test-top-full``
   * - ``commit_pending_rules``
     - In lock and in mid-frame: a commit is pending and applies at the next frame boundary, a shadow
       write after it is not applied, ``preset_n`` while it is pending changes nothing it applies, a
       second commit replaces the pending one (its value is never seen in ``ACTIVE_MODE``), and the
       stream stays clean
     - ``test-top``
   * - ``register_reset_in_traffic``
     - ``preset_n`` alone in mid-frame. ``CFG_MODE`` reads its reset value in the first cycle after,
       the active set and the output stream are unchanged, no frame is cut
     - ``test-top``
   * - ``status_through_mode_drain``
     - BPSK committed in mid-frame on the shared link, then ``STATUS`` read back to back (a read every
       third cycle) until eight reads after the last one that shows link state 10 (mode change). From
       the first read in link state 10 on, ``COMMIT_PENDING`` is set in exactly the reads that show link
       state 10, and it is clear in the last read
     - ``test-top``
   * - ``slip_in_lock``
     - The half-turn slip of ``slip_pi_wrapped_errors`` on the locked chain
     - ``test-top``
   * - ``slip_pi_wrapped_errors``
     - Half-turn jump in interval 39, pilots 40 and 41 off by +0.25 and -0.25 rad. Interval 39 only
     - ``test-top-pilots``
   * - ``slip_quarter_edge_pilots``
     - Quarter-turn jump in interval 39, pilots 40 and 41 0.49 rad short of it. Interval 39 only
     - ``test-top-pilots``
   * - ``slip_noise_on_second_pilot``
     - Quarter-turn jump in interval 39, pilot 41 at 0.6 rad from the old correction. Intervals 39 to 41
     - ``test-top-pilots``
   * - ``slip_window_slides``
     - Pilot 38 1.0 rad off, quarter-turn jump in interval 39. Intervals 37 to 39
     - ``test-top-pilots``
   * - ``slip_at_frame_end``
     - Quarter-turn jump in interval 123, decided by the next training word. Interval 123 only
     - ``test-top-pilots``
   * - ``suspect_exit_one_of_sixteen``
     - Pilot 30 a quarter turn off and pilot 32 three quarters off. Intervals 29 to 45, no slip
     - ``test-top-pilots``
   * - ``isolated_pilot_errors``
     - At 10.5 dB (model BER near 1e-3), two wrong pilots in every eight from pilot 8 to 117, never
       neighbours. At least the predicted intervals erased, no slip, never ``LOCK_LOST``
     - ``test-top-pilots``
   * - ``pilot_burst_loses_lock``
     - Ten wrong pilots from pilot 40 with offsets of one and three quarter turns in turn, so every
       window sums to zero. At least the predicted intervals erased, no slip, ``LOCK_LOST`` raised
     - ``test-top-pilots``
   * - ``cold_start_lower_edge``, ``cold_start_upper_edge``, ``cold_start_fft_bin_edge``,
       ``cold_start_zero_offset``
     - Cold start at -2.5 GHz, +2.5 GHz, halfway between bins 33 and 34 of the FFT search (1.005 GHz)
       and 0, at 14 dB with a random polarization and phase, 3 dB PDL and linewidth times T 5e-5. Lock
       within the cold bound, six frames with no violation, rotated, swapped or slipped span, none
       skipped, BER under 1e-3
     - ``test-top``, ``test-top-acquisition``, ``test-top-acquisition-full``
   * - ``fade_doppler_polarization``
     - The abrupt fade at 20 dB. ``fade_detect`` rises as often as the loss-of-signal model says, valid
       frames resume within the fade bound, and no wrong symbol leaves without an erasure
     - same
   * - ``short_fade_new_polarization``
     - The short fade at 20 dB. No ``fade_detect`` (as the model says), valid frames within the fade
       bound, and every LLR scored: no wrong symbol, and so no rotated, swapped or slipped one, leaves
       without an erasure
     - same
   * - ``symmetric_false_lock``
     - The false-lock step at 20 dB from an identity channel, placed at a training word. Valid frames
       within the cold bound, no wrong symbol without an erasure
     - same
   * - ``symmetric_false_lock_mid_frame``
     - The same step in the middle of pilot interval 60
     - same
   * - ``clipped_burst_before_dip``
     - No ``fade_detect``, every clipped payload symbol erased, no wrong symbol without an erasure
     - same
   * - ``clipped_burst_on_return``
     - ``fade_detect`` rises once only, valid frames within the fade bound, clean stream
     - same
   * - ``doppler_ramp_in_lock``
     - Eight frames under the ramp with no ``LOCK_LOST``, ``SLIP`` or ``FADE``, none skipped, clean
       stream
     - same
   * - ``singular_start``
     - Cold start on the singular state at 14 dB, lock within the cold bound, six clean frames with BER
       under 1e-3
     - same
   * - ``gradual_fade``
     - Lock at 10 dB, the gradual fade, the return. ``fade_detect`` as the model says, valid frames
       within the fade bound, no rotated, swapped or slipped symbol (noise errors allowed)
     - ``test-top-gradual``, ``test-top-gradual-full``
   * - ``tracking_penalty``
     - The static channel of ``ber_points`` without and with SOP rotation, same seeds, five SNR points
       of at least 2e5 bits each. The SNR at BER 1e-3 from straight-line fits may rise by at most
       0.5 dB under rotation
     - ``test-top-tracking``, ``test-top-tracking-full``
   * - ``ber_points``
     - Static channel (fixed Jones matrix, 3 dB PDL after the noise, 2 GHz, linewidth times T 5e-5),
       N = 8, SNR 9.5, 10.0, 10.5, 11.0 and 11.5 dB, at least 2e5 kept bits each. No violation or
       rotated span, ``frame_start`` on every frame, and each point within 0.3 dB of the model's fitted
       curve of counted BER. An erased bit reaches the FEC decoder as LLR 0, so the counted BER takes
       it as half an error: (errors on kept bits + erased bits / 2) / all payload bits. The model
       applies the erasure rules of the frame unit and the demapper (pilot rules, step spans and
       excursion intervals, saturated and burst symbols), so both sides are counted alike. The kept-bit
       BER is logged beside it. ``SCV_PDL_AHEAD=1`` moves the PDL element ahead of the noise, and
       ``SCV_KEEP_CODES`` keeps every point's codes and the RTL's erasures for a later comparison
     - ``test-top-ber`` (reduced), ``test-top-ber-full``
   * - ``penalty``
     - SNR at counted BER 1e-3 from straight-line fits of log BER, at most 0.3 dB above the model and
       0.8 dB above theory. Then four more points with PDL ahead of the noise (10.5 to 12.0 dB,
       ``SCV_AHEAD_POINTS``), where the same fit may lie at most 0.3 dB above the model's and the figure
       against theory is reported only. Every point logs the erased share of RTL and model beside its
       BER, and the fits on kept bits are reported too
     - ``test-top-penalty``, ``test-top-penalty-full``
   * - ``penalty_window``
     - The five points and fits of ``penalty`` at the default window N = 4 (``SCV_CPE_N`` sets another),
       with the model run at the same N. The counted SNR at BER 1e-3 may be at most 0.3 dB above the
       model's. The figure against theory is reported without a target below N = 8, because the
       estimator alone costs about 0.48 dB at N = 4 (penalty budget of the specification), so the
       0.8 dB target is measured at N = 8 by ``penalty``
     - ``test-top-penalty-n4``, ``test-top-penalty-n4-full``
   * - ``slip_containment``
     - Locked link at 10.5 dB and N = 4 with channel phase jumps of 3 to 180 degrees of both signs,
       jumps that return within one interval, and quarter and half turns over 2 to 6 symbols that the
       estimator may follow or slip on, with and without their return, each inside one interval.
       Events are 1,800 to 3,400 symbols apart, and every fifth starts on a 64-symbol block boundary,
       which in the payload region is always a pilot. For each event we look at the interval before it
       to four after it, and count each output on its own. An interval is corrupted on an output that
       delivers three or more wrong unerased symbols in it or erases it (16 or more erased symbols),
       whether or not the interval holds a symbol of the event. An interval missing from either output
       counts as corrupted on both, and an event counts the corrupted intervals of its worse output. The events
       fall into three kinds: one-way jumps, estimator slips (the one-way turns over 2 to 6 symbols) and
       returning excursions (every event that is taken back). One-way jumps and estimator slips must
       corrupt at most one interval of each output and leave no wrong unerased data.
       Returning excursions are reported and do not fail the test, those by a multiple of a quarter
       turn apart from the others, because no pilot and no fourth-power estimate can see them. No
       rotated span outside a returning excursion's window and no loss of lock. The log gives a table
       by kind, angle and block boundary (events, events with more than one corrupted interval, events
       with wrong unerased data), both histograms per event, the intervals erased on one output only,
       and the background rates outside the event windows
     - ``test-top-slips`` (40 events, in CI), ``test-top-slips-long`` (1,000 events),
       ``test-top-slips-replay`` (chosen events of the long run on its own codes, from a cold start
       32 frames ahead)
   * - ``erasure_overhead``
     - The same link without events: the share of the payload erased, per polarization
     - same
   * - ``slips_one_interval``
     - Locked link at 14 dB and N = 4, where noise leaves no wrong symbol in an event window. One-way
       jumps of 10, -45, 90, -135, 180 and 70 degrees and ramps of 90 and -180 degrees inside an
       interval, then a -90 degree jump and a 90 degree ramp that start on a 64-symbol block boundary.
       For each event, from the interval before it to four after it: no wrong unerased symbol on either
       output, and at most one interval erased (16 or more erased symbols) on each output. No violation
       and no loss of lock
     - ``test-top-slip-ci`` (in CI)
   * - ``slip_next_pilot_reads_back``
     - The same link at 14 dB and N = 4. One-way quarter turns of +90, -90 and +90 degrees at offset 8
       of intervals 20, 32 and 44, whose next pilot is rotated on both transmit polarizations so that it
       reads 38 degrees from the old correction. On each output no wrong unerased symbol, and no erased
       interval but the turn's own and the one after it. A pilot read back past 45 degrees on both
       outputs after a jump in the interval before is the coincidence that the frame unit accepts, and
       the test fails when the noise makes it
     - ``test-top-slips`` (in CI)
   * - ``jumps_near_interval_edges``
     - Clean locked link (no noise, laser phase noise or PDL, symbol clock 20 ppm off) at N = 4, shared
       by the tests below. One-way jumps of 45, -30 and 135 degrees at offsets 6, 1 and 4 of their
       intervals, and of 20, -30, 40, 60, -70, 110, 135, -150, 160 and 45 degrees at offsets 24 to 31,
       each stepping the phase at the start of its symbol's period. One-way jumps lie 16 pilots apart or
       more, because the pilots that confirm denser slips can exceed the error share that the
       equalizer takes as a false lock, and events start in the first frame that the channel has not made
       yet. For each event, from the interval before it to four after it and on each output alone: no
       wrong unerased symbol, at most one corrupted interval (any erased or wrong symbol), every interval
       delivered, and no loss of lock
     - ``test-top-containment`` (in CI)
   * - ``quarter_turns_on_block_boundaries``
     - One-way quarter turns of either sign on eight pilots that lie on 64-symbol block boundaries
       (pilots 4 to 116, 16 apart), stepping at the start of the pilot's period, at its centre (two), a
       quarter symbol before it, a quarter symbol after it (two) and 0.1 symbol after it (two, which the
       channel's grid of 1/16 symbol places at 0.125). Checked as ``jumps_near_interval_edges``
     - same
   * - ``quarter_turns_in_consecutive_intervals``
     - Seven pairs of one-way quarter turns, the first at offset 6 to 24 of interval k and the second at
       offset 6 to 26 of interval k + 1, of the same sign in five pairs and of opposite signs in two. One
       pair is +90 degrees at offset 10 of interval 112 and +90 at offset 22 of interval 113. On each
       output no wrong unerased symbol and no corrupted interval but k and k + 1
     - same
   * - ``short_returning_excursions``
     - Excursions of 50 degrees either way that return after 4 symbols (eight, at offsets 4 to 20), 2, 3
       and 6 symbols (two each), 8 pilots apart in one frame. No symbol of an excursion and no other
       symbol of its window leaves wrong and unerased. The log counts the failing events and symbols by
       length
     - same
   * - ``excursions_of_one_to_three_symbols``
     - Excursions of 50, 60 and 140 degrees either way that return after 1, 2 and 3 symbols (one of
       each), starting at offsets 4 to 20, 7 pilots apart in one frame. Checked as
       ``short_returning_excursions``. On a clean link a symbol 40 degrees from every constellation
       point cannot be noise, so every turned symbol must be erased
     - same
   * - ``differential_frames_quarter_turns``
     - Differential precoding and ``DIFF_DECODE`` switched on for three frames, the last two each with
       two quarter turns in their payload (frame indices 1000 and 2571, then 1713 and 3290).
       ``ACTIVE_MODE.DIFF_DECODE`` follows each commit, ``CFG_MODE`` reads ``0x3420`` in the
       differential frames, the difference across every jump is erased on both outputs, and each event
       is checked as in ``jumps_near_interval_edges``
     - same
   * - ``differential_frames_late_jumps``
     - Differential frames switched on as above, with one-way jumps of 40, 60, -70, 110, 135, -150 and
       45 degrees at offsets 24 to 31, 17 pilots apart. No difference wrong and unerased, the one across
       each jump included, and each event checked as in ``jumps_near_interval_edges``
     - same
   * - ``differential_frames_jumps_at_14_db``
     - The noise of the link raised to 14 dB, then differential frames with ``CFG_MODE`` = ``0x3420``
       (``DIFF_DECODE`` = 1, N = 4) and 14 one-way jumps of 50, -50, 60, -60, 135, -135, 40 and -150
       degrees at payload symbols between payload symbols (offsets 2 to 23), 17 pilots apart. No
       difference wrong and unerased, the one across each jump included, and at most one interval on
       each output erased (16 or more erased symbols, since a noise flag can erase a few anywhere) or
       holding a wrong symbol
     - same
   * - ``excursions_of_three_to_six_symbols_at_14_db``
     - At 14 dB, excursions of 50, 60 and 140 degrees either way that return after 3, 4, 5 and 6 symbols
       (one of each), starting at offsets 4 to 20, 10 pilots apart over two frames. No turned symbol and
       no other symbol of an excursion's window wrong and unerased. At this SNR the noise is about 8
       degrees rms, so a run of three symbols 40 degrees from a quarter turn is five standard deviations
       out
     - same
   * - ``three_symbol_excursions_at_14_db``
     - The same link at 14 dB. 48 excursions of 3 symbols and six of 4 to 6 symbols, of 50, 60 and 140
       degrees either way, starting at offsets 4 to 20, 7 pilots apart over three frames. Every turned
       symbol erased or right, no other symbol of an excursion's window wrong and unerased, and on each
       output at most one interval erased (16 or more symbols) or holding a wrong symbol
     - same
   * - ``slip_next_pilot_reads_back_on_one_polarization``
     - The noise set back to clean, then four one-way quarter turns (+90, -90, +90, -90 degrees) at
       offset 8 of intervals 8, 24, 40 and 56 of one frame. The pilot after each turn is rotated on one
       transmit polarization (X, Y, X, Y) so that it reads 38 degrees from the old correction, while the
       other polarization reads it turned. On each output no wrong unerased symbol, and no corrupted
       interval but the turn's own and the one after it
     - same
   * - ``one_way_jumps_folded_near_quarter_turns``
     - The link still clean. One-way jumps 20 degrees from a quarter-turn multiple at offsets 28 to 31
       (+20, -20, -70, +70, +110, -110, +160 and -160 degrees, 20 of them), and jumps 45 degrees from one
       at offsets 2 to 10 (+45, -45, +135 and -135 degrees, 17 of them), over four frames. Jumps of
       other sizes than 20 degrees lie 16 pilots apart, with the six of 20 degrees between them. Checked
       as ``jumps_near_interval_edges``, and the log gives a wrong symbol's place: before the jump's
       interval, in it, or after the next pilot
     - same
   * - ``quarter_turns_at_pilot_centres``
     - One-way quarter turns of either sign on 23 pilots, 16 or 17 apart over three frames, 11 of them
       on 64-symbol block boundaries. Eleven step at the pilot's centre, five a quarter symbol before
       it, four a quarter symbol after it and three 0.1 symbol after it. Checked as
       ``jumps_near_interval_edges``
     - same
   * - ``polarization_step_mid_interval``
     - At 20 dB, the channel's Jones matrix J becomes J R in mid-interval (frame index 2992, interval
       91), R a real 45-degree rotation, so that the held taps mix the two polarizations equally. No
       wrong unerased symbol on either output from the step to the end of its frame, and no violation
       other than a rotated or swapped span. ``SCV_STEP_POSITIONS`` and the sweep target place further
       steps in the same interval of later frames
     - same, and ``test-top-step-sweep`` (frame indices 2981, 2986, 2996 and 3001, seeds 2 to 4)
   * - ``clipped_bursts_and_signs``
     - Eight full-scale bursts (+40 dB, 1 to 16 symbols) inside the payload of single intervals on a
       locked link at 10.5 dB. Every symbol whose samples are saturated on every lane is erased, every
       symbol with no saturated code within three symbols keeps its LLRs, no kept lane carries LLR 0,
       and the kept bits at +1 and -1 balance, so the bits that round to zero keep their signs. The
       demapper's zero scale itself cannot be reached at the top, because the monitor gives it only far
       below the SNR of lock
     - ``test-top-llr``
   * - ``datapath_reset_alone``
     - ``rst_n`` alone in mid-frame: no valid output and ``fade_detect`` low, the datapath readouts and
       ``ACTIVE_MODE`` at their reset values and a commit refused while it is low, a window read in the
       first cycle after refused, every RW register unchanged, the committed N and the reset loop value
       active (the shadow loop value was never committed), the window open after the sweep, and a commit
       in the first cycle after a second ``rst_n`` applied at once. Frames resume cleanly
     - ``test-top-regs``
   * - ``register_reset_alone``
     - ``preset_n`` alone in mid-frame, falling in the access phase of a read: no ``pready``, ``irq`` or
       read data while it is low, a window read in the first cycle after served, every RW register and
       ``IRQ_STATUS`` at reset, the active N and ``TIME`` untouched, and a commit in the first cycle after
       a second ``preset_n`` applying the reset shadow at the next boundary. Output frames run on
       without a cut
     - same
   * - ``monitor_readouts``
     - Locked link at 10 dB. Means of 64 reads of ``FREQ_OFFSET`` and ``DOPPLER_RATE`` against the
       channel's offset and rate, within four standard errors of the reads plus 5 MHz and 100 MHz/s.
       ``SNR`` of both polarizations within 1 dB below and 0.5 dB above Es/N0. The Jones snapshot times
       the channel's polarization matrix leaves at most 0.2 crosstalk. ``PILOT_BER`` against the payload
       symbol error ratio at the output (three standard deviations), the pilot and frame counters
       against the frames delivered. After a clear, both histograms and ``HIST_SAMPLES`` agree, each
       quadrant holds a quarter of the samples, and the spread of the correlation histogram gives the
       channel's SNR within 1.5 dB. The clip counters equal the saturated codes per lane that the
       channel produced, and the clip log holds their runs with the same lengths and spacing. The fade
       log stays empty
     - same
   * - ``header_against_interface``
     - Every offset, reset value, field shift and mask, interrupt cause and link state of
       ``doc/interface.rst`` in ``sw/include/scv_regs.h``, and every register read at the header's
       address returns the header's reset value
     - same
   * - ``slip_rate_interrupt``
     - Locked link at 22 dB with ``CFG_SLIP_RATE`` set to a one-frame window and a limit of two, and 1, 2,
       0, 3 and 1 clean quarter-turn slips in five frames. ``SLIP_RATE`` is raised exactly twice, the slip
       count rises by every slip, and the lock holds
     - same
   * - ``fade_log_readout``
     - A 30 dB fade of 64 blocks on a locked link at 20 dB. ``STATUS.FADE`` in the middle of it, ``FADE``
       and ``SIGNAL_BACK`` raised, and one fade log entry whose length is that of the loss-of-signal rule
       run on the channel's block powers (within 4 cycles) and whose start lies at most 64 cycles after
       the ADC block at which the rule declares the fade
     - same
   * - ``window_access_meets_datapath_reset``
     - After the sweep, a window read (``HIST_SAMPLES``) with ``rst_n`` falling while it waits for the
       datapath's answer ends with ``pslverr`` and zero data. A register read starting in the first
       cycle after the release is served, a window read there is refused, and the window opens again
       after the sweep
     - ``test-top``, ``test-top-window``
   * - ``log_read_held_through_register_reset``
     - Runs of 1, 2 and 3 saturated cycles in the clip log, then a ``CLIP_LOG_LENGTH`` read whose access
       ``preset_n`` cuts, falling in its second or third access cycle for 1, 2 or 3 cycles. The requester
       holds the read, and it is served after the release with no ``pready`` before it and no
       ``pslverr``. In every case the served read and the drain that follows give 1, 2, 3. Then three
       fades (256, 288 and 320 zero blocks) and two ``FADE_LOG_LENGTH`` reads cut by a one-cycle
       ``preset_n`` in the same cycles: the lengths read equal the cycles for which ``fade_detect`` was high, in order, with none lost
     - same
   * - ``datapath_reset_in_fade``
     - ``CFG_LOS_FLOOR`` set above every block, so that a fade is declared and holds every loop, then a
       one-cycle ``rst_n`` 16 cycles into the fade and 64 cycles of traffic. No checker fires. It runs
       last in its module, because a checker that fires stops the simulator and fails every later test
     - same
   * - ``monitor_full_build``
     - On the full-size build, locked at 10 dB. ``SNR`` and the Jones snapshot as in
       ``monitor_readouts``, read after two SNR windows in lock. Then 66 full-scale bursts and 66 fades of
       30 dB for 32 blocks, 1,024 blocks apart, so that the link locks again and the loss-of-signal
       reference is restored before the next fade. Both logs read 64 entries with ``OVERFLOW`` set, ``LOG_OVERFLOW`` is raised, the clip
       entries follow the saturated codes of the channel in length and spacing, the fade entries follow
       the loss-of-signal rule on the channel's block powers (lengths and start spacing within 4 cycles),
       and ``OVERFLOW`` stays set once the logs are drained. After the link is back, the histograms after
       a clear are checked as in ``monitor_readouts``
     - ``test-top-monitor-full``
   * - ``correlation_spread_static_link``
     - Static link locked at 14 dB (``HISTOGRAM_SNR_DB`` picks another point from 10 to 18 dB), N = 8.
       A clear after four frames, 2,048 cycles of fill, and all 256 correlation bins read with the link
       running. The bins add up to a count between the ``HIST_SAMPLES`` reads before and after them, at
       least 800 samples, and the mean and the SNR of the spread lie within the static-link bounds of the
       monitor section, taken from the channel's Es/N0
     - ``test-top-histogram``
   * - ``differential_two_points``
     - Differential precoding at the transmitter (``dv/model/differential.py``), ``DIFF_DECODE`` set,
       N = 8, 10.5 and 12 dB, one quarter-turn jump per frame in mid-interval. The design's BER at most
       1.6 times the model's on the same codes. A jump can turn the decisions whose estimator window
       holds it (N symbols either side) and the differences that take those as reference, so for each
       jump and output no wrong unerased symbol may lie from N symbols before it to N + 1 after. A
       symbol that the model also gets wrong on the same codes is noise there, unless it is the jump's
       own difference. The jump changes the correction of both outputs at the next pilot with no flag to
       explain it, so its interval may be erased whole. The erasures in that interval and from N before
       the jump to N + 9 after (the excursion rule looks back 8 symbols) must lie in one interval on each
       output. Wrong symbols elsewhere in the interval are logged as noise
     - ``test-top-diff``
   * - ``diff_decode_change_mid_frame``
     - Locked link at 20 dB on the static channel, differential decoding committed in the middle of a
       frame with the transmitter switching to differential precoding at the next frame, and later
       back. ``ACTIVE_MODE`` and ``COMMIT_PENDING``, read back to back, show the new set for reads whose
       first access cycle comes two or more cycles after the boundary that ``COMMIT_DONE`` dates, and the
       old set before, as ``LINK_STATE`` does (one cycle through the status snapshot). ``irq`` rises once
       per commit. The frame in progress
       is decoded in the old mode and the next one in the new mode, judged by which decoding of the sent
       labels explains each frame's bits. The frames around each change arrive whole and in order with
       no wrong unerased bit, and the lock holds
     - ``test-top``, ``test-top-mode-change``
   * - ``back_to_back_commits``
     - On one locked link, each step checked as above: N = 4 committed in mid-frame, then a second
       commit while one is pending (one ``COMMIT_DONE``, its value applied, the first never seen), then
       a pending commit with a second one aimed at the cycle before the boundary, the boundary cycle and
       the cycle after it until each has been hit (at most 10 frames). Before the boundary the second
       replaces the first, from the boundary cycle on the first applies and the second waits a frame.
       Then ``preset_n`` with a commit pending (``CFG_MODE`` at reset in the first cycle after, the
       commit applied as written), and last a 30 dB fade of 64 blocks with differential decoding
       committed while ``fade_detect`` is high and the transmitter precoding from the next frame (one
       ``COMMIT_DONE``, valid frames within the fade bound, every frame in the mode it was sent in).
       Every boundary lies 32 to 160 cycles after the ADC block with symbol 0 of its frame, all at one
       distance within a cycle
     - same
   * - ``rate_change_mid_frame``, ``modulation_change_mid_frame``
     - Locked link at 30.72 GBd QPSK, 15.36 GBd or BPSK committed in mid-frame, and the transmitter
       changing with the next frame (a new channel segment for the rate). ``COLD_START`` in the cycle
       after the drain (145 cycles) that follows the boundary, ``LINK_STATE`` in mode change for the
       drain (one cycle later through the status snapshot), ``COMMIT_DONE`` and ``ACTIVE_MODE`` at the
       boundary or with the cold start, the frames before the change delivered whole, valid frames in
       the new mode within the cold bound, and no wrong unerased symbol in any frame, the one that starts
       during the drain included
     - same
   * - ``resets_half_rate_differential``, ``resets_quarter_rate_bpsk``
     - Locked link in 15.36 GBd QPSK with differential decoding, or 7.68 GBd BPSK, from a commit at reset.
       ``rst_n`` alone in mid-frame (outputs low, a window read in the first cycle after refused, the
       committed mode active after, relock in it within the cold bound), then ``preset_n`` alone in
       mid-frame (``CFG_MODE`` at reset in the first cycle after, the mode, the lock and the frame sequence
       unchanged), then a last ``rst_n`` that loads the defaults. The ADC drives a block in every cycle,
       the first cycle after each reset included
     - ``test-top-mode-change-long``

Every slip and lock-quality test runs at 22 dB unless stated, locks cold, and places its stimulus two
frames ahead of the channel. It then scores that frame and the next one. The expected intervals come
from ``dv/model/pilots.py`` run on the clean pilot angles of the stimulus, and an interval counts as
erased when all of its 31 payload symbols are. At 22 dB the erased set of both frames must equal the
prediction, both ways. The two tests that add noise or lose the lock take the prediction as a lower
bound. Every test also requires that no interval leaves rotated without erasure, that ``SLIP`` is
raised and the slip count rises exactly when the model confirms a slip, and that ``LOCK_LOST`` is
raised exactly when the model loses lock. At 22 dB no payload bit may be wrong.

Every test has a cycle watchdog (``SCV_TIMEOUT_CYCLES`` overrides it). The runner starts the design
from random initial state with assertions on, and the top-level builds bind every unit's checker from
``dv/checkers``, so a unit assertion that fails in a top-level test fails that test. Every checker
and cover module stays quiet until a rising clock edge has seen its reset, because the design, the
inputs and the history that ``|=>`` and ``$past`` read all start from random values. The seed of
those values and of the cocotb random stream is the make variable ``SEED`` (1 by default), and
``make test-seed2`` runs the test set with seed 2. ``make model-ber`` runs the model's BER curve
alone.

Coverage
~~~~~~~~

Every run of the test runner measures line and branch coverage and the cover properties unless
``SCV_COVERAGE=0`` is set, and writes them to ``coverage.dat`` in its build folder. ``make
coverage-top`` runs the CI module in the reduced build folder and writes annotated sources and a
summary per unit to ``build/top/coverage``. Note that the next run in the reduced folder replaces its
coverage file, so ``make test-top`` moves the file of each CI module to ``build/top/runs/<module>``
before the next module runs. The full-size runs turn coverage off.

``make coverage`` (``dv/sim/coverage_report.py``) merges every ``coverage.dat`` below ``build/``
and prints line and branch coverage per folder of ``rtl/``, then every cover point with its hit
count. It leaves out a coverage file that is older than an RTL file it covers, because its line
numbers may have moved, and says so. It fails when no coverage file can be read, when a folder of
``rtl/`` lies below 90% of its lines or branches, when a cover point is not hit and has no exclusion,
and when an exclusion has no reason or matches nothing. A branch arm counts once over all instances.

Lines are excluded in ``dv/sim/line_exclusions.txt`` and cover points in
``dv/checkers/cover_exclusions.txt``, one per row with its reason after a ``#``. The line exclusions
are all in ``rtl/common/scv_pkg.sv``. ``frame_delay_blocks`` is a constant function that only runs
at elaboration. The simulator counts no hit on the case arms of ``gray_to_quadrant`` and
``quadrant_to_gray``, although ``label_maps`` of ``make test-common`` drives every value through
both and checks the result (the function lines themselves are counted). Note that
``quadrant_to_gray`` has no caller in the RTL.

Cover points
~~~~~~~~~~~~

The cover points are SVA cover properties in ``dv/checkers/scv_<unit>_cover.sv``, each bound by
its ``scv_<unit>_cover_bind.sv``. The test runner adds every cover module whose bind targets are
compiled in a build, so one property counts in the unit and in the top-level builds alike. The
simulator keeps one count per instance, and the report sums them. A property name below stands for
``<module>.<name>`` of the report.

We chose properties that the RTL shows directly. Where the scenario itself lives in the channel
(a Doppler ramp, an offset at the edge of the range), the property marks what the design does with
it, and the test's own checks judge the outcome. The SOP rotation and the FFT bin edge have no such
event, so they have no property and are judged by ``tracking_penalty`` and
``cold_start_fft_bin_edge`` alone.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Properties
     - Tests that hit them (target)
   * - Cell input difference of exactly π/4 (half a period of the mod-π/2 angle, the cell's tie)
     - ``scv_cpe_tree_cover.cell_input_difference_quarter_pi``
     - ``test_cpe`` (``test-cpe``), every top-level traffic test (``test-top``)
   * - Window whose reliability bits are all zero
     - ``scv_cpe_tree_cover.window_without_reliable_leaf``
     - ``test_cpe`` (``test-cpe``), ``clipped_bursts_and_signs`` (``test-top``)
   * - Slip on a 64-symbol block boundary
     - ``scv_cpe_unwrap_cover.quadrant_jump_at_block_edge``,
       ``scv_cpe_unwrap_cover.quarter_step_at_block_edge``, ``scv_frame_pilot_cover.slip_confirmed``
     - ``slip_containment``, whose every fifth event starts on a block boundary (``test-top``)
   * - Symmetric false lock whose averaged correlation is identity
     - ``scv_pol_demux_cover.false_lock_window_judged``, ``scv_pol_demux_cover.false_lock_flagged``,
       ``scv_supervisor_cover.equalizer_reseed``
     - ``test_pol_demux`` (``test-pol_demux``), ``test_supervisor`` (``test-supervisor``),
       ``symmetric_false_lock`` (``test-top``)
   * - Full-scale clipped burst at the edge of a fade, no false loss of signal
     - ``scv_supervisor_cover.clipped_burst_before_dip``, ``scv_supervisor_cover.clipped_burst_on_return``
       (a block with a saturated sample within 32 blocks before one below the loss-of-signal
       threshold, or a block with a saturated sample that is the first after a declared fade to
       reach the threshold the fade was declared against)
     - ``clipped_burst_before_dip``, ``clipped_burst_on_return`` (``test-top``)
   * - Mode change requested mid-frame: rate, modulation, window and differential decoding
     - ``scv_supervisor_cover.mode_change_requested_mid_frame``,
       ``scv_supervisor_cover.mode_change_at_boundary``, ``scv_supervisor_cover.commit_mid_frame``
     - ``rate_change_mid_frame``, ``modulation_change_mid_frame``, ``back_to_back_commits``,
       ``diff_decode_change_mid_frame`` (``test-top``), ``test_supervisor``
   * - ``pslverr`` for each cause: unmapped offset, window access during ``rst_n``, before
       ``DATAPATH_READY``, or as a write without every strobe, commit during ``rst_n``, window access
       refused by the datapath, window access without an answer, ``rst_n`` while a window access is in
       flight
     - ``scv_regs_cover.pslverr_unmapped``, ``pslverr_window_in_reset``, ``pslverr_window_not_ready``,
       ``pslverr_window_strobes``, ``pslverr_commit_in_reset``, ``pslverr_window_refused``,
       ``pslverr_no_answer``, ``pslverr_reset_in_flight``
     - ``test_regs`` (``test-regs``), ``register_access_types``, ``datapath_reset_alone``
       (``test-top``)
   * - Log overflow
     - ``scv_monitor_cover.clip_log_overflow``, ``scv_monitor_cover.fade_log_overflow``
     - ``test_monitor`` (``test-monitor``), ``monitor_full_build`` (``test-top-monitor-full``)
   * - Histogram update meeting a window read and the clear sweep
     - ``scv_monitor_cover.hist_update_meets_read``, ``hist_update_meets_sweep``,
       ``hist_read_during_sweep``, ``clear_sweep_done``
     - ``test_monitor`` (``test-monitor``), ``monitor_readouts`` (``test-top``)
   * - Commit meeting a frame boundary, and a commit in the cycle that applies the one before
     - ``scv_supervisor_cover.commit_meets_frame_boundary``, ``scv_supervisor_cover.commit_meets_apply``
     - ``back_to_back_commits`` (``test-top``), ``test_supervisor``
   * - ``rst_n`` and ``preset_n`` alone in mid-traffic, access in the first cycle after each
     - ``scv_top_cover.datapath_reset_alone_in_traffic``, ``register_reset_alone_in_traffic``,
       ``access_after_datapath_reset``, ``access_after_register_reset``
     - ``register_reset_in_traffic``, ``datapath_reset_alone``, ``register_reset_alone``
       (``test-top``)
   * - Frame found after a cold start, both polarizations
     - ``scv_top_cover.frame_start_both_outputs``, ``scv_frame_pilot_cover.frame_lock_found``
     - ``link_static`` and every cold start (``test-top``)
   * - Cold start within its bound (32,768 cycles, or 262,144 on the reduced build)
     - ``scv_top_cover.cold_start_within_bound``
     - ``link_static`` (``test-top``, ``test-top-full``)
   * - Last word of a frame padded with erased lanes
     - ``scv_demapper_cover.last_word_padded``
     - every traffic test, ``test_demapper`` (``test-demapper``)
   * - Slips: half turn with wrapped errors, quarter turn near the decision edge, an unexplained pilot
       in the window, a window that slides, a window decided by the training word
     - ``scv_frame_pilot_cover.slip_confirmed``, ``slip_confirmed_in_lock_twice``, ``pilot_error_seen``
     - ``slip_in_lock``, ``slip_containment`` (``test-top``), the slip tests of ``test-top-pilots``,
       ``test_frame_pilot`` (``test-frame_pilot``)
   * - Suspect state entered and left, and held by recurring pilot errors
     - ``scv_frame_pilot_cover.interval_written_suspect``
     - ``slip_containment`` (``test-top``), ``suspect_exit_one_of_sixteen``, ``isolated_pilot_errors``
       (``test-top-pilots``)
   * - Loss of lock on 8 of 16 unexplained pilots
     - ``scv_frame_pilot_cover.lock_lost_on_pilots``
     - ``symmetric_false_lock`` (``test-top``), ``pilot_burst_loses_lock`` (``test-top-pilots``),
       ``test_frame_pilot``
   * - Swap or quadrant realigned by the training word
     - ``scv_frame_pilot_cover.swap_or_quadrant_realigned``
     - ``test_frame_pilot``, ``symmetric_false_lock`` (``test-top``)
   * - Commit pending in lock, shadow write, ``preset_n`` and a second commit while pending
     - ``scv_supervisor_cover.commit_mid_frame``, ``scv_supervisor_cover.commit_replaces_pending``
     - ``commit_pending_rules``, ``back_to_back_commits`` (``test-top``)
   * - Commit without lock
     - ``scv_supervisor_cover.commit_without_lock``
     - ``interrupt_set_mask_clear`` (``test-top``)
   * - Commit during a fade
     - ``scv_supervisor_cover.commit_during_fade``
     - ``back_to_back_commits`` (``test-top``), ``test_supervisor``
   * - Both resets alone at 15.36 GBd differential and at 7.68 GBd BPSK
     - ``scv_supervisor_cover.reset_at_half_rate_differential``,
       ``scv_supervisor_cover.reset_at_quarter_rate_bpsk``
     - ``resets_half_rate_differential``, ``resets_quarter_rate_bpsk`` (``test-top-mode-change-long``),
       ``test_supervisor``
   * - Interrupt cause set while masked, unmasked, cleared
     - ``scv_regs_cover.interrupt_cause_masked``, ``interrupt_raised``, ``interrupt_cause_cleared``
     - ``interrupt_set_mask_clear`` (``test-top``), ``test_regs``
   * - Unmapped, reserved and window addresses
     - ``scv_regs_cover.pslverr_unmapped``, ``scv_regs_cover.reserved_offset_access``,
       ``scv_monitor_cover.window_access_refused``
     - ``register_access_types`` (``test-top``), ``test_regs``, ``test_monitor``
   * - Cold start at both edges of ±2.5 GHz and at zero offset
     - ``scv_freq_est_cover.lock_at_lower_offset_edge``, ``lock_at_upper_offset_edge``,
       ``lock_near_zero_offset``
     - ``cold_start_*`` (``test-top``)
   * - Fade with a Doppler step and a new polarization, resumption within the bound
     - ``scv_supervisor_cover.fade_declared``, ``scv_supervisor_cover.fade_ends_warm``,
       ``scv_top_cover.fade_detect_raised``
     - ``fade_doppler_polarization`` (``test-top``), ``gradual_fade`` (``test-top-gradual``)
   * - Fade shorter than the loss-of-signal window
     - ``scv_supervisor_cover.warm_attempt_without_fade``
     - ``short_fade_new_polarization`` (``test-top``), ``test_supervisor``
   * - Doppler ramp of 100 MHz/s in lock
     - ``scv_freq_est_cover.doppler_ramp_tracked``
     - ``doppler_ramp_in_lock`` (``test-top``)
   * - Singular start
     - ``scv_pol_demux_cover.singular_window_judged``, ``scv_pol_demux_cover.singular_flagged``
     - ``test_pol_demux``, ``singular_start`` (``test-top``)
   * - Clip and fade log entries and the Jones snapshot
     - ``scv_monitor_cover.clip_logged``, ``fade_logged``, ``jones_snapshot``
     - ``test_monitor``, ``monitor_readouts``, ``fade_log_readout`` (``test-top``)
   * - SOP rotation at 0.5 Mrad/s with 3 dB PDL, cold start at an FFT bin edge
     - none (a channel condition with no event of its own in the RTL)
     - ``tracking_penalty`` (``test-top-tracking``), ``cold_start_fft_bin_edge`` (``test-top``)

One cover point is excluded in ``dv/checkers/cover_exclusions.txt``, because only a run outside CI
reaches it: ``reset_at_half_rate_differential``, which ``make test-top-mode-change-long`` hits. The
other property of that row is hit in CI by the supervisor's own testbench.

Results
-------

The model self-tests (``make test-top-model``) pass. The model alone, on the static
channel with about 2.5e5 bits per point, gives the SNR at BER 1e-3 below against 9.80 dB for
theoretical DP-QPSK. The points lie at 9.5 to 11.5 dB with PDL after the noise and at 10 to 12 dB with
PDL ahead of it. Each figure is given from the straight-line fit of log BER over the five points and,
in parentheses, by interpolation between the two points around 1e-3 where the points reach it. The
erased share is read from the points at the counted SNR of the fit.

.. list-table::
   :header-rows: 1

   * - Window, PDL, erasure rules
     - Counted BER
     - Kept bits
     - Erased share
     - Target
   * - N = 8, PDL after the noise, specified
     - 10.61 dB (10.44 dB)
     - 10.32 dB (10.37 dB)
     - 0.02%
     - ``make model-ber``
   * - N = 8, PDL after the noise, basic
     - 10.61 dB (10.44 dB)
     - 10.32 dB (10.37 dB)
     - 0.02%
     - ``make model-ber``
   * - N = 8, PDL after the noise, integrity
     - 10.45 dB (10.42 dB)
     - 10.32 dB (10.37 dB)
     - 0.01%
     - ``make model-ber``
   * - N = 8, PDL after the noise, present
     - 11.23 dB (11.25 dB)
     - 10.32 dB (10.36 dB)
     - 0.14%
     - ``make model-ber``
   * - N = 8, PDL ahead of the noise, specified
     - 11.34 dB (11.19 dB)
     - 10.87 dB (10.91 dB)
     - 0.05%
     - ``make model-ber``
   * - N = 8, PDL ahead of the noise, basic
     - 11.21 dB (11.19 dB)
     - 10.87 dB (10.91 dB)
     - 0.07%
     - ``make model-ber``
   * - N = 4, PDL after the noise, specified
     - 11.62 dB
     - 10.54 dB (10.57 dB)
     - 0.19%
     - ``make model-ber-n4``
   * - N = 4, PDL after the noise, basic
     - 11.60 dB
     - 10.54 dB (10.57 dB)
     - 0.18%
     - ``make model-ber-n4``
   * - N = 4, PDL after the noise, integrity
     - 10.99 dB (11.00 dB)
     - 10.55 dB (10.57 dB)
     - 0.09%
     - ``make model-ber-n4``
   * - N = 4, PDL after the noise, present
     - 12.28 dB
     - 10.48 dB (10.51 dB)
     - 0.55%
     - ``make model-ber-n4``
   * - N = 4, PDL ahead of the noise, specified
     - 11.86 dB (11.83 dB)
     - 11.11 dB (11.11 dB)
     - 0.11%
     - ``make model-ber-n4``
   * - N = 4, PDL ahead of the noise, basic
     - 11.88 dB (11.85 dB)
     - 11.11 dB (11.11 dB)
     - 0.11%
     - ``make model-ber-n4``

Under the specified rules the model's counted BER reaches 1e-3 0.64 dB (0.81 dB by the fit) above
theory at N = 8, and 1.82 dB above it at N = 4 by the fit, where the counted BER stays above 1e-3 up
to the last point at 11.5 dB (1.28e-3). The ``basic`` set leaves out the lean flags, the jump on a
pilot, the mixed-pilot rule, the moved test and the carried flags. With PDL after the noise the two
sets give the same figures at N = 8 and lie 0.02 dB apart at N = 4, because near 1e-3 the lean rule's
runs of 1 and 2 symbols are off and its longer runs rarely fire. Against the integrity rules the
specified set costs the N = 8 curve about 0.16 dB by the fit (0.02 dB by interpolation) and the N = 4
curve about 0.6 dB.

With PDL ahead of the noise the specified set costs 0.13 dB more than ``basic`` at N = 8 by the fit
(nothing by interpolation), and 0.02 dB less at N = 4. At N = 8 its erased share is 0.02% at 11.5 dB
and 0.05% at 12.0 dB, where ``basic`` erases 0.02% and nothing, and the counted BER at 12.0 dB is
5.7e-4 against 3.0e-4. Y is now moved by a period in the lean sum only when both residuals lie 25.3
degrees or more from zero on opposite sides, so pairs such as -18 and +30 degrees no longer fire the
2-symbol runs there, and the flags left at 12 dB were not traced.
The kept-bit gap to theory (0.5 to 0.75 dB with PDL after the noise) is the model's own.
Part of it is the equalizer still settling in the first scored frames. The RTL settles faster, so
its kept BER can lie below the model's. One point of ``make test-top-ber`` at 10 dB
(``SCV_SNR_POINTS=10.0``, on the design before excursion flags erased their interval) gave a kept BER
of 1.26e-3 for the RTL against 1.37e-3 for the model on the same codes.

Both targets also give the erased share of the payload on the clean link, at 9.8 and 10.2 dB on the
same channel with 7.1e5 bits a point:

.. list-table::
   :header-rows: 1

   * - Window
     - Rules
     - 9.8 dB
     - 10.2 dB
     - Target
   * - N = 8
     - specified
     - 0.206%
     - 0.092%
     - ``make model-ber``
   * - N = 8
     - basic
     - 0.206%
     - 0.092%
     - ``make model-ber``
   * - N = 8
     - integrity
     - 0.064%
     - 0.019%
     - ``make model-ber``
   * - N = 4
     - specified
     - 1.344%
     - 0.767%
     - ``make model-ber-n4``
   * - N = 4
     - basic
     - 1.328%
     - 0.777%
     - ``make model-ber-n4``
   * - N = 4
     - integrity
     - 0.462%
     - 0.264%
     - ``make model-ber-n4``

The targets fail only on a violation under the default rules. The integrity rules leave a slipped
span at N = 4 at 9.5 and 10.2 dB, which the output lists. At 9.5 dB (seed 300) an estimator slip
builds up over 14 symbols of one interval of X. Its flagged span covers offsets 3 to 16, the symbols
from offset 17 to the next pilot leave rotated, and that pilot reads no offset, so the slip is
confirmed one interval later. The specified rules erase that interval whole, and either of two
rules would do it alone: the slip raises excursion flags, and the pilot that reads no offset leans
toward the slip.

``make model-slips`` drives the first 200 events of ``slip_containment`` (10.5 dB, N = 4, seed 1)
through the model and scores them as the top test does. No one-way jump or estimator slip corrupts
more than one interval or leaves wrong symbols unerased, under any set of rules. The returning
excursions and the background differ:

.. list-table::
   :header-rows: 1

   * - Erasure rules
     - Returning, other angles (41)
     - Returning, quarter-turn multiples (59)
     - Intervals erased outside the events (X, Y)
   * - present
     - 13 with wrong symbols unerased
     - 44
     - 1.61%, 1.41%
   * - integrity
     - 15
     - 58
     - 0.04%, 0.15%
   * - specified
     - 15
     - 55
     - 0.19%, 0.11%

These figures were taken before the phase estimator's scaled excursion limit and the frame unit's
erasure on both outputs, and ``make model-slips`` was not rerun since.

``make model-excursions`` drives returning excursions 5 to 45 degrees from a quarter-turn multiple
through the model at 10.5 dB on the same channel (sizes f, 90 - f, 90 + f and 180 - f for a folded
angle f, both signs, 2 to 19 symbols inside one interval). An event counts as harmful when an
interval of its window holds 3 or more wrong decisions before erasure, and as unerased when 3 or more
wrong symbols leave unerased, as in the long slip run. The first figures are for the rules before
this release (fixed limit of 39.4 degrees, own polarization, partial reach, 64 events an angle), the
second for the specified rules (32 events an angle):

.. list-table::
   :header-rows: 1

   * - Folded angle
     - N = 4, earlier rules: harmful, unerased
     - N = 4, specified: harmful, unerased
     - N = 8, earlier rules: harmful, unerased
     - N = 8, specified: harmful, unerased
   * - 5 degrees
     - 49 of 64, 48
     - 25 of 32, 24
     - 48 of 64, 48
     - 24 of 32, 24
   * - 10 degrees
     - 47 of 64, 47
     - 23 of 32, 20
     - 46 of 64, 46
     - 23 of 32, 22
   * - 15 degrees
     - 48 of 64, 48
     - 24 of 32, 21
     - 48 of 64, 48
     - 24 of 32, 22
   * - 20 degrees
     - 48 of 64, 48
     - 24 of 32, 20
     - 48 of 64, 48
     - 24 of 32, 21
   * - 25 degrees
     - 47 of 64, 41
     - 24 of 32, 7
     - 45 of 64, 45
     - 22 of 32, 13
   * - 30 degrees
     - 51 of 64, 35
     - 25 of 32, 4
     - 45 of 64, 40
     - 22 of 32, 4
   * - 35 degrees
     - 47 of 64, 27
     - 24 of 32, 4
     - 43 of 64, 36
     - 22 of 32, 7
   * - 40 degrees
     - 49 of 64, 13
     - 24 of 32, 1
     - 53 of 64, 23
     - 26 of 32, 4
   * - 45 degrees
     - 52 of 64, 6
     - 26 of 32, 2
     - 56 of 64, 12
     - 29 of 32, 2

On the clean link of the same run the earlier rules erase 0.269% of the payload at N = 4 and 0.025%
at N = 8, the specified ones 0.603% and 0.075%. The specified rules leave far fewer harmful events
from 25 degrees up, but not none, and at 20 degrees and below nearly every harmful event still
leaves wrong symbols, as the phase estimator's section expects.

On the merged design, which applies the present rules, ``make test-top-slips-long`` (1,000 events,
seed 1) passes. No event corrupted more than one interval. The events that left wrong symbols
unerased, by kind and block boundary:

.. list-table::
   :header-rows: 1

   * - Kind
     - Off a block boundary
     - On a block boundary
   * - One-way jump, 3 to 180 degrees
     - 0 of 197
     - 0 of 53
   * - Estimator slip, 90 and 180 degrees
     - 0 of 200
     - 0 of 50
   * - Returning excursion, 90 and 180 degrees
     - 170 of 230
     - 36 of 59
   * - Returning excursion, other angles
     - 41 of 170
     - 5 of 41

Every returning excursion at another angle that left wrong symbols was one of 70, 110, 135 or 160
degrees (17 of 23 at 70, 17 of 21 at 110, 2 of 26 at 135, 10 of 21 at 160). Outside the events,
1.8% of the intervals were erased on each output, and the clean link of ``erasure_overhead`` erased
1.72% (X) and 1.66% (Y) of the payload. Five intervals inside returning excursions left rotated by
a quarter or half turn, which the test reports and does not fail.

The penalty runs on the RTL give the figures of the README. On this design, whose frame unit and
phase estimator apply the ``specified`` set with the lean rule over both polarizations at its 14 dB
limits, ``make test-top-penalty`` (seed 1) passed both tests. With PDL after the noise the RTL needs
10.42 dB for counted BER 1e-3 against the model's 10.47 dB and theory's 9.80 dB (0.62 dB above theory),
with 0.040% of the payload erased there against the model's 0.052%. The five points from 9.5 to
11.5 dB erase 0.370%, 0.245%, 0.003%, 0.009% and 0.003% on the RTL against the model's 0.396%, 0.070%,
0.049%, 0.009% and 0.003%. With PDL ahead of the noise it needs 10.96 dB against the model's 11.25 dB,
and its four points erase 0.087%, 0.026%, 0.040% and 0.012% of the payload against the model's 0.275%,
0.125%, 0.042% and 0.003%. No point left a rotated span or a violation. The N = 4 penalty was not run
on this design.

``make test-top-penalty`` also ran on commit 78210be, whose frame unit and phase estimator apply the
``basic`` set, so the model was scored under that set (``SCV_ERASURE_RULES=basic``). With PDL after the noise the RTL needs 10.44 dB for counted
BER 1e-3 against the model's 10.48 dB and theory's 9.80 dB, which meets both targets, and
``ber_points`` finds every point within 0.22 dB of the model. With PDL ahead of the noise it needs
10.96 dB against the model's 11.26 dB (1.16 dB above theory, no target), so the 0.3 dB target holds
in both orders. Both tests passed. The points with PDL ahead of the noise, each of about 2.3e5 kept
bits on the RTL and 3e5 on the model:

.. list-table::
   :header-rows: 1

   * - SNR
     - Counted BER, RTL
     - Counted BER, model
     - Erased, RTL
     - Erased, model
   * - 10.5 dB
     - 1.94e-3
     - 2.80e-3
     - 0.114%
     - 0.275%
   * - 11.0 dB
     - 8.11e-4
     - 1.59e-3
     - 0.026%
     - 0.146%
   * - 11.5 dB
     - 5.46e-4
     - 7.41e-4
     - 0.026%
     - 0.042%
   * - 12.0 dB
     - 2.47e-4
     - 3.20e-4
     - 0.003%
     - 0.003%

The three points from 10 to 11 dB used before put the crossing of the fit beyond the last point. Run
again on the same seeds (``SCV_SNR_POINTS=10.0,10.5,11.0 SCV_PDL_AHEAD=1 make test-top-ber``), the
11 dB point erases 0.249% of the payload on the RTL against 0.063% on the model, while the 10 and
10.5 dB points erase 0.378% and 0.083% on the RTL against 0.674% and 0.171% on the model. We compared
the RTL's erasure masks (``SCV_KEEP_CODES``) with the model's rule trace on the same codes at all
seven points with PDL ahead of the noise. Over the 15 frames that both delivered at each point, the
RTL erased 1,031 payload symbols and the model 1,822, and no interval that the RTL alone erased
points to a rule that the model lacks. At the 11 dB point the RTL alone erased four events, all on
the noisier output X: a pilot read at -66.2 degrees by the model (weak) that the RTL took as strong,
so both outputs lost two intervals, an excursion flag where the model's movement sat at its limit,
two intervals with no flag in the model, and a 13-symbol step span. These are the estimator's own
flags and pilot readings near a limit, where the fixed-point and the floating-point estimates part,
and a handful of such events per point decides the counted BER at these SNRs.

At N = 4 (``make test-top-penalty-n4``, an earlier run) the RTL needed 11.20 dB against the model's
11.38 dB. The RTL with the integrity rules was not run.

``make test-top`` on the reduced build gives 7 model self-tests passed, 8 of 8 tests passed in
``test_top`` and 9 of 12 in ``test_top_acquisition``. The cold start of ``link_static`` reaches the
first ``frame_start`` 8,384 cycles after the ``rst_n`` release on the reduced build with the FFT
search in the sequence (7,360 without it), within the 262,144 cycles of that build.

``make test-top-full`` runs ``link_static`` on the full-size build and passes. The first
``frame_start`` comes 2,405 cycles after the ``rst_n`` release, against the cold-start budget of
32,768 cycles. About 80 of these cycles pass before the first ADC block, while the test checks the
idle output and writes the configuration. The six frames that follow are free of errors and
erasures. The simulation itself takes about 30 s, and building the full-size design took nearly all
of the 14 minutes that the target needed on a shared machine.

``make test-top`` was timed from an empty build folder on two cores, with coverage on as the runner
sets it by default:

.. list-table::
   :header-rows: 1

   * - Step
     - Time
   * - Model self-tests
     - 44 s
   * - Verilating the reduced design
     - 22 s
   * - Compiling it
     - 6 min 40 s
   * - The 8 tests of ``test_top`` (``slip_in_lock`` 23 s of them)
     - 2 min 10 s
   * - Total
     - 10 min

The compile alone takes longer than the 5 minutes aimed at for this set, so a run from an empty build
folder misses that aim by a factor of two. Without the compile the set takes about 3.5 minutes.

``make test-top-pilots`` gives 8 passed. In the six tests at 22 dB that keep the lock, both
polarizations erase exactly the intervals that the model predicts, and in the other two at least
those. No test leaves an interval rotated.

.. list-table::
   :header-rows: 1

   * - Test
     - Erased payload symbols per polarization (7 frames)
     - ``SLIP``, slip count
     - ``LOCK_LOST``
   * - ``slip_pi_wrapped_errors``
     - 31 (interval 39)
     - raised, +1
     - no
   * - ``slip_quarter_edge_pilots``
     - 31 (interval 39)
     - raised, +1
     - no
   * - ``slip_noise_on_second_pilot``
     - 93 (intervals 39 to 41)
     - raised, +1
     - no
   * - ``slip_window_slides``
     - 93 (intervals 37 to 39)
     - raised, +1
     - no
   * - ``slip_at_frame_end``
     - 31 (interval 123)
     - raised, +1
     - no
   * - ``suspect_exit_one_of_sixteen``
     - 527 (intervals 29 to 45)
     - no
     - no
   * - ``isolated_pilot_errors`` (10.5 dB)
     - 3,754 and 3,816, BER 7.6e-4 and 7.0e-4 on the rest
     - no
     - no
   * - ``pilot_burst_loses_lock``
     - 2,697, no bit error
     - no
     - raised

Line and branch coverage of the top-level CI module alone (``make coverage-top``) per unit of
``rtl/``, counted by ``dv/sim/coverage_report.py`` (a branch arm counts once over all instances). This
table was measured before the acquisition, fade and slip work and was not repeated; the merged
figure of the whole CI set after that work is given below it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 8 of 18 (44.4%)
     - 4 of 4 (100%)
   * - cpe
     - 308 of 309 (99.7%)
     - 50 of 50 (100%)
   * - demapper
     - 216 of 221 (97.7%)
     - 37 of 40 (92.5%)
   * - frame_pilot
     - 588 of 624 (94.2%)
     - 108 of 124 (87.1%)
   * - freq_est
     - 430 of 448 (96.0%)
     - 82 of 88 (93.2%)
   * - ingest
     - 150 of 163 (92.0%)
     - 30 of 30 (100%)
   * - monitor
     - 255 of 340 (75.0%)
     - 64 of 66 (97.0%)
   * - pol_demux
     - 476 of 525 (90.7%)
     - 133 of 142 (93.7%)
   * - rate_adapter
     - 150 of 202 (74.3%)
     - 42 of 42 (100%)
   * - regs
     - 162 of 175 (92.6%)
     - 42 of 44 (95.5%)
   * - supervisor
     - 170 of 235 (72.3%)
     - 39 of 66 (59.1%)
   * - timing_recovery
     - 320 of 329 (97.3%)
     - 56 of 60 (93.3%)
   * - all
     - 3,233 of 3,589 (90.1%)
     - 687 of 756 (90.9%)

The CI set alone leaves the monitor, the rate adapter and the supervisor below 90% of lines, and the
supervisor and the frame unit below 90% of branches. The CI set runs at full rate in QPSK with no fade,
so the /2 and /4 paths, BPSK, the monitor windows and the fade and warm-reacquisition states are not
reached from it. The project's ``coverage`` target adds every unit run that writes a coverage file.
``make coverage`` after every target of ``make test`` (each unit's target, ``test-common``,
``test-top-reduced`` and ``test-top-window``) on an earlier design merged 24 coverage files to 4,839
of 4,984 lines (97.1%) and 1,092 of 1,124 branches (97.2%), with the 10 lines of
``dv/sim/line_exclusions.txt`` left out. Every unit has at least 93.4% of its lines and 92.9% of its
branches. ``rtl/common`` has 42 of 42 lines and 20 of 20 branches, up from 34 of 46 lines (73.9%)
before ``test-common`` and the exclusions. In that run 62 of the 65 cover points were hit and one was
excluded. The two misses were the first form of the clipped-burst points at the top, which looked for a
block at full scale next to one whose codes all lay within 2 LSB. The faded blocks never qualified,
because the fade acts ahead of the receiver noise, which stays at a few LSB. They were replaced by
the supervisor's two properties in the table. A rerun of ``clipped_burst_before_dip`` and
``clipped_burst_on_return`` hit ``clipped_burst_before_dip``. Its twin was missed, first against the
threshold and then within 32 cycles after the fade state. A trace of ``clipped_burst_on_return``
alone showed why. The supervisor declared the fade and then declared the signal back 10 blocks later,
while the channel was still 30 dB down. In the fade the block powers scattered between 124 and 141
steps, well above the default floor of 64, so 4 blocks in a row came ``los_rise`` above the running
minimum. The burst reached the supervisor 39 cycles after the fade state had ended, with the warm
attempt in ``LINK_TIMING``. The property now takes the return as the first block back at the
threshold that the fade was declared against (207 steps in that run). Run alone on the
reduced build (the test runner's ``--testcase``), ``clipped_burst_on_return`` passed and hit it once,
and ``make test-supervisor`` passed and hit it 13 times. ``make coverage`` has not been run again
since.

``make test-common`` took 72 s from an empty build folder and ``test_top_window`` 4 s on the built
reduced design. What the cover properties add to the compile time of the builds was not measured.
The proof behind the M24 waiver, which ``make mutants`` now runs, needs about 11 minutes of one core
beside the mutant jobs.

``make test-top-monitor-full`` has not yet passed. Its first run, with the readouts taken right
after lock and the fades 96 blocks apart, failed on its own test design. ``SNR`` of Y read 8.19 dB
(X 9.56 dB) while its window still held the acquisition, and only 16 fades were logged where the
rule gave 13, because the link had not locked again between fades. The rest held. The clip log
overflowed with its 64 entries matching the saturated codes in length and spacing, the Jones
snapshot left 0.108 crosstalk, and after the clear both histograms summed to ``HIST_SAMPLES`` (318)
with even quadrants and a spread that gives 9.68 dB. The test now waits two SNR windows and spaces
the fades by 1,024 blocks. In its second run ``SNR`` read 9.75 and 9.94 dB and the snapshot left
0.071 crosstalk. Both logs then read 64 entries with ``OVERFLOW`` set, but the loss-of-signal rule,
as the test runs it on the block powers, declared only 9 of the 66 fades, so the fade check fails
until the test's use of the rule or the design is found at fault. The run was stopped there.

``make test-top-histogram`` passed on the reduced build with seed 1 at three points of
``HISTOGRAM_SNR_DB``. Each run took about 30 s of processor time with the build in place. The run at
14 dB was repeated on the present design and gave 2,222 samples, a mean of 345.7 LSB, a deviation
of 51.1 LSB and 13.60 dB, with 66.6% within 12 bins. The
expected figures are those of the monitor section, and the spread reads 0.2 to 0.7 dB below Es/N0.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Samples
     - Mean of ``r`` (expected)
     - Standard deviation (channel alone)
     - SNR of the spread
     - Within ±12 bins of the mean's bin
   * - 10 dB
     - 2,203
     - 325.8 LSB (326.6)
     - 74.6 LSB (73.0)
     - 9.79 dB
     - 50.3%
   * - 14 dB
     - 2,225
     - 345.7 LSB (345.5)
     - 51.0 LSB (48.7)
     - 13.61 dB
     - 66.6%
   * - 18 dB
     - 2,220
     - 355.0 LSB (353.6)
     - 34.4 LSB (31.5)
     - 17.27 dB
     - 84.5%

The BER points and the penalty were not rerun with these results.

Slip containment, differential frames and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives every top-level CI module as it ran in ``.ci/run`` on a clean clone of this design
(reduced build, seed 1, one module after the other on an 8-core machine), with the wall time that
cocotb reports for its tests. The model self-tests and the two modules at the end of the table ran
apart from CI, with the time of their runs.

.. list-table::
   :header-rows: 1

   * - Module
     - Make target
     - Result
     - Simulated time
     - Time
   * - model self-tests
     - ``test-top-model``
     - 15 passed
     - none
     - 54 s
   * - ``test_top``
     - ``test-top`` (CI module alone)
     - 8 of 8 passed
     - 64,534 ns
     - 38 s
   * - ``test_top_acquisition``
     - ``test-top-acquisition``
     - 13 of 13 passed
     - 287,599 ns
     - 148 s
   * - ``test_top_slips``
     - ``test-top-slips``
     - 6 passed, 2 known failures
     - 112,357 ns
     - 80 s
   * - ``test_top_llr``
     - ``test-top-llr``
     - 1 known failure
     - 31,264 ns
     - 18 s
   * - ``test_top_regs``
     - ``test-top-regs``
     - 7 of 7 passed
     - 207,294 ns
     - 103 s
   * - ``test_top_diff``
     - ``test-top-diff``
     - passed
     - 63,635 ns
     - 40 s
   * - ``test_top_mode_change``
     - ``test-top-mode-change``
     - 4 of 4 passed
     - 153,930 ns
     - 73 s
   * - ``test_top_modes``
     - ``test-top-modes``
     - 7 of 7 passed
     - 326,389 ns
     - 175 s
   * - ``test_top_doppler``
     - ``test-top-doppler``
     - passed
     - 57,921 ns
     - 24 s
   * - ``test_top_window``
     - ``test-top-window``
     - 3 of 3 passed
     - 10,113 ns
     - 4 s
   * - ``test_top_containment``
     - ``test-top-containment``
     - 13 passed, 1 known failure
     - 62,216 ns
     - 57 s
   * - ``test_top_loop_settings`` (not in CI)
     - ``test-top-loop-settings``
     - 11 of 11 passed (the two older tests in a run of their own, see Loop settings)
     - 3,062,489 ns
     - 2,180 s
   * - ``test_top_histogram`` (not in CI)
     - ``test-top-histogram``
     - passed
     - 32,348 ns
     - 31 s

The CI modules took 761 s of wall time together by these figures. Every known failure is an erasure beyond the test's allowance.

In ``test_top``, ``link_static`` read 2,217 correlation samples with a mean of 346.9 LSB (345.5
expected) and a spread that gives 13.48 dB at 14 dB.

In ``test_top_containment`` every one-way jump and quarter turn corrupts one interval on each
output and leaves no wrong symbol. That holds for the late jumps folded 20 degrees, the early jumps
folded 45 degrees, the quarter turns at a pilot's centre and beside it, on and off block boundaries,
the pairs of quarter turns in consecutive intervals (k and k + 1 only) and the jumps in differential
frames, where no difference is left wrong either. No returning excursion leaves a wrong symbol, on
the clean link or at 14 dB, and the polarization step at 20 dB passed.

``three_symbol_excursions_at_14_db`` fails on erasure alone. Of its 54 excursions, 13 that start at
offsets 4 to 12 erase the interval before their own whole as well, on one output or both (for
example -50 degrees for 3 symbols at offset 4 of interval 9 erases intervals 8 and 9 on X). It is
listed in ``dv/known_failures.txt``.

Note that these outcomes depend on the state of the shared link. With the read-back case placed
before the 14 dB cases, the excursion at 14 dB passed and the later cases ran on other noise, so the
read-back case runs after them and sets the noise back to clean first.

With one-way jumps 9 pilots apart on the clean link, the link leaves lock after the eighth jump of
more than 45 degrees. Each such jump is a quarter-turn slip of the estimator, which the pilots confirm,
and ``PILOT_ERRORS`` grows by 2 to 4 on each output per slip, about a third of the judged pilots.
``IRQ_STATUS`` then shows ``LOCK_LOST`` with ``RESEED`` and without ``COLD_START``, which is the
supervisor's answer to the equalizer's false-lock flag, whose pilot branch fires when more than a
quarter of the pilots in a window are errors. The tests keep one-way jumps 16 pilots apart or more.

``test_top_diff`` erased the interval of every jump whole (31 symbols) on both outputs, and nothing
else within the jump's reach, with no wrong difference left. The design's BER was 1.43e-3 against the
model's 1.62e-3 at 10.5 dB and 1.58e-4 against 1.93e-4 at 12 dB. The model now erases the guarded
flag span in differential frames and leaves no jump's difference wrong, so its BER fell from the
1.65e-3 and 2.43e-4 that it gave before, and the design's did not change.

In ``test_top_slips``, ``slip_containment`` has 4 of its 20 one-way jumps and estimator slips
corrupting two intervals of one output: a +70 degree jump at offset 6, ramps of +180 and -180 degrees
and a +90 degree ramp on a block boundary. Three of them erase the event's interval and a neighbour,
and the +90 ramp erases an interval four later on Y. No one-way jump or estimator slip left a wrong
symbol. ``slips_one_interval`` passes, the -90 degree jump on a block boundary included, and so do
``slip_confirmed_a_pilot_apart`` and ``slip_next_pilot_reads_back`` (the read-back coincidence that the
pilot rules accept did not arise in this run at seed 1). ``clipped_bursts_no_slip`` erases the two
whole intervals around a 3-symbol burst at N = 4 (offsets -32 to -5 and 9 to 27), with no slip.
``erasure_overhead`` erased 0.277% (X) and 0.531% (Y) of the payload at 10.5 dB and N = 4 over 12
frames.

In ``test_top_llr`` pol 0 erased offsets -9 to -4 and 21 from the start of the 13-symbol burst,
outside the taps' reach. In ``test_top_window`` the fade log gave the lengths 30, 276 and 308 cycles
after the held reads, equal to the time ``fade_detect`` was high. ``test_top_regs.loop_field_limits`` writes
each ``CFG_LOOP`` field one past both ends of its range and reads it back unchanged, and the other tests
of the module write only legal loop fields.

The same build with simulator seed 5 (``make test-top-containment SEED=5
CONTAINMENT_TESTS=polarization_step_mid_interval``) still stops at 1,042 ps, the first rising clock
edge that the testbench drives, on ``write_in_range`` of the RAM checker of the frame unit's delay line.
That seed is therefore left out of ``make test-top-step-sweep``.

Acquisition and fades
~~~~~~~~~~~~~~~~~~~~~

On the reduced build, with warm reacquisition, the FFT search, the equalizer's detectors and the frame
unit's post-fade erasures in the design, the CI module ``test_top_acquisition`` passes all 13 tests
(``make test-top-acquisition``, seed 1). The table gives that run. Before warm reacquisition landed, the top-level CI set (``test_top`` and
``test_top_acquisition``) covered 90.9% of the lines and 92.8% of the branches of ``rtl/``, against
89.6% and 90.0% for ``test_top`` alone, mostly in the supervisor (82.1% of lines, from 72.3%).

.. list-table::
   :header-rows: 1

   * - Test (reduced build)
     - Cycles
     - Bound
     - Outcome
   * - ``cold_start_*``
     - 5,257 to 5,769
     - 262,144
     - pass
   * - ``fade_doppler_polarization``
     - 2,108
     - 32,768
     - pass, warm reacquisition
   * - ``clipped_burst_on_return``
     - 1,588
     - 32,768
     - pass, warm reacquisition
   * - ``short_fade_new_polarization``
     - 2,672
     - 32,768
     - pass, no ``fade_detect`` as predicted, ``LOCK_LOST`` and a warm attempt
   * - ``symmetric_false_lock``
     - 5,245
     - 262,144
     - pass, through ``LOCK_LOST`` and a warm attempt, no ``RESEED``
   * - ``symmetric_false_lock_mid_frame``
     - 9,090
     - 262,144
     - pass, through ``LOCK_LOST`` and a warm attempt, no ``RESEED``
   * - ``clipped_burst_before_dip``
     - 110
     - 262,144
     - pass, 9 clipped symbols, all erased, no ``fade_detect``
   * - ``doppler_ramp_in_lock``, ``singular_start``
     - 5,257 and 5,257 (cold start)
     - 262,144
     - pass

The false-lock detector raised no ``RESEED`` in either false-lock test. Both recovered through the
pilots' loss of lock and a warm attempt. Earlier designs gave 9 of 12 on this module. Before the
frame unit's post-fade erasures and the equalizer's detectors landed, the short fade, the mid-frame
false lock and the false lock at the training word each left 19 to 76 wrong bits unerased. Before
warm reacquisition and the FFT search landed, cold starts took 3,201 to 4,224 cycles and each return
after a fade was a cold start (3,115 and 4,147 cycles).

``make test-top-gradual`` passed on the reduced build on an earlier design and was not repeated on the
design that ships. No interval leaves
rotated, swapped or slipped as Es/N0 sinks. The unerased bits of the run have a BER of about 6e-3,
from noise at the lowest SNRs. ``fade_detect`` rises once, within the range of the loss-of-signal model,
whose reference follows a fade this slow for as long as the lock holds and declares it only once the
lock is lost. Valid frames resume 2,740 cycles after the return, within the 32,768 of the reduced
build. Before the frame unit's post-fade erasures landed, single intervals left rotated by a quarter
turn without an erasure near 6 to 7 dB. ``make test-top-gradual-full`` passed on the same earlier design.
Over 271 frames per polarization no interval leaves rotated, swapped or slipped, the unerased bits have
a BER of about 7e-3, ``fade_detect`` rises once (the model allows 0 to 1), and valid frames resume
2,713 cycles after the return, within the 4,096 of the full build. On the design before the equalizer's
detectors and the frame unit's post-fade erasures it failed with 18 rotated intervals per polarization
left unerased, no ``fade_detect``, and valid frames 728 cycles after the return.

``make test-top-acquisition-full`` ran the twelve tests of ``test_top_acquisition`` on the full-size
build on an earlier design, not repeated on the design that ships, and gave 11 of 12 passed. Every cold start and every return stayed
within its target. The table gives the last run. The run recorded before it gave the same
figures except 529 cycles for ``clipped_burst_on_return`` and 1,338 for the mid-frame false lock. Cycles are counted from the ``rst_n`` release to the first ``frame_start`` for a
cold start, and from the return of the signal to the first valid frame on both polarizations
otherwise.

.. list-table::
   :header-rows: 1

   * - Test
     - Full build (cycles)
     - Target
     - Outcome on the full build
   * - ``cold_start_lower_edge`` (-2.5 GHz)
     - 2,533
     - 32,768
     - pass
   * - ``cold_start_upper_edge`` (+2.5 GHz)
     - 2,597
     - 32,768
     - pass
   * - ``cold_start_fft_bin_edge`` (1.005 GHz)
     - 2,725
     - 32,768
     - pass
   * - ``cold_start_zero_offset``
     - 2,661
     - 32,768
     - pass
   * - ``fade_doppler_polarization``
     - 665
     - 4,096
     - pass, one ``fade_detect`` as predicted, warm reacquisition
   * - ``clipped_burst_on_return``
     - 401
     - 4,096
     - pass, one ``fade_detect`` as predicted, warm reacquisition
   * - ``short_fade_new_polarization``
     - 12 (frames never stopped)
     - 4,096
     - pass
   * - ``symmetric_false_lock``
     - 24
     - 32,768
     - pass, ``RESEED`` raised
   * - ``symmetric_false_lock_mid_frame``
     - 1,722
     - 32,768
     - pass
   * - ``clipped_burst_before_dip``
     - 10
     - 32,768
     - fail: the 126 clipped symbols are all erased, but one wrong symbol of X in the last interval
       before the burst leaves unerased, and the lock is lost
   * - ``doppler_ramp_in_lock``
     - 2,725 (cold start)
     - 32,768
     - pass, lock held
   * - ``singular_start``
     - 2,533
     - 32,768
     - pass

On the design before the equalizer's detectors and the frame unit's post-fade erasures, the full
build gave the same cold starts and returns of 465 and 729 cycles, and the mid-frame false lock left
19 wrong bits of Y unerased. Before warm reacquisition and the FFT search, cold starts took 742 to
1,253 cycles, returns 1,104 and 1,240 (each a cold start), and the false lock at the training word
left rotated and swapped intervals unerased.

Polarization tracking
~~~~~~~~~~~~~~~~~~~~~

``make test-top-tracking`` on the reduced build gives a penalty of 0.12 dB under SOP rotation at
0.5 Mrad/s with 3 dB PDL, against the 0.5 dB allowed (0.11 and 0.13 dB on two earlier designs). The
static channel needs 10.16 dB and the rotating one 10.28 dB for BER 1e-3. Each
point holds about 2.3e5 bits, over which the polarization turns by 2.0 to 2.2 rad on the Poincaré
sphere. No point had a violation or a rotated, swapped or slipped symbol. The full-size run
(``make test-top-tracking-full``) was not made.

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - BER, static
     - BER, rotating
   * - 9.5
     - 2.2e-3
     - 2.6e-3
   * - 10.0
     - 1.2e-3
     - 1.5e-3
   * - 10.5
     - 6.5e-4
     - 7.4e-4
   * - 11.0
     - 4.2e-4
     - 4.3e-4
   * - 11.5
     - 1.6e-4
     - 1.8e-4

Mode changes and resets
~~~~~~~~~~~~~~~~~~~~~~~

``make test-top-mode-change`` was run on the final design on the reduced build at 20 dB on the static
channel (seed 1), and all four tests passed. Every commit in lock was applied at the boundary 66 or 67
cycles after the ADC block that carried symbol 0 of the next frame, and ``ACTIVE_MODE`` and
``COMMIT_PENDING`` showed the new set in reads from two cycles after the boundary on. The mode changes
took ``COMMIT_DONE`` and ``COLD_START`` 178 cycles after the boundary, at the end of the 177-cycle drain
of the reduced build, in which the old mode is kept. The two reset tests of ``make
test-top-mode-change-long`` were not run on the final design, and their figures below come from an
earlier one.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``diff_decode_change_mid_frame``
     - pass: 12 frames per polarization, the frame before each change in the old mode and the next in
       the new one, no bit error (10 symbols of one frame erased on Y)
   * - ``back_to_back_commits``
     - pass: second commits 2 and 1 cycles before the boundary replaced the pending one, those in the
       boundary cycle and 1 and 2 cycles after it waited a frame, each with one ``COMMIT_DONE``. After
       the fade, valid differential frames came 1,468 cycles after the return (bound 32,768). The faded
       frame lost 3,120 symbols of each output to erasure, and every other frame at most 45
   * - ``rate_change_mid_frame``
     - pass: valid 15.36 GBd frames 6,259 cycles after the boundary (bound 262,144), and the frame that
       started during the drain was erased
   * - ``modulation_change_mid_frame``
     - pass: BPSK frames valid 5,177 cycles after the boundary, and the QPSK frame before the change
       completed in QPSK with no wrong bit
   * - ``resets_half_rate_differential``
     - pass (earlier design): lock 6,326 cycles after the first ``rst_n`` release, relock 8,698 cycles
       after a ``rst_n`` in mid-frame, ``preset_n`` cut no frame
   * - ``resets_quarter_rate_bpsk``
     - pass (earlier design): lock 8,463 and relock 9,215 cycles after the releases (bound 262,144)

The CI share, the four tests of ``make test-top-mode-change``, simulates 153,930 ns and took 139 s of
processor time with the build in place. The two reset tests of ``make
test-top-mode-change-long`` took 6 min of simulation (3 min of processor time) on the earlier design,
most of it in the two cold starts at 7.68 GBd.

Rate and modulation modes
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/top/test_top_modes.py`` runs each of the six modes (30.72, 15.36 and 7.68 GBd, DP-QPSK and
DP-BPSK) from a cold start on the reduced build, in CI. A test commits ``RATE``, ``MODULATION`` and
N = 8, then pulses ``rst_n``, whose release loads the committed set, and starts the ADC in the same
cycle. So the cold start is timed from the ADC power step to the first ``frame_start``. The channel
has a random Jones matrix and phase, a 1.5 GHz offset, 3 dB PDL and linewidth times T of 5e-5 at the
symbol rate of the mode, at 10 dB (QPSK) or 7 dB (BPSK), where the model's BER lies near 1e-3.

Each mode test then scores at least 5e4 bits in lock and runs the model on the same codes, with its
CMA and DD starts scaled to the same cycles as the design's. The model's first frame is left out,
because its DD loop is still settling there. The design fails when its BER lies more than 0.3 dB
above the model's, where both BERs are turned into SNR by the theoretical curve of the modulation.
With 60 to 90 errors on each side, and the same noise behind both, a 0.3 dB shift (a factor of about
1.4 in BER) stands out. Every scored frame must carry ``frame_start``, follow the one before it, and
hold no violation and no rotated, swapped or slipped span. Last, a 30 dB fade of 64 blocks with a
20 MHz Doppler step, a new polarization and a new phase inside it must raise ``fade_detect`` once
and bring valid frames back within 32,768 cycles (the 4,096 of the requirement, scaled by 8 as the
supervisor scales its timeouts). A seventh test starts DP-BPSK at full rate from the polarization
state whose CMA outputs are (s1 + j s2)/√2 (design review C4-1 and R4-8), at 12 dB, and requires
two frames without a single wrong unerased bit.

A cold start is given 32,768 cycles before the CI run of that mode ends. That is 5.7 times the
reduced build's measured full-rate cold start, and it keeps a mode that does not lock from holding
CI for the 262,144 cycles that the scaled bound allows. Every cold start is also held to that bound.

Two targets run outside CI. ``make test-top-modes-ber`` runs ``test_top_modes_long.ber_points``:
five SNR points a mode (9 to 11 dB for QPSK, 6 to 8 dB for BPSK), each from a cold start with at
least 2e5 bits, and fits the SNR at BER 1e-3 for the design and the model. The design may lie at most
0.3 dB above the model and 0.8 dB above the theoretical curve of its modulation. ``make
test-top-modes-full`` runs on the full build: cold starts at -2.5 GHz, 0 and +2.5 GHz at 14 dB (QPSK)
and 11 dB (BPSK) in every mode against 32,768 cycles, the fade after the +2.5 GHz start against 4,096
cycles, and at 7.68 GBd a fade whose return leaves the held taps facing the singular start, so that
the warm attempt must use its one re-seed, against 4,096 cycles from the ADC power step.

The CI module passes all seven tests on the reduced build (``make test-top-modes``, seed 1). Cold
starts took 5,244, 7,348 and 8,479 cycles for QPSK at 30.72, 15.36 and 7.68 GBd and 6,268, 10,420
and 20,767 for BPSK. Against the model the design lay -0.36, -0.06 and -0.13 dB (QPSK) and -0.01,
0.10 and -0.14 dB (BPSK) away. The -0.36 dB at full rate comes from the model, whose frames in so short a run all
follow its DD start closely. Every fade came back warm, 1,596 to 5,173 cycles after the signal, within
the scaled 32,768. Before the equalizer's DP-BPSK term was
merged, 7.68 GBd DP-BPSK did not lock at 7 dB in this module. The module simulated 326,389 ns in 309 s
of processor time.

``make test-top-modes-full`` was run on the full build of the merged design. The cold starts were
timed from the ADC power step to the first ``frame_start``, and the fades from the ADC block at which
the signal is back to the first valid frame on both outputs.

.. list-table::
   :header-rows: 1

   * - Mode
     - Cold start at -2.5, 0 and +2.5 GHz (cycles)
     - Fade return (cycles)
   * - 30.72 GBd QPSK
     - 2,520, 2,584, 2,648
     - 408
   * - 15.36 GBd QPSK
     - 2,669, 2,669, 2,797
     - 493
   * - 7.68 GBd QPSK
     - 6,034, 3,222, 6,546
     - 658
   * - 30.72 GBd BPSK
     - 2,840, 2,648, 2,904
     - 409
   * - 15.36 GBd BPSK
     - 3,309, 2,925, 2,797
     - 493
   * - 7.68 GBd BPSK
     - 4,754, 3,990, 5,266
     - 658

The targets are 32,768 and 4,096 cycles, and every fade return was warm, so
``acquisition_all_modes`` passes. ``warm_reseed_quarter_rate`` fails and is listed in
``dv/known_failures.txt``. Its fade, which left the held taps facing the singular start on the
earlier design (a re-seed, 1,938 cycles), returned warm without a re-seed in 1,170 cycles on the
merged design, so the worst case it is meant to time was not reached.

``make test-top-modes-ber`` was run on the merged design. It gave these SNRs at BER 1e-3 from
straight-line fits through five points of 2.0e5 to 3.0e5 bits each (9 to 11 dB for QPSK, 6 to 8 dB
for BPSK), and passes:

.. list-table::
   :header-rows: 1

   * - Mode
     - Design (dB)
     - Model (dB)
     - Theory (dB)
     - Against the model
     - Against theory
   * - 30.72 GBd QPSK
     - 10.19
     - 10.22
     - 9.80
     - -0.03
     - 0.39
   * - 15.36 GBd QPSK
     - 10.20
     - 10.30
     - 9.80
     - -0.10
     - 0.40
   * - 7.68 GBd QPSK
     - 10.22
     - 10.31
     - 9.80
     - -0.09
     - 0.42
   * - 30.72 GBd BPSK
     - 6.95
     - 6.92
     - 6.79
     - 0.03
     - 0.16
   * - 15.36 GBd BPSK
     - 6.95
     - 6.94
     - 6.79
     - 0.01
     - 0.16
   * - 7.68 GBd BPSK
     - 6.99
     - 6.97
     - 6.79
     - 0.02
     - 0.20

On the earlier design, before the equalizer's DP-BPSK term and the timing changes, 7.68 GBd BPSK
lay 1.2 dB above the model, lost lock and once left a slipped interval unerased, and no BPSK mode
locked at 6 dB. None of that was seen in this run.

Loop settings
~~~~~~~~~~~~~

The timing, CMA and DD loops add k = round(log2(target²/64²)) to their shifts, so each runs at 0.71
to 1.41 times its gain at target 64 whatever the gain target, and the register block takes only the
loop fields that keep every loop inside what it tolerates (``CFG_LOOP`` in ``doc/interface.rst``).
``dv/top/test_top_loop_settings.py`` checks both at the ports. The fastest rounding is at targets 76
and 53, the slowest at 54 and 77.

Every start of the newer tests pulses ``rst_n``, writes ``CFG_LOOP`` and reads it back, then writes
``CFG_MODE`` and commits before the first sample, and drives a clean link (no noise, random Jones
matrix, offset within ±2 GHz, clock within ±50 ppm, N = 4). It passes when the first valid frame on
both outputs (at most half erased, BER at most 1e-2, no misplaced span) starts within 32,768 cycles of
the commit (262,144 on the reduced build), and the eight frames from it are valid, consecutive and
hold no wrong kept symbol. A word with a field outside its range must read back with that field
unchanged and the other fields taken, and is not run. Each start gets a channel seed of its own, and
``SCV_LOOP_SEEDS`` sets the starts per word and mode. The two older tests commit 0x41688559 (gain
target 89, timing gain 5, DD step 8, BPSK gate 65), expect ``ACTIVE_LOOP`` to read 0x40688659 because the
register block keeps the timing gain and the BPSK gate at their defaults, and score three frames of two
cold starts.

.. list-table::
   :header-rows: 1

   * - Test
     - ``CFG_LOOP``
     - Modes
   * - ``quarter_rate_bpsk``, ``half_rate_qpsk``
     - 0x41688559
     - 7.68 GBd DP-BPSK, 15.36 GBd DP-QPSK
   * - ``cma_fast_bpsk_full_rate``, ``_half_rate``, ``_quarter_rate``
     - 0x4069765A (target 90, ``CMA_STEP`` 7)
     - DP-BPSK at each rate
   * - ``cma_fast_target_79``
     - 0x4069764F, 0x5479764F (target 79, ``CMA_STEP`` 7)
     - 15.36 GBd DP-BPSK
   * - ``timing_fast_full_rate``
     - 0x4069875A (target 90, ``TIMING_GAIN`` 7)
     - 30.72 GBd DP-BPSK and DP-QPSK
   * - ``corners_all_fast``
     - every field at its fast end (0x204886TT) at targets 76, 53, 45 and 90
     - all six
   * - ``corners_all_slow``
     - every field at its slow end (0x408A86TT) at targets 54, 77, 45 and 90
     - all six
   * - ``corners_each_field``
     - each field alone at its fast end at target 76 and its slow end at target 54
     - all six
   * - ``refused_past_ends``
     - each field alone one past either end, and targets 44 and 91
     - 30.72 GBd DP-QPSK

In the corner words TT stands for the target. The words of the ``cma_fast`` and ``timing_fast`` tests
are refused, so those tests check the read-back. ``TIMING_GAIN`` and ``CMA_STEP`` each have one legal
value, so their corners are the default word at targets 76 and 54.

.. list-table::
   :header-rows: 1

   * - Run
     - Result on this design
     - Make target
   * - Full build, seed 1, the three corner tests with two starts per word and mode (180 starts)
     - all pass: first valid frame after 2,461 to 8,090 cycles (the slowest at 7.68 GBd DP-QPSK, every
       field fast, target 45), no wrong kept symbol, no erased symbol in the scored frames
     - ``make test-top-loop-settings-full SCV_LOOP_SEEDS=2
       LOOP_TESTS=corners_all_fast,corners_all_slow,corners_each_field``
   * - Full build, seed 1, the ``cma_fast``, ``timing_fast`` and ``refused_past_ends`` tests
     - all pass: the four words of the fast tests read back with ``CMA_STEP`` 8 or ``TIMING_GAIN`` 6
       kept (and gate 64 kept for 0x5479764F), and the twelve words past the ends read back unchanged
     - ``make test-top-loop-settings-full``
   * - Full build, seed 1, ``quarter_rate_bpsk`` and ``half_rate_qpsk``
     - both pass: ``ACTIVE_LOOP`` reads 0x40688659, and no kept symbol is wrong
     - ``make test-top-loop-settings-full LOOP_TESTS=quarter_rate_bpsk,half_rate_qpsk``
   * - Reduced build, seed 1, the whole module, one start per word and mode
     - the nine newer tests pass (90 starts, first valid frame after 4,223 to 16,674 cycles, no
       wrong kept symbol and no erasure), and the two older tests pass in a run of their own
     - ``make test-top-loop-settings``, ``make test-top-loop-settings
       LOOP_TESTS=quarter_rate_bpsk,half_rate_qpsk``

The corners cover the clean link at N = 4 only. Not run: combinations other than all fast, all slow
and one field alone, targets other than 45, 53, 54, 76, 77 and 90, noise, PDL, other windows,
differential decoding, and warm starts and fades with the loop fields away from their defaults.
The reduced build sums a quarter of the
equalizer's gradient terms per period and does not stand in for the full build here. None of these
tests is in CI.

Layout and gate level
---------------------

We lay the design out unit by unit at the reduced size (``ADC_PAR`` = 16). The reduced top
synthesizes to 1,184,088 cells (``make gate-netlist``), far past the 40,000 cells up to
which a block would be laid out whole, and the equalizer alone is over half a million. Each unit is
laid out through a flat-port wrapper that ``syn/unit_wrapper.py`` writes, so every interface signal
of the unit becomes a pin. The whole top at full size is synthesized and timed but not laid out
(``make synth``, below).

Constraints
~~~~~~~~~~~

Synthesis and every stage of the layout read the same constraints, ``syn/scv.sdc``, which also
gives the reason for each value.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock
     - 2.083 ns (480 MHz), the ADC sample clock divided by 128
   * - Setup uncertainty
     - 60 ps: 20 ps of period jitter, 20 ps of on-chip variation of the clock tree, 20 ps of margin
       for extraction and local variation
   * - Hold uncertainty
     - 25 ps: the same 20 ps of variation and 5 ps of margin
   * - Input delay
     - 416.6 ps maximum (a fifth of the period), 30 ps minimum
   * - Output delay
     - 416.6 ps maximum, -20 ps minimum
   * - Port environment
     - inputs driven by ``BUFx2_ASAP7_75t_R``, outputs loaded with 2 fF

Port delays count from the clock pin of one flip-flop of the unit (``-reference_pin``, never a RAM
macro), because the register on the far side of a port sits on the same clock tree. The minimum
input delay then includes the tree latency that a register of the neighboring unit would see, and
hold repair does not pad input paths with buffer chains.

Flow
~~~~

``make pnr UNIT=<unit>`` synthesizes the unit, runs the stock OpenROAD-flow-scripts flow on ASAP7
from ``syn/config.mk`` at the slow and fast corners (``CORNERS = WC BC``), and checks the reports
with ``syn/check_reports.py``. The check fails on negative setup or hold slack at either corner, an
unrouted net, a router DRC violation, a slew, capacitance, fan-out, setup or hold violation count
above zero, a missing report or section, and any line it cannot parse. ``make pnr`` without
``UNIT`` runs every unit from the smallest up, one at a time. ``make eqcheck UNIT=<unit>`` then
proves the routed netlist equal to the unit's RTL at the same size, and only a proof counts as a
pass.

A few settings differ from the stock flow:

- RAM macros are placed with a halo of 2 um.
- The reset ports stay out of timing during floorplan repair and global placement, where they are
  still unbuffered, and are timed from the resizer on.
- Extracted wires load more than the global-route estimate, so slew and capacitance are repaired
  with 40% of margin. The frame unit keeps 10%, because its extra buffers overflowed global routing
  at 40%.
- The hold buffers added after global routing left slews over the 320 ps limit on the frame unit,
  so the design rules are repaired once more after them (``syn/repair_slew.tcl``).
- Hold repair aims 25 ps past the hold uncertainty (``HOLD_SLACK_MARGIN``), because the second
  design-rule repair takes some hold back.

Layout results
~~~~~~~~~~~~~~

The table gives each unit on the design that ships, with the constraints above. Cells are counted
after synthesis and after layout (with buffers, clock tree and hold cells, without fill and tap
cells). Slack is in ps, net of the uncertainty, at the slow (WC) and fast (BC) corner. Every net is
routed, setup TNS is zero, and the report check passes in every row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, synthesis / layout
     - Setup slack WC
     - Hold slack BC / WC
     - DRC
     - Violations
     - Layout time
     - Equivalence (run time)
     - Make targets
   * - ``regs``
     - 1,941 / 3,469
     - 973.5
     - 23.6 / 50.4
     - 0
     - 0
     - 31 s
     - equal (2 s)
     - ``make pnr UNIT=regs``, ``make eqcheck UNIT=regs``
   * - ``supervisor``
     - 2,460 / 3,406
     - 434.5
     - 24.1 / 51.9
     - 0
     - 0
     - 119 s
     - equal (7 s)
     - ``make pnr UNIT=supervisor``, ``make eqcheck UNIT=supervisor``
   * - ``demapper``
     - 44,478 / 47,328
     - 212.0
     - 17.8 / 52.6
     - 0
     - 0
     - 5 min
     - equal (142 s)
     - ``make pnr UNIT=demapper``, ``make eqcheck UNIT=demapper``
   * - ``ingest``
     - 53,848 / 62,528
     - 259.7
     - 21.4 / 52.6
     - 0
     - 0
     - 7 min
     - equal (605 s)
     - ``make pnr UNIT=ingest``, ``make eqcheck UNIT=ingest``
   * - ``monitor``
     - 55,108 / 68,942
     - 195.6
     - 19.3 / 53.0
     - 0
     - 0
     - 5 min
     - equal (43 s)
     - ``make pnr UNIT=monitor``, ``make eqcheck UNIT=monitor``
   * - ``rate_adapter``
     - 72,620 / 96,684
     - 225.7
     - 19.6 / 49.9
     - 0
     - 0
     - 11 min
     - equal (121 s)
     - ``make pnr UNIT=rate_adapter``, ``make eqcheck UNIT=rate_adapter``
   * - ``frame_pilot``
     - 76,040 / 89,289
     - 357.6
     - 19.3 / 39.7
     - 0
     - 0
     - 2 min
     - equal (55 s)
     - ``make pnr UNIT=frame_pilot``, ``make eqcheck UNIT=frame_pilot``
   * - ``freq_est``
     - 114,929 / 137,775
     - 153.3
     - 17.9 / 34.3
     - 0
     - 0
     - 11 min
     - equal (215 s)
     - ``make pnr UNIT=freq_est``, ``make eqcheck UNIT=freq_est``
   * - ``timing_recovery``
     - 128,565 / 154,981
     - 336.5
     - 16.2 / 38.4
     - 0
     - 0
     - 2 min
     - equal (51 s)
     - ``make pnr UNIT=timing_recovery``, ``make eqcheck UNIT=timing_recovery``
   * - ``cpe``
     - 129,602 / 170,561
     - 296.0
     - 14.8 / 44.8
     - 0
     - 0
     - 2 min
     - equal (54 s)
     - ``make pnr UNIT=cpe``, ``make eqcheck UNIT=cpe``
   * - ``pol_demux``
     - 516,855 / 636,677
     - 132.3
     - 14.7 / 37.5
     - 0
     - 0
     - 9 min
     - equal (287 s)
     - ``make pnr UNIT=pol_demux``, ``make eqcheck UNIT=pol_demux``

Hold repair inserts most of the cells that layout adds, because it works to 50 ps past the ideal
clock (the hold uncertainty and the repair margin). The equalizer takes about 65,900 hold buffers,
the cpe about 36,700, the rate adapter about 20,500, the timing recovery about 18,900 and the
register block about 410.

Five units were laid out on this design: the register block, timing recovery, equalizer, cpe and
frame unit. Their rows were taken one flow at a time on 4 cores of a machine shared with
simulations at a load of about 3 to 10, and the flows took from 31 s (regs) to 9 minutes (the
equalizer). The equalizer's equivalence check took 287 s and peaked at 12 GiB, so it should run
alone, and the other checks stayed under 4.5 GB. The rows of the other six units were taken earlier
on a machine loaded about three times over, and their RTL has not changed since.

Whole top at full size
~~~~~~~~~~~~~~~~~~~~~~

``make synth`` synthesizes the whole top at ``ADC_PAR`` = 128, with the RAMs on the platform's
macros and the constraints above. The eight datapath units are kept as modules and built against
port budgets that synthesis estimates, and the monitor, supervisor and register block are built
flat in the top. Since the top is not laid out, its slack is the layout estimate of synthesis.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Size
     - 6,956,145 cells (1,249,461 registers) and 160 RAM macros, 1,070,252 µm²
   * - Slack by the layout estimate
     - -54 ps (2.6% of the period)
   * - Slack before repair (ideal clock, wires by fan-out)
     - -481.4 ps at 22,299 of 1,273,213 endpoints, the worst at the demapper's
       ``u_pack.out_llr``
   * - Run
     - 271 s on 8 threads, 14.0 GiB peak, started with the machine otherwise idle

The late paths by the estimate are these:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Slack (ps)
     - Logic on the path
   * - ``rst_n``
     - frame unit's ``rst_n`` port
     - -53.9
     - input buffer and two inverter stages of the reset tree (4 and 216 pins), against the
       frame unit's port budget
   * - ``u_supervisor.active[114]``
     - equalizer's ``control.cfg[114]`` port
     - -28.9
     - the register and one inverter, against the port budget
   * - ``u_supervisor.active[113]``
     - equalizer's ``control.cfg[113]`` port
     - -25.3
     - the register and one inverter, against the port budget
   * - ``u_supervisor.ctrl[12]``
     - frequency estimator's ``control.ctrl[12]`` port
     - -13.1
     - the register and one inverter, against the port budget
   * - ``u_supervisor.ctrl[43]``
     - equalizer's ``control.ctrl[43]`` port
     - -11.0
     - the register and one inverter, against the port budget

Inside the kept units the only late paths meet a port. Registers that drive an output through one
inverter miss their output budgets by up to 35.3 ps (the rate adapter's ``control.agc_settled``),
and the frequency estimator's ``control.cfg[112]`` input reaches ``u_detector.zeta`` 1.3 ps late
against its input budget. No path between two registers of the monitor is among the late paths of
this run, and the monitor's own layout at the reduced size meets with 195.6 ps to spare.
No clock is relaxed and no exception is added for any of these paths.

Gate-level runs
~~~~~~~~~~~~~~~

The gate-level runs use synthesized netlists, not routed ones, with the platform's cell models and
our RAM macro models, and timing checks off. The reduced top is synthesized with each datapath
unit kept as a module (``make gate-netlist``).

``make test-gate-x`` starts the reduced netlist from X, holds both resets for 16 cycles with idle
inputs, and checks for 256 cycles after the release that the output valids, frame starts, erasure
markers beside a valid, ``irq``, ``fade_detect``, ``pready`` and ``pslverr`` are known. It then
reads the ID register and the 15 registers after it, and checks that ``prdata`` and ``pslverr`` are
known and that ID reads ``0x53435644``.

``make test-gate-link`` is the netlist's top-level test. It runs the cold start of
``test_top.link_static`` (static channel at 14 dB, 3 dB PDL, 2 GHz offset, N = 8) from a plain
SystemVerilog bench (``dv/gate/tb_gate_link.sv``), because the simulator ran this netlist at only
0.6 cycles a second under cocotb. The model first writes 14,336 cycles of ADC words
(``dv/gate/gate_link.py``). The bench starts the cell flip-flops from random values, releases both
resets, sets N and commits, drives one ADC word a cycle, writes every output word to a file and
reads ``STATUS`` before the stream ends. The model then scores those words as the cocotb scoreboard
does. The test passes when each polarization delivers at least six consecutive frames with no
framing, rotation, swap or slip violation, no unknown bit beside a valid, a BER of the kept bits
below 1e-3, and ``LINK_STATE`` reads locked.

.. list-table::
   :header-rows: 1

   * - Run
     - Result on this design
     - Make target
   * - Synthesis of the reduced top for the gate-level runs
     - 1,184,088 cells, 89 s on four threads in 4.3 GiB. The layout estimate misses 2.083 ns by
       17 ps inside the equalizer (``u_grad.valid_pipe`` to ``u_update.acc``), whose own layout
       meets with 132.3 ps to spare
     - ``make gate-netlist``
   * - Reduced netlist from X
     - passes: every watched output known after reset, ID reads ``0x53435644``
     - ``make test-gate-x``
   * - Reduced netlist on the static channel
     - passes: first ``frame_start`` 8,905 cycles after the reset release on both polarizations,
       10 frames each (78,030 bits on each, with 1 and 0 bit errors, 45 of 39,060 symbols erased on
       each, no violation) and ``STATUS`` 0x218, in 25 s of the simulator on four threads in 2.4 GiB
     - ``make test-gate-link``

``make test-gate-unit UNIT=<unit>`` runs a unit's own cocotb bench on the synthesized netlist of
its bench wrapper at the reduced size, one case at a time, and cocotb never touches the netlist.
Each case first runs on the RTL under Verilator, where a recorder bound into the wrapper writes
every input port at every clock edge. A plain bench, which ``dv/gate/unit_gate.py`` writes from the
netlist's port list, drives those words into the netlist with the cell flip-flops started from
random values, and writes every output just before and just after each edge. The cocotb bench then
runs the case again on a replay module with the wrapper's name, ports and parameters, which plays
the netlist's outputs back to it. The bench's own checks against its bit-exact model score those
outputs, and the replay checks at every edge that the bench drove exactly the recorded inputs. A
case passes only when the bench passes, no input differs from the recording and the run lasts
exactly the recorded number of edges. A bench that reacts to an output (an APB wait state, say) is
therefore checked on the netlist's own answer.

A few details matter for reading a failure:

- An output that follows an input within the cycle shows the netlist's value from just after the
  edge until the bench drives the next recorded inputs, and the value from just before the next
  edge after that.
- Output ports that the netlist ties to a constant are driven as constants, because some benches
  read them (the supervisor's ``timeout_shift``) before the first evaluation.
- The supervisor bench reads the register block's commit pulse and shadow configuration inside its
  wrapper, so the netlist bench takes those from their flip-flops (``--probe`` in
  ``dv/gate/gate.mk``).
- Unknown output bits are replayed once as 0 and once as 1, and the case passes only if both pass.
  The frame unit's delay line starts with unknown contents, so some of its data output bits are
  unknown until the delay line has been written, always while ``out_valid`` is low.
- The bound assertion checkers are not part of these runs.

Per case, the bench's messages, the recorded words and the netlist's outputs stay in
``build/gate/unit_<unit>/bench/cases/<case>/``, and ``summary.txt`` beside them lists every case.
As a check of the method, a copy of the register block's netlist with the inverter on ``prdata[5]``
replaced by a buffer failed ``reset_values`` (ID read as 0x53435664), and a copy of the cpe netlist
with ``out_data[37]`` inverted failed ``test_windows_qpsk`` on its output data.

The table gives each bench with seed 1, one or two benches at a time on a machine shared with other
jobs. Cells are counted after synthesis of the wrapper. The simulator time is summed over the cases
and includes the compile and start of the netlist in each case, and the whole run adds the RTL and
replay runs under Verilator and their builds. Every case of each bench's reduced-size run in
``make test`` was taken, except the frame unit's ``test_jump_back_between_pilots``, which fails on the RTL
(a known issue) and is not run on the netlist. The benches of the five units laid out on this
design were run on it too, and so were the supervisor and the monitors through APB, whose wrappers
contain the register block. The rows of the demapper, ingest, rate adapter, frequency estimator and
monitors were taken earlier on the same RTL and benches.

.. list-table::
   :header-rows: 1

   * - Bench (``UNIT=``)
     - Wrapper cells
     - Cases passed
     - Cycles
     - Simulator time (s)
     - Cycles a second
     - Whole run (s)
   * - Register block (``regs``)
     - 1,941
     - 12 of 12
     - 4,593
     - 1.3
     - 3,533
     - 31
   * - Supervisor (``supervisor``)
     - 3,787
     - 40 of 40
     - 61,703
     - 7.0
     - 8,815
     - 144
   * - Supervisor, ``TIMEOUT_SHIFT`` = 3 (``supervisor_scaled``)
     - 3,846
     - 1 of 1
     - 7,112
     - 0.2
     - 35,560
     - 24
   * - Demapper (``demapper``)
     - 44,781
     - 14 of 14
     - 28,345
     - 50.2
     - 565
     - 594
   * - Ingest (``ingest``)
     - 53,827
     - 6 of 6
     - 10,775
     - 22.8
     - 473
     - 486
   * - Rate adapter (``rate_adapter``)
     - 72,544
     - 16 of 16
     - 14,623
     - 61.4
     - 238
     - 678
   * - Frequency estimator (``freq_est``)
     - 114,871
     - 19 of 19
     - 189,513
     - 67.4
     - 2,812
     - 549
   * - Carrier-phase estimator (``cpe``)
     - 129,588
     - 19 of 19
     - 13,997
     - 18.0
     - 778
     - 233
   * - Timing recovery (``timing_recovery``)
     - 128,343
     - 16 of 16
     - 43,160
     - 19.5
     - 2,213
     - 231
   * - Equalizer (``pol_demux``)
     - 516,487
     - 25 of 25
     - 69,592
     - 165.5
     - 420
     - 551
   * - Frame unit (``frame_pilot``)
     - 74,595
     - 73 of 74 (1 known failing on the RTL, not run)
     - 145,873
     - 70.6
     - 2,066
     - 1,114
   * - Monitors (``monitor``)
     - 55,022
     - 9 of 9
     - 56,040
     - 48.5
     - 1,155
     - 643
   * - Monitors through APB (``monitor_apb``)
     - 51,921
     - 5 of 5
     - 8,028
     - 3.8
     - 2,113
     - 31

Not run on netlists: the full-size cases (``make test-<unit>-full``), the longer timing-recovery run
(``SCV_TR_LONG=1``), the averaging-cell bench of the cpe (``test_cpe_cell``, which has no clock),
the bench of the shared modules (``test_common``), and ``make test-gate``, which builds the reduced
top's netlist under Verilator for ``test_top.link_static``. That build had not finished after 21.5
minutes at 13.8 GB on an earlier design and was not tried again.

Frequency estimator
===================

The frequency estimator (``scv_freq_est``) removes the carrier frequency offset from the equalized
symbols before they reach the phase estimator. An NCO derotates every lane of each block, a fine
detector measures what offset is left in the derotated symbols, and a second-order loop turns that
measurement into the NCO frequency and a Doppler-rate register. The fine detector follows the
shortest-path phase increments of chapter 2.7 of "Hardwareeffiziente Echtzeit-Signalverarbeitung für
synchronen QPSK-Empfang", taken in the fourth-power domain for QPSK and in the square domain for BPSK.
A coarse estimate from lag-one symbol products is exported for the supervisor. The 256-point FFT
search is not built yet, and its load path into the NCO is defined below.

The unit shifts no symbols between blocks, so its output lanes and tags equal its input lanes and
tags. Its latency is ``FE_LAT`` = 8 cycles from ``in.valid`` to ``out.valid`` in every rate mode.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port or field
     - Use
   * - ``in`` (``scv_sym_if.sink``, SPS 1)
     - Equalized symbols, tag and flags. ``phase`` and ``decision`` are not used.
   * - ``out.data``
     - Derotated symbols, 10-bit two's complement.
   * - ``out.phase``
     - NCO phase of each lane (``PHASE_W`` = 10 bits of a turn), the same for both polarizations.
   * - ``out.tag``, ``out.flags``
     - Passed through unchanged.
   * - ``out.decision``
     - Always zero.
   * - ``control.cfg.modulation``
     - Fourth-power domain for QPSK, square domain for BPSK.
   * - ``control.cfg.rate``
     - Block cadence (1, 2 or 4 cycles), which scales the loop gains.
   * - ``control.cfg.freq_gain``
     - Loop gain exponent *g* (values below 4 are taken as 4).
   * - ``control.ctrl.freq_run``, ``hold``, ``cold_start``
     - Loop control, see below.
   * - ``control.freq_offset``, ``doppler_rate``, ``coarse_freq``, ``freq_locked``
     - Readouts, see below.
   * - ``control.fft_done``
     - Driven low until the FFT search is built.

Derotator
---------

The NCO keeps a 24-bit base phase *P* (unsigned fraction of a turn) and takes a 24-bit signed
frequency *F*\ :sub:`nco` in turns per symbol. Lane *k* of a block is derotated by the phase
*P* + *k*·*F*\ :sub:`nco`, and *P* advances by LANES·\ *F*\ :sub:`nco` for every valid block. Every
valid block carries exactly LANES symbols, so this step keeps the phase continuous from the last lane
of one block to lane 0 of the next. The products *k*·\ *F*\ :sub:`nco` and LANES·\ *F*\ :sub:`nco` are
registered every cycle from the same value of *F*\ :sub:`nco`, one cycle before they are used, so the
base phase is a single-add recursion and each lane phase is one 24-bit add. Both wrap modulo one turn.

The top 10 bits of the lane phase select the phasor. Bits 23 and 22 give the quadrant and bits 21 to
14 index a table of the first quarter turn, C(i) = round(2047·cos(2π·i/1024)) and
S(i) = round(2047·sin(2π·i/1024)) for i = 0 to 255. The quadrant maps (C, S) to (cos θ, sin θ) as
(C, S), (−S, C), (−C, −S) and (S, −C) for quadrants 0 to 3. The same 10 bits go out on ``out.phase``,
so the phase estimator rotates the DD error back by exactly the phase that was applied.

With the symbol *a* + *jb* and the phasor *c* + *jd* = cos θ − *j* sin θ, the product uses three
multipliers, *k*\ :sub:`1` = *c*\ (*a* + *b*), *k*\ :sub:`2` = *a*\ (*d* − *c*) and
*k*\ :sub:`3` = *b*\ (*c* + *d*). The outputs are (*k*\ :sub:`1` − *k*\ :sub:`3` + 1024) >> 11 and
(*k*\ :sub:`1` + *k*\ :sub:`2` + 1024) >> 11 (arithmetic shift), saturated to −512 and 511. The
phasor sums are formed once per lane and shared by both polarizations.

.. list-table:: Derotator pipeline
   :header-rows: 1

   * - Stage
     - Register
   * - 1
     - Input register
   * - 2
     - Lane phase
   * - 3
     - Table entry and quadrant
   * - 4
     - Phasor, cos θ and −sin θ
   * - 5
     - *c*, *d* − *c*, *c* + *d* and *a* + *b*
   * - 6
     - Three products
   * - 7
     - Sums with the rounding constant
   * - 8
     - Saturated output (``out``)

Fine detector
-------------

We take the angle of each input symbol and subtract its lane's NCO phase, which gives the angle of the
derotated symbol without waiting for the multipliers. The result is the increment that the derotated
symbols show, apart from the 10-bit phase rounding of the derotator, and it is five cycles earlier.

Each symbol is folded into a quadrant number *q* and first-quadrant coordinates *m*, *n* as in chapter
3.1. Symbols with Re > 0 and Im ≥ 0 take *q* = 0, Re ≤ 0 and Im > 0 take *q* = 1, Re < 0 and Im ≤ 0
take *q* = 2, and the rest (zero included) take *q* = 3. Both coordinates are shifted right until the
larger fits in 4 bits (no shift when it already does), and a 256-entry table gives the angle ϑ in
1/256 of a quarter turn, ϑ = min(255, round(atan2(*n*, *m*)·512/π)) with ϑ(0, 0) = 0.

The derotated angle is a 13-bit fraction of a turn in the power domain. With *φ* the 24-bit lane phase:

* QPSK: *A* = (ϑ·32 − 2·\ *φ*\ [21:10]) mod 2\ :sup:`13`
* BPSK: *A* = ((256·\ *q*\ [0] + ϑ)·16 − *φ*\ [22:10]) mod 2\ :sup:`13`

The increment of symbol *k* is ζ = (*A*\ (*k*) − *A*\ (*k*−1)) mod 2\ :sup:`13`, read as a signed
13-bit number and, for QPSK, shifted right by one. In both modes ζ is then in units of 2\ :sup:`−14`
turn per symbol, and the shortest path limits it to ±Rs/8 for QPSK and ±Rs/4 for BPSK. Lane 0 pairs
with the last lane of the previous valid block of the same polarization, so bubbles do not break the
chain. An increment is left out when either of its symbols carries the ``sat`` or ``low_power`` flag,
and the first increment after reset is left out.

The increments of both polarizations are summed in a tree of four stages, each adding groups of four,
together with their count *n* (at most 2·LANES). The error is *e* = Σζ·R(*n*) with
R(*n*) = round(2\ :sup:`16`/*n*), a 30-bit value in units of 2\ :sup:`−30` turn per symbol. A block
with no usable increment gives no error. The error register is valid 10 cycles after ``in.valid``.

Loop
----

The loop keeps a 48-bit frequency *F* (units of 2\ :sup:`−48` turn per symbol) and a 44-bit Doppler
rate *D* (2\ :sup:`−48` turn per symbol per cycle). With *g* the gain exponent and *c* = 0, 1 or 2 for
the full, /2 and /4 rates, each error produces

* the proportional term *K*\ :sub:`p` = (*e*·2\ :sup:`20`) >> (*g* − *c* + 2), truncated to 48 bits,
* the integral term *K*\ :sub:`i` = (*e*·2\ :sup:`20`) >> (2\ *g* + 3 − *c*), truncated to 44 bits.

Per cycle this is a proportional gain of 2\ :sup:`−g` and an integral gain of 2\ :sup:`−(2g+1)`, which
gives a damping of about 0.7. In the /2 and /4 modes an error arrives every second or fourth cycle and
the terms are two or four times larger, so the loop behaves the same in cycles in every rate mode.
In every cycle the sum *U* = *K*\ :sub:`p` + *D* is registered (*K*\ :sub:`p` is zero in a cycle
without an error), and in the next cycle *F* ← *F* + *U*. *D* ← *D* + *K*\ :sub:`i` on each error.
This keeps one wide add per stage. The NCO frequency and ``freq_offset`` are *F*\ [47:24].

.. list-table:: Loop control, in priority order
   :header-rows: 1

   * - Condition
     - *F* and *D*
   * - ``cold_start``
     - Both zero
   * - FFT load
     - *F* ← load value·2\ :sup:`24`, *D* kept
   * - ``freq_run`` and not ``hold``
     - Updated as above
   * - otherwise
     - Held

The NCO keeps turning at the held frequency while the loop is held. A warm start resumes from the held
*F* and *D*, and we do not extrapolate *F* by the held rate during the hold.

The loop latency is 13 cycles. The error of a block that enters at cycle *t* is registered at *t* + 10,
its terms at *t* + 11, *U* at *t* + 12 and *F* at *t* + 13, and the block that enters at *t* + 13 is
the first one derotated with it. The default ``freq_gain`` of 6 gives a time constant of about 128
cycles, and a static offset of 2 GHz at 30.72 GBd locks in about 530 cycles in the tests below.

A Doppler ramp of 100 MHz/s moves the offset by 0.21 Hz per cycle at 30.72 GBd. The loop follows it
with no measurable lag, but the rate register reading at that slope lies far inside its noise, so the
reading is meaningful only for steep ramps or after averaging.

Lock detector
-------------

The error is reduced to *e*\ :sub:`L` = *e* >> 12 (18 bits, units of 2\ :sup:`−18` turn per symbol)
and smoothed on each error while the loop runs, *a* ← *a* + ((*e*\ :sub:`L` − *a*) >> (6 − *c*)).
``freq_locked`` is set when \|\ *a*\ \| < 1024 (2\ :sup:`−8` turn per symbol, 120 MHz at 30.72 GBd) for
64 >> *c* consecutive errors, and cleared when an error leaves \|\ *a*\ \| ≥ 4096. The counter and the
flag are cleared while ``freq_run`` is low, and *a*, the counter and the flag are cleared on
``cold_start``. During ``hold`` they are frozen.

Coarse estimate
---------------

Our input is one equalized symbol per lane, so the coarse estimate is taken from lag-one symbol
products in the power domain. For lanes 1 to 8 of each polarization, the increment of the 9-bit power
angle 256·\ *q*\ [0] + ϑ to the previous lane is reduced to 8 bits (bits 7 to 0 for QPSK, 8 to 1 for
BPSK), rounded to 6 bits, and replaced by the unit phasor (round(31·cos), round(31·sin)) of that angle.
Pairs with a flagged symbol are left out. The phasors are summed over 256 valid blocks, the window
pauses during ``hold``, and ``cold_start`` restarts it. The angle of the sum comes from the same
quadrant fold and a 1024-entry table over 5-bit mantissas. ``coarse_freq`` takes a quarter of that
angle for QPSK (half for BPSK) in the units of ``freq_offset`` and is updated 4 cycles after each
window closes.

This estimate is unambiguous only to ±Rs/8 (±Rs/4 for BPSK), the same range as the FFT. That covers
±2.5 GHz at 30.72 GBd but not at 15.36 and 7.68 GBd, so it does not settle the alias choice there.
The T/2-lag autocorrelation angle needs the sample pairs from timing recovery (the ``timing_out``
stream of the top level), which this unit does not receive. Its quantization is about 2\ :sup:`−9` of
the symbol rate (60 MHz at 30.72 GBd).

FFT load path
-------------

The FFT engine will assert a one-cycle load with a 24-bit frequency in the units of ``freq_offset``.
The load sets *F* to that value times 2\ :sup:`24` and keeps *D*, and ``cold_start`` takes priority.
The load input is driven low for now.

Units
-----

.. list-table::
   :header-rows: 1

   * - Readout
     - LSB
     - 30.72 GBd
     - 15.36 GBd
     - 7.68 GBd
   * - ``freq_offset``, ``coarse_freq``
     - 2\ :sup:`−24` turn per symbol
     - 1831.1 Hz
     - 915.5 Hz
     - 457.8 Hz
   * - ``doppler_rate``
     - 2\ :sup:`−40` turn per symbol per cycle
     - 13.41 MHz/s
     - 6.71 MHz/s
     - 3.35 MHz/s

All three are signed. ``doppler_rate`` is *D* >> 8 saturated to 24 bits. For example, 2 GHz at
30.72 GBd reads 0x10AAAB in ``freq_offset``.

Tests
-----

The testbench drives the unit and a cycle-accurate NumPy model written from this section in lockstep
and compares every output in every cycle (``out`` data, tag, flags and phase when valid, and all
readouts). The symbols are QPSK or BPSK with Gaussian noise. The reduced build runs in CI
(``make test-freq_est``, LANES 9, same per-symbol offsets), and the full build has its own target
(``make test-freq_est-full``, LANES 65).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks besides the model
   * - ``pull_in_2ghz``
     - 2 GHz at 30.72 GBd, Es/N0 12 dB: lock within 1,500 cycles, mean error under 10 MHz and rms under
       40 MHz over cycles 2,000 to 3,000, coarse estimate within 100 MHz
   * - ``doppler_ramp``
     - 100 MHz/s from 300 MHz: mean error under 5 MHz. Then 10 THz/s at 20 dB: mean *D* within 10% of
       the ramp and mean error under 2 MHz
   * - ``hold_freezes_loop``
     - *F* and *D* unchanged over 800 cycles of hold while the offset steps by 40 MHz, mean error under
       15 MHz over 1,000 cycles after release
   * - ``cold_start_and_run``
     - Cold start clears *F*, *D* and lock and the loop relocks, ``freq_run`` low freezes *F* and drops
       lock
   * - ``cadences_and_bubbles``
     - /2 and /4 cadences with 5% random bubbles, the same per-symbol offset, lock within 1,500 cycles.
       Full rate with 30% bubbles
   * - ``saturated_symbols``
     - 10% of symbols flagged and replaced by random values, lock within 1,500 cycles
   * - ``bpsk_square_domain``
     - BPSK at 5 GHz (beyond the QPSK range), Es/N0 10 dB, lock and coarse estimate within 150 MHz
   * - ``reset_mid_traffic``
     - Reset for 3 cycles in mid-traffic with blocks arriving in the first cycle after it

The checker ``scv_freq_est_checker`` asserts the valid latency, tag and flag pass-through, the shared
output phase, zero decisions and ``fft_done``, that ``hold`` and a stopped loop freeze *F* (and
*D*), and that ``cold_start`` clears the loop. A planted fault that ignored ``hold`` was caught by both
the model comparison and the assertion.

All eight tests pass in both builds (about 50 s of simulation for the reduced build and 80 s for the
full one, each after its build). The bit-exact comparison covers the loop trajectory, so the
loop, lock and coarse readouts match the model exactly. Not run: the /2 and /4 modes at their own
symbol rates with ±2.5 GHz offsets (which need the FFT and T/2 coarse estimate), synthesis and timing,
and coverage.

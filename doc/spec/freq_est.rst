Frequency estimator
===================

The frequency estimator (``scv_freq_est``) removes the carrier frequency offset from the equalized
symbols before they reach the phase estimator. An NCO derotates every lane of each block, a fine
detector measures what offset is left in the derotated symbols, and a second-order loop turns that
measurement into the NCO frequency and a Doppler-rate register, and a readout takes the slope of the
NCO frequency over a long window. The fine detector follows the
shortest-path phase increments of chapter 2.7 of "Hardwareeffiziente Echtzeit-Signalverarbeitung für
synchronen QPSK-Empfang", taken in the fourth-power domain for QPSK and in the square domain for BPSK.
For acquisition a 256-point FFT search of the fourth-power spectrum (square for BPSK) finds the
offset modulo Rs/4 (Rs/2), and a coarse estimate from the T/2-lag autocorrelation of the
timing-recovery samples chooses the alias. The result seeds the loop. A saved copy of the loop state
lets a warm attempt start from the frequency and Doppler rate that held before a fade.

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
   * - ``samples`` (``scv_sym_if.monitor``, SPS 2, ``SAMPLE_W``)
     - T/2 sample pairs out of timing recovery with their own ``valid`` and flags (``sat``,
       ``low_power``). ``tag``, ``phase`` and ``decision`` are not used. At the top level this is
       ``timing_out``.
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
   * - ``control.cfg.doppler_window``
     - Doppler-rate window exponent *k* (values are clamped to 13 to 26).
   * - ``control.ctrl.freq_run``, ``hold``, ``cold_start``
     - Loop control and the coarse window, see below.
   * - ``control.ctrl.fft_start``
     - Starts the FFT search (pulse).
   * - ``control.ctrl.eq_reseed``
     - Abandons a running FFT search (pulse).
   * - ``control.ctrl.snapshot``, ``promote``, ``warm_start``, ``saved_age``
     - Saved loop state and warm start, see below.
   * - ``control.freq_offset``, ``doppler_rate``, ``coarse_freq``, ``freq_locked``
     - Readouts, see below.
   * - ``control.fft_done``
     - One-cycle pulse in the first cycle in which ``freq_offset`` shows the FFT result.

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
   * - warm load
     - *F* ← extrapolated saved frequency, *D* and the rate average *V* ← their saved copies
   * - FFT load
     - *F* ← load value·2\ :sup:`24`, *D* kept
   * - ``freq_run`` and not ``hold``
     - Updated as above
   * - otherwise
     - Held

The NCO keeps turning at the held frequency while the loop is held. ``hold`` freezes *F* and *D*
against the loop's own updates only. The warm load is a command and takes effect during ``hold``
too, as ``cold_start`` always has. An FFT load never comes during ``hold``, because ``hold`` abandons
the search.

The loop latency is 13 cycles. The error of a block that enters at cycle *t* is registered at *t* + 10,
its terms at *t* + 11, *U* at *t* + 12 and *F* at *t* + 13, and the block that enters at *t* + 13 is
the first one derotated with it. The default ``freq_gain`` of 6 gives a time constant of about 128
cycles, and a static offset of 2 GHz at 30.72 GBd locks in about 530 cycles in the tests below.

A Doppler ramp of 100 MHz/s moves the offset by 0.21 Hz per cycle at 30.72 GBd. The loop follows it
with no measurable lag, but *D* at that slope lies far inside its noise, so ``doppler_rate`` is
measured from *F* instead (see Doppler-rate readout).

Lock detector
-------------

The error is reduced to *e*\ :sub:`L` = *e* >> 12 (18 bits, units of 2\ :sup:`−18` turn per symbol)
and smoothed on each error while the loop runs, *a* ← *a* + ((*e*\ :sub:`L` − *a*) >> (6 − *c*)).
``freq_locked`` is set when \|\ *a*\ \| < 1024 (2\ :sup:`−8` turn per symbol, 120 MHz at 30.72 GBd) for
64 >> *c* consecutive errors, and cleared when an error leaves \|\ *a*\ \| ≥ 4096. The counter and the
flag are cleared while ``freq_run`` is low, and *a*, the counter and the flag are cleared on
``cold_start`` and ``warm_start``. During ``hold`` they are frozen.

Doppler-rate readout
--------------------

The readout ``doppler_rate`` is the slope of the NCO frequency over a window of *W* = 2\ :sup:`k`
cycles, with *k* from ``cfg.doppler_window``. We take *x* = ``freq_offset`` (*F*\ [47:24]) once per
cycle and add it to a window sum *A* with a minus sign in the first half of the window and a plus
sign in the second half, so *A* is the difference of the two half sums. For a straight ramp
*x* = *a* + *b*\ ·\ *t* this gives *A* = *b*\ ·(*W*/2)\ :sup:`2` exactly, and
*A* >> (2\ *k* − 26) (arithmetic, rounded down) is *b* in 2\ :sup:`−48` turn per symbol per cycle. The
result is saturated to 24 bits. *F* moves by *D* in every cycle in every rate mode, so the cycle is the
time unit at every rate. For example, 100 MHz/s at 30.72 GBd on the full build is
6.78·10\ :sup:`−12` turn per symbol per cycle, or 1.14·10\ :sup:`−4` ``freq_offset`` LSB per cycle. At
the default *k* = 22 the sum is then 1.14·10\ :sup:`−4`·2\ :sup:`42` = 5.0·10\ :sup:`8`, and the shift by
18 gives 1,909.

We chose the difference of two half means over a least-squares fit because it needs one
accumulator and a shift, where the fit needs a second accumulator and a multiply. For white
frequency noise its error is about 15% larger. No divide is needed because the window is a power of
two.

A cycle is taken into the window when ``freq_run`` is high, ``hold`` is low, ``freq_locked`` is high,
no ``cold_start``, ``warm_start``, warm load or FFT load comes in that cycle, and the clamped *k*
equals the *k* of the cycle before. Any other cycle abandons the running window, and the next taken
cycle starts a new one. Windows follow each other without a gap while the loop tracks. The first
full window after a break is dropped, because ``freq_locked`` is set while *F* can still be settling
from the pull-in (the lock flag needs only 64 errors inside 120 MHz). So a reading is published two
windows after
lock on, which holds the pull-in if the window is long against the loop time constant (about
128 cycles at the default gain, doubling with each step of ``freq_gain``).

.. list-table:: Doppler-rate readout control, in priority order
   :header-rows: 1

   * - Condition
     - Window and readout
   * - ``rst_n`` low
     - Counter, flags and readout cleared
   * - ``cold_start``
     - Window abandoned, readout cleared, and a result whose window ended in the three cycles before
       is dropped
   * - Cycle not taken (see above)
     - Window abandoned, readout held
   * - Last cycle of a window after a full window
     - Result shown 4 cycles later
   * - Last cycle of the first window after a break
     - No result

A fade therefore keeps the last reading, through ``hold`` and the warm start, and the first reading
after it comes two windows after the loop is locked again. A change of rate or modulation is a cold
start and clears the readout.

.. list-table:: Doppler-rate pipeline, in cycles after the last cycle *t* of a window
   :header-rows: 1

   * - Cycle
     - Register
   * - *t* + 1
     - ±\ *x* (a 25-bit negate), first, last and primed flags, shift 2\ *k* − 26, sample counter
   * - *t* + 2
     - Window sum *A* (50 bits, the one wide add)
   * - *t* + 3
     - *A* >> (2\ *k* − 26)
   * - *t* + 4
     - Saturated ``doppler_rate``

The sum holds 24 + 26 bits, so it cannot wrap at *k* = 26 even with *x* at full scale. The counter has
26 bits, and its last value 2\ :sup:`k` − 1 is decoded from *k* without an add.

Noise
~~~~~

The readout follows the true carrier frequency, so the frequency noise of the lasers is part of what
it reads. With Wiener phase noise the frequency is white with a two-sided spectrum of Δν/2π, which is
2.4·10\ :sup:`5` Hz\ :sup:`2`/Hz for linewidth × T = 5·10\ :sup:`−5` at 30.72 GBd (Δν = 1.5 MHz). The
fine detector adds white frequency noise of its own through its shortest-path increments, which jump
by a quarter turn when the noise carries the fourth-power angle past π. At Es/N0 12 dB this is about
0.17% of the increments, and we expect about 1.6·10\ :sup:`6` Hz\ :sup:`2`/Hz. At 20 dB it is
negligible. For white frequency noise *S* and half windows of τ seconds the error of the readout is
(2\ *S*/τ\ :sup:`3`)\ :sup:`1/2`. Combined, at 12 dB with that linewidth on the full build, this
estimate gives

.. list-table::
   :header-rows: 1

   * - *k*
     - Window
     - Estimated rms error
   * - 21
     - 4.37 ms
     - 19 MHz/s
   * - 22 (default)
     - 8.74 ms
     - 6.6 MHz/s
   * - 23
     - 17.5 ms
     - 2.3 MHz/s

These are estimates from the formula, not measurements. The error depends on the channel time that a
window holds. A cycle of the reduced build carries 8 symbols, an eighth of the full build's channel
time, so the same *k* there holds an eighth of the time and has about 22 times the error.

One point of the formula was checked on the reduced build. A ramp of 2.5 THz/s at *k* = 13, Es/N0
12 dB and linewidth × T = 5·10\ :sup:`−5` (``make measure-top-doppler-steep``, 16 readings over two
channel seeds) gave an rms error of 55% with a bias of −0.2%, where the formula gives 70%
(1.7 THz/s). Seven of the readings sat at the 24-bit limit, which clips errors above +41%, so the
measured figure is low. The same point at 20 dB without laser noise read within 0.2%.

Coarse estimate
---------------

The coarse estimate is the angle of the T/2-lag autocorrelation of the samples out of timing recovery.
Each T/2 sample is multiplied by the conjugate of the sample before it, and the products of both
polarizations are summed over a window of 1,024 cycles. A rotation of 2π\ *f*\ ·T/2 = π\ *f*/Rs lies
between neighboring samples, so the angle of the sum is π\ *f*/Rs. It is unambiguous to ±Rs and does not
depend on the modulation. ±2.5 GHz is at most 0.33 Rs (at 7.68 GBd), well inside that range.

The samples of one polarization form the sequence *x*\ (2\ *k* + *s*) = ``samples.data[p][k][s]``
(lane *k*, *s* = 0 at the symbol point and 1 half a symbol later). Sample 0 of a block pairs with
sample 1 of the last lane of the previous valid block, which is kept across bubbles. Every sample is
first reduced to 7 bits, *r* = clip((*x* + 4) >>> 3, −63, 63) for I and Q, so the multipliers stay
small. The product *r*\ (*n*)·conj(*r*\ (*n*−1)) uses three multipliers. With
*r*\ (*n*) = *a* + *jb*, *c* = Re *r*\ (*n*−1) and *d* = −Im *r*\ (*n*−1), we form *a* + *b*, *d* − *c* and
*c* + *d*, then *k*\ :sub:`1` = *c*\ (*a* + *b*), *k*\ :sub:`2` = *a*\ (*d* − *c*) and
*k*\ :sub:`3` = *b*\ (*c* + *d*), and the product is (*k*\ :sub:`1` − *k*\ :sub:`3`) + *j*\ (*k*\ :sub:`1` + *k*\ :sub:`2`).
A product is left out (taken as zero) when either of its samples belongs to a symbol with ``sat`` or
``low_power`` set in that polarization, and the first product after reset is left out.

The 4·LANES products of a block (260 at full size, 36 in the reduced build) are summed exactly in a
tree that adds groups of four in its first three levels and pairs after them, so no stage holds more
than two adds of up to 21 bits or one wider add. The full-size tree has six levels and the reduced one
three. A 32-bit accumulator adds the tree output in every cycle of the window (zero in a cycle without
a valid block). The window counts cycles, not blocks, so in the /2 and /4 modes it holds a half and a
quarter of the products. The counter pauses during ``hold`` and blocks that arrive then are dropped.
``cold_start`` clears the counter, the sum and the angle pipeline and sets ``coarse_freq`` to zero.

The angle of the window sum (*X*, *Y*) is found without a divide. A quadrant fold gives *q* and
non-negative (*m*, *n*) as in the fine detector (*X* > 0 and *Y* ≥ 0 take *q* = 0 with (*X*, *Y*),
*X* ≤ 0 and *Y* > 0 take *q* = 1 with (*Y*, −\ *X*), *X* < 0 and *Y* ≤ 0 take *q* = 2 with (−\ *X*,
−\ *Y*), and the rest take *q* = 3 with (−\ *Y*, *X*)). Both are shifted right by
max(0, bit length of (*m* OR *n*) − 16). A CORDIC in vectoring mode then runs 14 steps from
(*x*, *y*, *z*) = (*m*, *n*, 0) with 19-bit *x* and *y* and a 20-bit *z* in units of 2\ :sup:`−20` turn.
Step *i* adds (*y* >>> *i*) to *x*, subtracts (*x* >>> *i*) from *y* and adds
*A*\ :sub:`i` = round(2\ :sup:`20`·atan(2\ :sup:`−i`)/2π) to *z* when *y* ≥ 0, and does the opposite
when *y* < 0. The lag angle is θ = (*q*·2\ :sup:`18` + *z*) mod 2\ :sup:`20`, read as a signed
20-bit fraction of a turn.

The offset in turns per symbol is twice the lag angle in turns, so ``coarse_freq`` = θ·2\ :sup:`5` in the
units of ``freq_offset``. The 24-bit readout covers ±Rs/2, which holds ±2.5 GHz at every rate. A lag
angle at or beyond a quarter turn (an offset of Rs/2 or more) reads as 0x7FFFFF or 0x800000 rather
than wrapping to the other sign.

.. list-table:: Coarse pipeline, in cycles after ``samples.valid``
   :header-rows: 1

   * - Cycle
     - Register
   * - 1
     - Input register and exclusion flags
   * - 2
     - Reduced samples, pre-adds and history
   * - 3
     - Three products
   * - 4
     - Lag product or zero
   * - 5 to 4 + *L*
     - Tree levels (*L* = 6 full size, 3 reduced)
   * - 5 + *L*
     - Window sum
   * - *w* + 1 to *w* + 3
     - Fold, shift amount, shifted pair (*w* is the cycle in which the window closes)
   * - *w* + 4 to *w* + 17
     - CORDIC, one step per stage
   * - *w* + 18, *w* + 19
     - Lag angle, ``coarse_freq``

``coarse_freq`` therefore changes once every 1,024 cycles outside ``hold``, 19 cycles after the
window closes. Each CORDIC stage holds one step, because two dependent 19-bit adds in one stage
missed the clock. The resolution of the angle is about 2\ :sup:`−16` turn, far below the noise of one
window.

Bias
~~~~

For a band-limited signal the expected lag product is the integral of the received power spectrum
times e\ :sup:`jπν/Rs`. Because we sum the products at both sample phases of every symbol, the cyclic
part of the autocorrelation cancels and the timing phase does not matter. With the offset *f* the
spectrum of the RRC signal is \|\ *P*\ (ν − *f*)\|\ :sup:`2`, which is symmetric about *f*, so the angle
is exactly π\ *f*/Rs and roll-off 0.2 only lowers the magnitude of the sum (to about 0.63 of the signal
power). A bias comes from anything that makes the received spectrum asymmetric about *f*.

* A front-end low-pass whose edge lies inside the shifted band attenuates the outer edge of the
  spectrum and pulls the estimate toward zero. The front end of the channel model is flat to 0.75 of
  the full symbol rate and the shifted band reaches 0.6 Rs + 2.5 GHz = 0.68 Rs at 30.72 GBd, so it has
  no effect there. At the lower rates the half-band decimators, not yet built, will set this edge.
* The same low-pass colors the noise, whose T/2-lag correlation is then real and adds to the sum at
  angle zero. This pulls the estimate toward zero by about (*N*\ :sub:`lag` / *S*\ :sub:`lag`)·sin(π\ *f*/Rs)
  radians, so the bias grows with the offset and falls with the SNR.

For a filter flat to 0.75 Rs and stopped from Rs, applied per symbol at every rate as in the test
below, the expected bias computed from the spectra is:

.. list-table::
   :header-rows: 1

   * - *f*/Rs
     - Noise-free
     - Es/N0 10 dB
   * - 0.081 (2.5 GHz at 30.72 GBd)
     - 0
     - −0.0035 Rs
   * - 0.163 (2.5 GHz at 15.36 GBd)
     - 0
     - −0.0067 Rs
   * - 0.326 (2.5 GHz at 7.68 GBd)
     - −0.0054 Rs
     - −0.0171 Rs

Every entry is far below the Rs/8 that separates two aliases of the fourth-power FFT, so the coarse
estimate picks the alias correctly even at this bias. The test below measures it.

FFT search
----------

The search runs once per start matrix of a cold attempt, after CMA has converged, because the
fourth-power tone of a received polarization vanishes for some polarization states before the
equalizer has separated them. The supervisor starts it with ``ctrl.fft_start``. We capture 256 consecutive symbols of each
polarization three times, stream the six captures through one pipelined radix-2 FFT, sum the six
power spectra bin by bin and find the peak with a running compare on the last spectrum as it
streams out. The peak bin gives the offset modulo a quarter of the symbol rate (QPSK) or half of it
(BPSK), and the coarse estimate picks the alias. The result is loaded into the loop as its
frequency.

Input
~~~~~

The FFT input is the unit-magnitude phasor e\ :sup:`j4ψ` (BPSK e\ :sup:`j2ψ`) of each equalized
symbol, after the normalization of chapter 3.4 of "Hardwareeffiziente Echtzeit-Signalverarbeitung
für synchronen QPSK-Empfang", taken from a table so that no multiplier is needed. The angle comes from
the fine detector's fold and angle table (ϑ and *q* above), on the input symbols before the
derotator, so the search measures the absolute offset whatever the NCO is doing. Each symbol is kept
as a 10-bit code, an exclusion bit and a 9-bit power angle *a* in 1/512 turn:

* QPSK: *a* = 2ϑ, since 4ψ = ϑ/256 turn modulo one turn,
* BPSK: *a* = 256·\ *q*\ [0] + ϑ, since 2ψ = (256·\ *q*\ [0] + ϑ)/512 turn modulo one turn.

The exclusion bit is set for a symbol with ``sat`` or ``low_power``, and such a symbol enters the FFT
as zero. Otherwise the phasor is read from the derotator's quarter-turn table at the 10-bit phase
2\ *a*, with the same quadrant mapping, and each component is shifted right by 4 (arithmetic). The
input is therefore two 8-bit components, cos and sin of 2π\ *a*/512 times about 128.

Capture
~~~~~~~

A capture is ``FFT_BLOCKS`` = ⌈256/LANES⌉ consecutive valid blocks (4 at full size, 29 in the
reduced build), of which symbols 0 to 255 of each polarization are used, counted from lane 0 of the
first block. The three captures are 3·\ ``FFT_BLOCKS`` consecutive valid blocks (12 and 87), taken
at the detector's angle stage, which holds a block 3 cycles after it was on ``in.valid``. The first
block taken is the first one at the angle stage in the cycle after ``fft_start``, which is the first
valid block on ``in.valid`` from 2 cycles before ``fft_start`` on. Bubbles are skipped, and since every
valid block carries exactly LANES consecutive symbols the captures have no gaps.

Each valid block is written as one word of 2·LANES codes into the capture RAM (``scv_ram_1r1w``,
3·\ ``FFT_BLOCKS`` words of 20·LANES bits, 15,600 bits at full size and 15,660 in the reduced build).

Stream
~~~~~~

Let *a*\ :sub:`L` be the cycle in which the last captured block is at the angle stage and is
written. Streaming starts in *a*\ :sub:`L` + 1 and reads one symbol per cycle for 1,536 cycles, in
the order X of capture 0, Y of capture 0, X of capture 1 and so on, symbols 0 to 255 each. A read takes a RAM read, a register that
selects the symbol from the word and a register for the phasor, so symbol *n* of the stream is at the
FFT input in cycle *a*\ :sub:`L` + 4 + *n*. The six transforms follow each other with no gap.

Transform
~~~~~~~~~

The FFT is a radix-2 decimation-in-frequency pipeline with a single delay feedback per stage. Stage
*s* (0 to 7) has a delay line of *D* = 128 >> *s* words and a counter of its input position modulo
2\ *D*. In the first half of each group of 2\ *D* inputs the stage stores its input and sends out the
difference stored in the second half of the previous group. In the second half it sends out the sum
*a* + *b* of the stored word *a* and the input *b* and stores the difference *a* − *b*. The output
stream is therefore the in-place array of the textbook algorithm in natural order, *D* cycles late,
and after stage 7 word *i* of each transform holds bin bitrev\ :sub:`8`\ (*i*).

The difference at position *j* (0 to *D* − 1) of its group is multiplied by the twiddle
W\ :sup:`k` = cos θ − *j* sin θ with *k* = *j*·2\ :sup:`s` and θ = 2π\ *k*/256, read from the derotator's
table at the 10-bit phase 4\ *k*. Sums and differences with *k* = 0 pass unchanged, and stage 7 has no
multiplier. The product uses the three-multiplier form of appendix A.5, as in the derotator: with
the word *x* + *jy* and the twiddle *c* + *jd*, *k*\ :sub:`1` = *c*\ (*x* + *y*),
*k*\ :sub:`2` = *x*\ (*d* − *c*), *k*\ :sub:`3` = *y*\ (*c* + *d*), and the result is
((*k*\ :sub:`1` − *k*\ :sub:`3` + 1024) >> 11, (*k*\ :sub:`1` + *k*\ :sub:`2` + 1024) >> 11). Nothing is
scaled between stages. The words after stage *s* are 10 + *s* bits wide, which holds the growth for
any input (a component after *s* + 1 stages stays below 181·2\ :sup:`s+1`), so no stage saturates. The
final words are 17 bits.

Each stage except the last takes 5 pipeline registers besides its delay: the butterfly with the
twiddle lookup, the pre-adds (*x* + *y*, *d* − *c*, *c* + *d*), the three products, the two sums, and
the rounded result. Words that are not multiplied pass through the same registers. Stage 7 has one.
Word 0 of the first transform leaves stage 7 in cycle *a*\ :sub:`L` + 4 + 291, where
291 = (128 + 64 + ... + 2) + 7·5 + 2.

The delay lines hold at most 128·2·10 = 2,560 bits each and stay in flip-flops.

Power, sum and peak
~~~~~~~~~~~~~~~~~~~

Each output word is reduced to (*x* >> 4, *y* >> 4) and its power *x*\ :sup:`2` + *y*\ :sup:`2` (24 bits
unsigned) is added to the bin's entry in the sum RAM (``scv_ram_1r1w``, 256 words of 27 bits,
6,912 bits). The first transform writes its power without adding, so the RAM needs no clearing.
Squares, power and sum take one register each, and the sum is written back in the cycle after. A bin
is read again 256 cycles later, so the read never meets a pending write.

While the last transform streams out, a running compare keeps the largest sum and its bin. A sum
replaces the kept one only when it is strictly larger, so among equal sums the one earliest in stream
(bit-reversed) order wins. The first word of the last transform is always taken.

Alias and load
~~~~~~~~~~~~~~

The peak bin *k* is read as a signed number *k*' (*k* − 256 for *k* ≥ 128). In the units of
``freq_offset`` (2\ :sup:`−24` turn per symbol) the FFT offset is *f* = *k*'·2\ :sup:`14` for QPSK and
*k*'·2\ :sup:`15` for BPSK, one bin being Rs/1,024 (30 MHz at 30.72 GBd) or Rs/512. Aliases are
*A* = 2\ :sup:`22` (QPSK) or 2\ :sup:`23` (BPSK) apart. With *c* the ``coarse_freq`` register, we
compute in three registered steps

* *d* = *c* − *f* (25 bits signed),
* *m* = (*d* + *A*/2) >> log\ :sub:`2` *A* (floor),
* *r* = (*f* + *m*·\ *A*) mod 2\ :sup:`24`,

and load *F* ← *r*·2\ :sup:`24`. The alias is right whenever the coarse estimate lies within *A*/2
(Rs/8 for QPSK, Rs/4 for BPSK) of the true offset, which the coarse section shows for every offset
within ±2.5 GHz at every rate. The coarse value is the one in the register in the cycle of the first
step. A coarse window closes every 1,024 cycles and its angle is in the register 19 cycles later,
so in the full build the value used comes from a window that closed at least 803 cycles after
``fft_start``, and at most its first 221 cycles precede ``fft_start``. ``coarse_freq`` is zero until
the first window after a cold start has closed.

In BPSK the search needs an equalizer output that carries one source. CMA also accepts the
quadrature mix (*s*\ :sub:`1` + *j*\ *s*\ :sub:`2`)/√2 of two BPSK sources, which has constant modulus.
Its square is ±\ *j*\ *s*\ :sub:`1`\ *s*\ :sub:`2` with a random sign, so the square-law spectrum is
flat, the peak bin is noise, and the fine loop cannot recover either, since its square-domain
increments jump by half a turn. The equalizer's BPSK acquisition term, which rejects that state, is
not built, so cold BPSK acquisition is not yet supported even though the search itself handles BPSK.

Timing
~~~~~~

The search ends 1,838 cycles after *a*\ :sub:`L`. The peak is known 1,833 cycles after
*a*\ :sub:`L` + 1, the three alias steps follow, the load reaches *F* in cycle *a*\ :sub:`L` + 1,838,
and ``fft_done`` pulses high for exactly that cycle. From that cycle on ``freq_offset`` shows *r*.

.. list-table:: Cycles from ``fft_start`` (cycle *s*) to ``fft_done``
   :header-rows: 1

   * - Build and cadence
     - *a*\ :sub:`L`
     - ``fft_done``
   * - Full size, full rate, no bubble
     - *s* + 12
     - *s* + 1,850
   * - Full size, /4 rate
     - about *s* + 48
     - about *s* + 1,886
   * - Reduced, full rate, no bubble
     - *s* + 87
     - *s* + 1,925
   * - Reduced, /4 rate
     - about *s* + 348
     - about *s* + 2,186

Each bubble adds one cycle. The cold budget of ``LINK_FFT`` is 2,048 cycles in the full build and
8 times that in the reduced one.

Control
~~~~~~~

.. list-table:: Search control, in priority order
   :header-rows: 1

   * - Condition in a cycle
     - Search
   * - ``rst_n`` low
     - Idle, nothing loaded
   * - ``cold_start``, ``warm_start``, ``eq_reseed`` or ``hold``
     - Idle (a running search is abandoned, no load and no ``fft_done``)
   * - ``fft_start``
     - Starts again from the capture, whether idle or running, and a load due in this cycle is
       dropped
   * - otherwise
     - Runs on

So ``fft_start`` during ``hold`` is ignored, and a second ``fft_start`` while a search runs restarts
it, so that the result always comes from symbols taken after the latest start. A re-seed abandons the
search because the equalizer that produced its symbols has been given up. The supervisor leaves
``LINK_FFT`` only on ``fft_done`` or on one of the abandoning pulses (a timeout starts cold), so an
``fft_done`` can never answer an earlier search. The datapath registers of the FFT are not reset.
Only the capture count and the stream counter are, and every step of the pipeline is decoded from the
stream counter, so an abandoned search leaves nothing behind. ``freq_run`` does not affect the
search, and the FFT load takes effect whatever ``freq_run`` and ``hold`` are.

Saved state and warm start
--------------------------

The loop's own *D* is no measure of the Doppler rate. In lock at Es/N0 12 dB its noise is about
36 kHz per cycle rms (1.3·10\ :sup:`6` LSB of the rate register *r* below), while 100 MHz/s is 0.21 Hz per cycle, so
extrapolating with *D* would move the frequency by about 150 MHz over 4,096 cycles. We therefore keep
a rate average *V* beside the loop and extrapolate with it, clamped to the requirement's Doppler
rate. The rate register *r* is *D* >> 8 saturated to 24 bits, in 2\ :sup:`−40` turn per symbol per
cycle (13.41 MHz/s at 30.72 GBd, 6.71 MHz/s at 15.36 GBd and 3.35 MHz/s at 7.68 GBd on the full
build). *V* is 40 bits signed in units of 2\ :sup:`−16` LSB of *r*. In every cycle the
difference Δ = *r*·2\ :sup:`16` − *V* is registered, and in every
cycle in which ``freq_locked`` is high and the loop runs (``freq_run`` and not ``hold``)
*V* ← *V* + (Δ >> 16). This is a first-order average with a time constant of 2\ :sup:`16` cycles
(0.14 ms). ``cold_start`` clears *V*.

Three copies of (*F*, *D*, *V*) exist, the live registers, the snapshot register and the saved copy.
Only ``rst_n`` clears the snapshot register and the saved copy. ``cold_start`` leaves them alone.

.. list-table::
   :header-rows: 1

   * - Pulse in cycle *w*
     - Effect
   * - ``snapshot``
     - The snapshot register takes the live *F*, *D* and *V* of cycle *w*.
   * - ``promote``
     - The saved copy takes the snapshot register of cycle *w* (so with ``snapshot`` in the same
       cycle it takes the older snapshot).
   * - ``warm_start``
     - The lock detector (average, count, ``freq_locked``) is cleared, a running FFT search is
       abandoned, and the extrapolation below starts from the saved copy and ``saved_age`` of cycle
       *w*. In cycle *w* + 7 the loop shows the result.

The extrapolated frequency is *F*\ :sub:`s` + *R*·\ *t*, with *t* the saved age in cycles and *R* the
saved average rate, because the loop adds the rate to *F* in every cycle. It is computed in six
registered steps at a precision of 2\ :sup:`−40` turn per symbol:

#. *R* = *V*\ :sub:`s` >> 16 clamped to ±7·2\ :sup:`c` (in LSB of *r*, 93.9 MHz/s at every
   rate), *t*, *B* = *F*\ :sub:`s` >> 8 (40 bits), and the limit *L* = 1,365,333·2\ :sup:`c`·2\ :sup:`16`
   with *c* = 0, 1, 2 for the full, /2 and /4 rates (2.5 GHz rounded down, in the same units),
#. the four 12-bit partial products of *R* (signed upper half, unsigned lower half) and *t*,
#. the middle sum and the outer products placed side by side (they do not overlap),
#. the product *P* = *R*·\ *t* (48 bits signed, exact),
#. *B* + *P* (49 bits, so it cannot wrap),
#. clamped to ±\ *L*,

and *F* ← result·2\ :sup:`8`, *D* ← *D*\ :sub:`s`, *V* ← *V*\ :sub:`s`. The 8 lowest bits of *F* (below
2\ :sup:`−40` turn per symbol) are dropped. ``saved_age`` saturates at 2\ :sup:`24` − 1 in the supervisor
(35 ms), so the extrapolation moves *F* by at most 7·2\ :sup:`24` units of 2\ :sup:`−40` turn per symbol,
1,792 ``freq_offset`` LSB or 3.3 MHz at any rate, and the noise of the rate can cost no more than
that. The clamp to ±2.5 GHz then only acts on a saved frequency that already lies within 3.3 MHz of
the limit. For example, a saved frequency of 2.4 GHz at 30.72 GBd with an average rate of
+100 MHz/s (*R* = 7) and an age of 2\ :sup:`23` cycles (17.5 ms) gives *P* = 7·2\ :sup:`23`, which is
896 ``freq_offset`` LSB, so the result is 2.4 GHz plus 1.64 MHz. A saved frequency of 2.499 GHz with
the same rate and the saturated age reaches the limit, 1,365,333 (0x14D555).

``hold`` does not stop the extrapolation or the load. ``cold_start`` in cycles *w* + 1 to *w* + 6
cancels the load. A snapshot during the extrapolation copies the live registers as they are.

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
Both are signed. For example, 2 GHz at 30.72 GBd reads 0x10AAAB in ``freq_offset``. The units of
``doppler_rate`` are given with ``DOPPLER_RATE`` in the interface document.

Tests
-----

The testbench drives the unit and a cycle-accurate NumPy model written from this section in lockstep
and compares every output in every cycle (``out`` data, tag, flags and phase when valid, and all
readouts). The symbols are QPSK or BPSK with Gaussian noise. The T/2 samples come from an RRC-shaped
signal (roll-off 0.2) built on a grid of 4 points per symbol, with the offset and the noise applied
ahead of a low-pass that is flat to 0.75 Rs and stopped from Rs at every rate, then taken at every
second point and scaled to an RMS of 64 per component. At 30.72 GBd this is the front end of the
channel model, and at the lower rates it stands in for the front end and the half-band decimators
together. The sample and symbol blocks share one valid pattern. The reduced build runs in CI
(``make test-freq_est``, LANES 9, same per-symbol offsets), and the full build has its own target
(``make test-freq_est-full``, LANES 65).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks besides the model
   * - ``pull_in_2ghz``
     - 2 GHz at 30.72 GBd, Es/N0 12 dB: lock within 1,500 cycles, mean error under 10 MHz and rms under
       40 MHz over cycles 2,000 to 3,000, coarse estimate within Rs/32 (T/2 samples at the same
       offset and Es/N0)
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
     - BPSK at 5 GHz (beyond the QPSK range), Es/N0 10 dB, lock, and coarse estimate within Rs/32.
       At this SNR and offset the T/2 estimate carries the expected bias of about −0.0067 Rs
       (−206 MHz)

   * - ``reset_mid_traffic``
     - Reset for 3 cycles in mid-traffic with blocks arriving in the first cycle after it
   * - ``coarse_t2_offsets``
     - Coarse estimate at −2.5, −1, 0, +1 and +2.5 GHz at 30.72 GBd and at ±2.5 GHz at 15.36 and
       7.68 GBd (±0.163 Rs and ±0.326 Rs), Es/N0 12 dB, one window after a cold start, within Rs/32
       of the true offset
   * - ``fft_offsets_full_rate``
     - FFT search at −2.5, −1.73, −0.52, 0, +0.77, +1.9 and +2.5 GHz at 30.72 GBd, Es/N0 12 dB, one
       coarse window after a cold start with the loop stopped: the loaded frequency lies within
       0.6 bin of the offset
   * - ``fft_bin_and_band_edges``
     - A tone half way between bins 37 and 38 and a tone on bin −90 (within 0.55 bin), and ±Rs/8 at
       15.36 GBd, where the fourth-power tone sits on the alias boundary (within 0.6 bin)
   * - ``fft_lower_rates``
     - ±2.5 GHz at 15.36 and 7.68 GBd with 5% bubbles, beyond the fourth-power range, within 0.6 bin
   * - ``fft_noise_and_bpsk``
     - QPSK at 1.21 GHz and Es/N0 7 dB within 1.5 bins, BPSK at +2.5 GHz (30.72 GBd) and ±2.5 GHz
       (7.68 GBd) at 10 dB within 0.6 of a BPSK bin
   * - ``fft_start_rules``
     - ``fft_start`` during ``hold`` is ignored, a second start restarts (one ``fft_done``, from the
       restart), ``hold`` and ``eq_reseed`` abandon a search, a start in the load cycle drops the
       load, a reset in mid-search leaves no ``fft_done`` and a start in the first cycles after it
       completes
   * - ``warm_start_extrapolation``
     - Snapshot and promote in one cycle keep the older snapshot, warm starts at ages 1,000 and
       2\ :sup:`24` − 1 give the extrapolation computed from the saved copy and are clamped to
       0x14D555, a cold start three cycles after ``warm_start`` cancels the load, a cold start keeps
       the saved copy, and a warm start during ``hold`` loads
   * - ``warm_start_static_offset``
     - Static offset at Es/N0 12 dB (1.3 GHz at 30.72 GBd, 0.7 GHz at 7.68 GBd): warm starts at ages
       10\ :sup:`4` and 10\ :sup:`6` load within 20 MHz of the offset and lock within 256 cycles
   * - ``pull_in_20mhz_step``
     - Locked at 300 MHz on noise-free symbols at each rate, the offset steps by 20 MHz: the loop is
       back within 2 MHz of it, and stays there, within the 384 cycles of the warm row for fine
       frequency and the DD switch in the acquisition budget
   * - ``doppler_readout_ramp``
     - A ramp of −200 GHz/s at Es/N0 20 dB with *k* = 13: no reading from the first window after lock
       on, and the next two readings within 2% of the ramp
   * - ``doppler_readout_rules``
     - 1 THz/s saturates at 0x7FFFFF. A hold early in a window abandons it, so nothing is published
       at its end and the value is kept. A change of *k* and ``freq_run`` low restart the window, a
       *k* of 3 is taken as 13 and one of 31 as 26, and ``cold_start`` clears the readout

The coarse bounds of 100 MHz and 150 MHz that ``pull_in_2ghz`` and ``bpsk_square_domain`` held for the
earlier lag-one estimate are replaced by the Rs/32 tolerance, because the T/2 estimate carries the
bias above and the noise of one window (about 0.001 Rs at full size and 0.003 Rs in the reduced
build at 30.72 GBd).

The tolerance of Rs/32 is a quarter of the Rs/8 within which the coarse estimate must lie to choose
the alias of the fourth-power FFT. The errors measured by ``coarse_t2_offsets`` in the reduced build
(one window each) were:

.. list-table::
   :header-rows: 1

   * - Symbol rate
     - Offset
     - Error
   * - 30.72 GBd
     - −2.5, −1, 0, +1, +2.5 GHz
     - +43.5, +2.8, +0.8, −29.0, −153.3 MHz
   * - 15.36 GBd
     - −2.5, +2.5 GHz
     - +43.2, −20.6 MHz
   * - 7.68 GBd
     - −2.5, +2.5 GHz
     - +28.0, −50.4 MHz

The largest error is 0.0066 Rs in the reduced build and 0.0129 Rs (+99.3 MHz at −2.5 GHz,
7.68 GBd) in the full build. Most signs follow the bias toward zero, and the sizes agree with the bias
table above within the noise of a single window.

The checker ``scv_freq_est_checker`` asserts the valid latency, tag and flag pass-through, the shared
output phase and zero decisions, that ``hold`` and a stopped loop freeze *F* (and *D*) unless a load
is due, that ``cold_start`` clears the loop and ``warm_start`` the lock flag. For the coarse estimate
it asserts that the window counter pauses during ``hold``, that a window closes after its last
cycle, that ``coarse_freq`` changes only when an angle leaves the pipeline, and that ``cold_start``
clears it. For the Doppler-rate readout it asserts that no sample is taken and the counter is zero
after a cycle without tracking, that the readout changes only when a result leaves the pipeline or on
``cold_start``, and that ``cold_start`` clears it. For the search it asserts that ``fft_done`` follows each load by one cycle and lasts one
cycle, that no load comes with ``hold``, ``cold_start``, ``warm_start`` or ``fft_start``, that the
abandoning pulses stop the search and ``fft_start`` starts it, and that an FFT load leaves the low
24 bits of *F* clear. A planted fault that ignored ``hold`` was caught by both the model comparison
and the assertion.

All sixteen tests before ``pull_in_20mhz_step`` pass in the reduced build (``make test-freq_est``,
about 120 s of simulation after the build) and in the full build (``make test-freq_est-full``, about
220 s), with the model and the unit agreeing in every output in every cycle. The full-build searches
and the step response are also a target of their own, ``make measure-freq_est-full``, which runs
``fft_offsets_full_rate``, ``fft_lower_rates`` and ``pull_in_20mhz_step``.

All nineteen tests pass in the reduced build (``make test-freq_est``) on the design with the
Doppler-rate readout. The two readout tests were also run alone in the full build (the
``doppler_readout_*`` cases of ``make test-freq_est-full``), and the other seventeen were not rerun
there. The readings of ``doppler_readout_ramp`` against −3,817,749 from the ramp were:

.. list-table::
   :header-rows: 1

   * - Build
     - Readings
     - Error
   * - Reduced (9 lanes)
     - −3,824,946 and −3,823,862
     - 0.19% and 0.16%
   * - Full (65 lanes)
     - −3,817,903 and −3,817,884
     - 0.004% and 0.004%

The full build carries seven times the symbols per cycle, so its detector noise is far lower.

Every search found the bin nearest the tone with the right alias, so the loaded frequency erred by at most half a bin (15 MHz at 30.72 GBd for the tone
between bins, 20 MHz of a 60 MHz BPSK bin). The cycles from ``fft_start`` to ``fft_done`` were:

.. list-table::
   :header-rows: 1

   * - Cadence
     - Full build
     - Reduced build
   * - Full rate (bubbles 1 in 65)
     - 1,850
     - 1,929
   * - /2 rate (5% bubbles)
     - 1,863 to 1,864
     - 2,035 to 2,036
   * - /4 rate (5% bubbles)
     - 1,887 to 1,890
     - 2,211 to 2,212

After the 20 MHz step the loop was back within 2 MHz of the offset in about the same cycles at
every rate, against a budget of 384 cycles:

.. list-table::
   :header-rows: 1

   * - Symbol rate
     - Full build
     - Reduced build
   * - 30.72 GBd
     - 324
     - 345
   * - 15.36 GBd
     - 339
     - 351
   * - 7.68 GBd
     - 337
     - 345

The warm starts after ages of 10\ :sup:`4` and 10\ :sup:`6` cycles loaded within 7.8 MHz (full build)
and 15.9 MHz (reduced build, where the loop noise is larger) of the offset and locked 68 cycles after
``warm_start``. The unit tests of the reduced build alone cover 93.1% of the lines and 93.2% of the
branches of ``rtl/freq_est`` (``dv/sim/coverage_report.py`` on that build's coverage file). The
unit's own synthesis at full size (``make synth-unit UNIT=freq_est BUILD=full``) meets 2.083 ns with
22 ps to spare by the layout estimate, and its latest paths run from the loop's frequency register,
not through the search or the warm-start steps. Not run: acquisition through the supervisor at the
top level with the search.

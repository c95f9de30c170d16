Timing recovery
===============

Timing recovery turns sample blocks at about 2 samples per symbol into symbol blocks of ``LANES``
symbols, each carrying two T/2 samples per polarization. A Gardner detector measures the timing error
of every valid block, a second-order loop turns it into the symbol step of an NCO, and a cubic Farrow
interpolator computes the samples at the positions the NCO gives. Each valid input block yields
``ADC_PAR/2 - 1``, ``ADC_PAR/2`` or ``ADC_PAR/2 + 1`` symbols (63, 64 or 65 at full size, 7, 8 or 9 in
the reduced build), and an elastic buffer packs them into blocks of ``LANES = ADC_PAR/2 + 1``.

Ports
-----

==============  =========  ===========================================================================
port            direction  use
==============  =========  ===========================================================================
``clk``         in         core clock
``rst_n``       in         synchronous reset, active low
``in``          sink       ``scv_sample_if``, ``ADC_PAR`` samples of XI, XQ, YI, YQ with sat flags
``out``         source     ``scv_sym_if`` with ``LANES`` lanes, ``SPS = 2``, ``W = SAMPLE_W``
``control``     timing     ``cfg.timing_gain``, ``cfg.agc_target``, ``cfg.rate``, ``ctrl.timing_run``, ``ctrl.hold``,
                           ``ctrl.cold_start`` in, ``timing_locked`` out
==============  =========  ===========================================================================

``ADC_PAR`` must be a power of two of at least 16. In an output symbol, ``data[pol][lane][0]`` is the
sample at the symbol point and ``data[pol][lane][1]`` the sample half a symbol later. Lane 0 is the
oldest symbol. ``phase`` and ``decision`` are zero, and of the flags only ``sat`` and ``low_power`` are
driven.

Symbol positions
----------------

Positions are kept in samples with 20 fraction bits, so one sample is ``ONE = 2^20``. The NCO adds a
symbol step of ``2*ONE + d`` per symbol, where ``d`` is the loop output, a signed integer limited to
``|d| <= STEP_LIMIT = 2^13`` (1/128 sample per symbol, about 3,900 ppm). The NCO holds ``pos``, the
position of the next symbol relative to the start of the next valid block, with ``0 <= pos < 2*ONE +
STEP_LIMIT``. It is reset to zero.

On a valid input block the NCO picks the symbol count ``n`` as the smallest of ``N0 - 1``, ``N0`` and
``N0 + 1`` (``N0 = ADC_PAR/2``) for which ``c(n) = pos + n*(2*ONE + d) - ADC_PAR*ONE`` is not negative,
and takes ``c(n)`` as the new ``pos``. The step limit guarantees that one of the three fits. Both
values use the ``d`` that the NCO holds in that cycle. Symbols ``0`` to ``n - 1`` of the block are then
placed at

* ``r(i) = pos + i*d`` for the symbol point, and
* ``q(i) = pos + (d >>> 1) + ONE + i*d`` for the point half a symbol later,

where ``pos`` is the value before the update and ``i`` runs over every lane. The position of symbol
``i`` is ``2i`` samples plus ``r(i)`` after an origin that lies 3 samples before the start of the block,
so the interpolator needs 3 samples of look-ahead and 4 samples of the previous valid block. We keep
these 4 samples (data, sat and low-power flags) as history across bubbles and update them only on
valid blocks. The history is reset to zero.

The extended window ``x[j]`` holds the 4 history samples at ``j = 0`` to ``3`` and the new block at
``j = 4`` to ``ADC_PAR + 3``, and reads as zero (flags clear) outside that range. For a point at ``r``
(either ``r(i)`` or ``q(i)``) the integer offset is ``o = floor(r / ONE)`` and the fraction is
``mu = (r >> 12) mod 256``. The four taps are ``x[2i + o + k]`` for ``k = 0`` to ``3``, and ``k = 1, 2``
are the main taps. The symbol-point offset lies in -1 to 2 and the half-symbol offset in 0 to 3, so each
tap is a 4-way choice per lane.

Interpolator
------------

The interpolator is the cubic convolution kernel with parameter -1/2 (Catmull-Rom) in Farrow form,
whose coefficients are halves of integers and need no rounding. With taps ``x0`` to ``x3`` of one ADC
lane:

* ``C0 = x1``
* ``C1 = x2 - x0``
* ``C2 = 2*x0 - 5*x1 + 4*x2 - x3``
* ``C3 = -x0 + 3*x1 - 3*x2 + x3``
* ``mu2 = (mu*mu) >> 8`` and ``mu3 = (mu2*mu) >> 8``
* ``S = C3*mu3 + C2*mu2 + C1*mu + C0*512``
* ``y = sat((S + 256) >>> 9)`` to -512 to 511

All shifts are arithmetic (floor). The ``sat`` flag of a symbol of one polarization is the OR of the
sat flags of that polarization's I and Q samples at the main taps of both points. The ``low_power``
flag is the OR of the low-power flags at the main taps of both points, and is the same for both
polarizations. Outer taps never set a flag.

Gardner detector
----------------

Each valid block gives an error ``E`` and a spread ``A``. For each polarization and each of I and Q, the
pair of symbols ``i - 1`` and ``i`` (``1 <= i <= n - 1``) contributes

* ``term = (b(i-1) * (a(i-1) - a(i)) + 128) >>> 8``,

where ``a`` is the symbol-point sample and ``b`` the half-symbol sample. A pair is left out when either
symbol has its sat flag set in that polarization. ``E`` is the sum of the terms and ``A`` the sum of
their magnitudes. The pair that straddles two blocks is not used. A positive ``E`` means that the
symbol points lie early, so the step must grow.

The term is rounded, not floored. A floor adds a bias of -1/2 to every term, -14 per block in the
reduced build, and with a carrier offset the detector's useful output shrinks while that bias stays.
At 7.68 GBd with a 2 GHz offset (0.26 Rs) and Es/N0 of 11 dB, or at 30.72 GBd with 8 GHz, the floored
detector walked the step to about -7,500 within 3,000 cycles on a channel without clock offset, so the
symbol clock slipped and the equalizer could not converge. Rounded, the step stays within its noise
around zero in the same runs.

Loop filter
-----------

The loop is a proportional and integral filter on ``E``. Let ``g = cfg.timing_gain``, ``m`` the rate
code (0 at full rate, 1 at /2, 2 at /4 and for the unused code 3), ``B = 2*log2(N0) + 5`` (17 at full
size, 11 reduced) and ``k`` the gain-target shift of the equalizer's update shifts, taken from
``cfg.agc_target`` in the same cycle. A tracking flag ``T`` selects the proportional gain. Then

* ``kp = clamp(B - g - m + k, 0, 31)`` while ``T`` is low and ``kp = clamp(B - g + k, 0, 31)`` while it
  is high,
* ``ki = clamp(B + 5 - 2*g + k, 0, 31)`` in every mode and state,
* ``prop = (E << 8) >>> kp`` and ``inc = (E << 8) >>> ki``,
* ``integ = clamp(integ + inc, -2^21, 2^21)`` in units of ``2^-8`` of ``d``,
* ``d = clamp((integ >>> 8) + prop, -STEP_LIMIT, STEP_LIMIT)``.

``B`` grows with the block size because both the detector gain and the phase moved per block scale with
``N0``, so a given ``timing_gain`` sets the same loop bandwidth per block in both builds. ``E`` goes with
the square of the amplitude, which the gain control holds at ``cfg.agc_target``, and ``k`` (0 at the
default target of 64, 1 from 77 and -1 below 54) takes that back out to within a factor of √2. At the default
gain of 6 the proportional path corrects about 1/40 of the phase error per block (measured on the model
at roll-off 0.2) and the integral path is close to critical damping. In model runs of the full-size
build at 0 and ±50 ppm from six starting phases, ``timing_locked`` rose 80 to 530 cycles after a cold
start, against a cold budget of 2,048 cycles.

The loop updates once per valid block. We design its acquisition in cycles: in the /2 and /4 modes a
valid block arrives every second or fourth cycle and still holds one block of symbols, so until the loop
tracks, the proportional gain is doubled per rate step. The phase pull-in, and with it the acquisition
time in cycles, is then about the same in every mode. The integral path keeps its full-rate gain per
block in every mode. It only has to learn the clock offset (±50 ppm is ±105 in units of ``d``). Scaled
with the rate it also integrates the detector noise of the faster phase loop. In a model run at /4 in the
reduced build (2.5 GHz offset, Es/N0 11 dB, no clock offset) it then held about +900 when the loop began
to track. The tracking loop could not pull that back, and the symbol clock slipped for the next
10,000 cycles. With the integral gain unscaled the same run tracked with a mean ``d`` within ±250.

Once the loop tracks, the proportional gain is the full-rate one in every mode, which gives the same
bandwidth per symbol as at full rate and a quarter (at /4) of it in cycles. The acquisition gain would
cost too much jitter there, because a lower-rate block carries the same detector noise as a full-rate
one. In the reduced build at 7.68 GBd with a 2.5 GHz offset and Es/N0 of 11 dB, the step ``d`` in lock
had an rms of about 2,000 with the rate-scaled gains, against about 500 at full rate. The equalizer then
raised false-lock alarms in lock, and the BER was 1.9e-3 against the model's 4.7e-4. With the full-rate
shifts in the same run (``timing_gain`` 4, which gives them at /4) the BER was 4.8e-4.

``T`` is a register. It is set in the cycle after one with ``timing_locked`` high, and cleared by reset,
cold start and warm start, so every acquisition, warm ones included, starts with the acquisition gain,
and the lock times are those of the rate-scaled loop. It is not cleared when the lock detector drops
``timing_locked``. In lock the detector's windows pass and fail now and then at low SNR, and if every
failure brought back the acquisition gain, the jitter it adds would keep the loop from settling. Loss of
signal is the supervisor's to act on, with a warm or cold start. The shift is taken from ``T`` in the
cycle in which an error enters the filter, so an error already in the filter keeps the gain it entered
with. ``d`` moves at the change only by the change of the proportional term. At full rate ``m`` is 0
and ``T`` changes nothing. ``T`` is not a port, but the checker sees it.

The unit testbench drives its source at amplitude 110, a component RMS of about 108, so its loop runs
at about 2.9 times the gain that the default target of 64 gives it at the top level. The lock times
under Results are those of that level. ``make measure-timing_recovery-gains`` runs the model of the
full-size build at the level of the target instead, with the clock at +50 and -50 ppm, six phases,
QPSK and BPSK sources, no noise, 5,000 cycles each. Per row of 12 runs:

======  ====  ============  ===============  ============  ================  ==================
Target  Gain  First lock,   Lock held from,  First lock,   Lock held from,   Symbols slipped
              full rate     full rate        /4            /4                per 2,000 cycles
======  ====  ============  ===============  ============  ================  ==================
54      6     113 to 337    1,873 to 3,025   81 to 2,321   4,273 to 4,977,   below 2
                                                           not in 4
64      6     113 to 497    849 to 1,873     81 to 1,681   3,345 to 4,273,   below 1
                                                           not in 4
76      6     113 to 785    593 to 1,009     81 to 1,073   2,225 to 3,121    below 1
64      5     113 to 369    not in 8         81 to 4,945,  not in 8          up to 4.4
                                             none in 1
89      5     113 to 369    not in 8         81 to 4,945,  not in 9          up to 4.4
                                             none in 1
64      7     113 to 497    337 to 4,945     81 to 721     977 to 2,513      below 1
76      7     145 to 497    4,017 to 4,721,  81 to 497     529 to 4,977,     below 1
                            not in 6                       not in 1
======  ====  ============  ===============  ============  ================  ==================

A first lock at 81 cycles is a chance pass of the detector before the loop has learned the clock.
With ``timing_gain`` 5 the proportional path cannot hold 50 ppm, so the symbol clock keeps slipping,
and with 7 the step in lock spreads up to 37 at target 76 (8 at the default), and the lock flag keeps
dropping. The register block therefore accepts ``timing_gain`` 6 only. With it the loop runs at 0.71
to 1.41 times its gain at target 64. At the slow end (target 54, and likewise 77) 4 of the 12 first
locks at /4 come after the 2,048 cycles of the timing state, where the supervisor starts again cold.
At the default target that happens in none of these runs.

Control
-------

The loop updates on a block whose error reaches the filter in a cycle with ``ctrl.timing_run`` high,
``ctrl.hold`` low, ``ctrl.cold_start`` low and ``ctrl.warm_start`` low. Otherwise the error is dropped and ``integ`` and ``d``
keep their values, so the NCO keeps running at the held step. In any cycle with ``ctrl.cold_start`` high
``integ``, ``d`` and the lock detector are cleared and loop updates already in the filter are dropped.
Cold start and hold never stop the datapath or the elastic buffer.

Rate change
-----------

A block that arrived before a change of ``cfg.rate`` or in the cycle of the change is dropped before
the detector and the elastic buffer, so pol_demux never sees a block of the old rate at the new cadence
and the loop takes no error from it. Interpolated blocks reach the detector and the buffer 9 cycles
after their input block. In the cycle in which ``cfg.rate`` differs from the cycle before, and in the 9
cycles after it, the interpolated block is discarded. Blocks that arrive after the cycle of the change
are kept. The cycle of the change is included because the rate adapter's output register still passes
one block of the old rate in that cycle. The
register that holds the rate of the cycle before is loaded with ``cfg.rate`` by reset, so a reset alone
never drops a block.

Two kinds of old data are left, and both come with the ``ctrl.cold_start`` that every rate change
brings. The block that leaves the buffer in the cycle of the change itself was made at the old rate. It
is a single block in the cold-start cycle, not a run of blocks at the wrong cadence. The
symbols that the buffer holds at the change (at most ``LANES - 1``) go out at the head of the first
block of the new rate, because the buffer keeps every symbol it accepted and in order. The rate adapter
drops its own blocks in flight, so that its output is low in the 13 cycles after the change (rate
adapter section, "Block assembly"), and in the chain no block arrives here in the 13 cycles that follow
the change.

Saved integrator and warm start
-------------------------------

A warm reacquisition starts the loop from the integrator of the last good lock, so the clock
offset need not be learned again. Two registers of the width of ``integ`` hold it, the snapshot
and the saved integrator, and both are cleared only by ``rst_n``.

================ =================================================================
Pulse            Effect at the end of its cycle
================ =================================================================
ctrl.snapshot    The snapshot register takes ``integ``
ctrl.promote     The saved integrator takes the snapshot register. With a snapshot
                 in the same cycle it takes the older snapshot, and the snapshot
                 register the new ``integ``.
ctrl.warm_start  ``integ`` takes the saved integrator and ``d`` takes
                 ``saved >>> 8``, its integral part alone. The lock detector is
                 cleared as on a cold start, and loop updates in the filter are
                 dropped.
ctrl.cold_start  As described above, the two registers are kept
================ =================================================================

A warm start loads the loop even while ``ctrl.hold`` is high, and the NCO then runs at the
loaded step until hold falls. The NCO position is not part of the saved state, because the
symbol phase after a fade is unknown. The supervisor never pulses ``warm_start`` and
``cold_start`` in the same cycle. If it did, the cold start would win.

Lock detector
-------------

The lock detector sums ``E`` and ``A`` over windows of ``W`` loop updates. At full size ``W`` is 32 at
full rate, 16 at /2 and 8 at /4 (``32 >> m``), so with a valid block every cycle, every second or every
fourth cycle a window spans the same 32 cycles in every mode, and the lock time in cycles stays the
same. A window must also hold at least 256 symbols, so ``W = max(32 >> m, 256 / N0)``. A window of 8
updates at full size holds 512 symbols (2,016 Gardner terms), while in the reduced build it would hold
only 64 and pass a locked window about half of the time. The reduced build therefore keeps ``W = 32``
in every mode, and its lock flag at /2 and /4 is set later in cycles but stays steady.

A window passes when ``|sum E| * 16 <= sum A``, which is a mean timing error of roughly a tenth of a
symbol or less at a roll-off of 0.2. ``control.timing_locked`` is set after two passing windows in a row
and cleared after two failing windows in a row, and otherwise keeps its value. The result of a window
is taken in the cycle after its ``W``-th update and shows on ``timing_locked`` one cycle later. Reset,
cold start and warm start clear the flag and the window, and count the previous window as failed. The
flag can therefore be set at the earliest ``2W`` updates after a cold or warm start, which is 64 cycles
of continuous input at full size in every mode.

The update counter is 5 bits wide. It returns to zero after update ``W``, and if ``cfg.rate`` changes in
mid-window so that the counter already lies past ``W - 1``, it counts on and wraps at 32. The supervisor
changes the rate only together with a cold start, which clears the counter, so this case can only
delay one window in a test.

Elastic buffer
--------------

The buffer carries ``fill`` symbols from earlier blocks, ``0 <= fill <= LANES - 1``. When the ``n``
symbols of a block arrive, the ``fill + n`` symbols in order (carried ones first) are considered. If
there are at least ``LANES``, the first ``LANES`` leave as one output block with ``out.valid`` high and
the rest are carried. Otherwise all are carried and no block leaves. In cycles without an arriving
block ``fill`` is kept and the output carries a bubble. The fill therefore never exceeds ``LANES - 1``,
and every symbol leaves exactly once and in order. Each output block carries ``out.tag``, which counts
valid output blocks from zero after reset and wraps at 256.

At nominal rate the buffer sends a bubble about once in ``LANES`` valid input cycles. A 50 ppm offset
moves one symbol every 312 cycles at full size, well inside the range.

Latency
-------

==========================================================  ==============  ============
path                                                        full size       reduced
==========================================================  ==============  ============
input block to its symbols at the buffer                    9 cycles        9 cycles
input block to output block (when it completes one)         10 cycles       10 cycles
input block to its error at the loop filter                 16 cycles       15 cycles
loop latency, input block to the first NCO step using it    20 cycles       19 cycles
==========================================================  ==============  ============

The detector adds its terms in a tree of two levels per stage, 4 stages for 256 terms at full size and
3 for 32 in the reduced build. After the error reaches the filter, ``prop`` and ``inc`` are
registered in the next cycle, ``integ`` one cycle later, ``d`` one cycle after that, and the NCO takes
the new step in the cycle after ``d``. The NCO count and position recursion is the only single-cycle
loop in the datapath.

Reset
-----

``rst_n`` clears the NCO position, the step, the loop filter, the lock detector, the tracking flag, the
history, the fill, the tag and every pipeline valid, so blocks in flight are dropped. ``out.valid`` is
low from the first cycle after ``rst_n`` is sampled low. A valid input block in the first cycle after
the release is taken like any other, and its symbols can leave no earlier than 10 cycles later.

There is one exception in the chain. The supervisor holds the default configuration (full rate) during
``rst_n`` and loads the committed one in the first cycle after the release, so with a committed rate
other than full rate ``cfg.rate`` changes in the second cycle after the release. That is a rate change
like any other, and the interpolated blocks of inputs taken in the first two cycles after the release
are dropped. A cold start follows in the chain, so nothing is lost that a unit would use.

Verification
------------

The unit has its own testbench (``dv/unit/timing_recovery``) with a bit-exact, cycle-exact NumPy model
of this section. The stimulus is RRC-shaped random QPSK of both polarizations with roll-off 0.2 at
2 samples per symbol (RRC at both ends), sampled with a fractional delay, a clock offset in ppm and
optional sinusoidal timing jitter, with Gaussian noise, quantized to 10 bits. Samples at the 10-bit
limits carry the sat flag. Every output sample, flag, tag and valid and ``timing_locked`` are compared
in every cycle. The symbol count of the design is checked against the model's, and after acquisition
the symbols placed must match the symbols sent within 1.5, so a lost or repeated symbol fails the test.
The checker bound to the unit asserts the fill bound, the tag sequence, symbol conservation through the
buffer, the range of the symbol count and the step, the lock flag after reset, cold start and warm
start, no interpolated block in the 10 cycles from a rate change, and valid low in reset. The loop output ``d`` is also compared with the model in every cycle.

=======================  =======================================================  ===============
test                     stimulus                                                 cycles
=======================  =======================================================  ===============
``ppm_zero``             0 ppm, fractional delay, noise                           see below
``ppm_plus``             +50 ppm, noise                                           see below
``ppm_minus``            -50 ppm, noise                                           see below
``jitter``               +30 ppm with sinusoidal jitter of 0.05 symbol            see below
``controls``             hold, cold start, loop stopped, low-power flags,         3,000
                         clipping
``reset_mid``            reset in mid-traffic, then traffic from the next cycle   3,000
``half_rate``            a valid block every second cycle, rate code 1            3,000
``warm_start``           +50 ppm, snapshot and promote in separate cycles and in  3,000
                         one, cold start, hold, two warm starts
``lock_time_full``       cold lock, fade under hold, symbol phase moved by 0.4    up to 3,000
                         symbol, warm start from the integrator saved in lock
``lock_time_half``       the same with a valid block every second cycle, /2       up to 4,600
``lock_time_quarter``    the same with a valid block every fourth cycle, /4       up to 4,600
``lock_time_quarter_``   the same at /4 with a carrier offset of 2.5 GHz at       up to 4,600
``offset``               7.68 GBd (0.326 turn per symbol)
``quarter_rate``         a valid block every fourth cycle, rate code 2            3,000
``rate_change``          full rate, /4, /2, full rate and /2 at their cadences,   1,940
                         a cold start with every change but the last
``tracking_gains``       noise of 20 rms per sample, lock at full rate and at     5,600
                         /4: the rms of ``d`` in lock at /4 below 1.5 times that
                         at full rate
``target_gains``         targets 45, 76, 77 and 90, each with gains 5 and 7, the   4,000
                         source amplitude scaled with the target, 500 cycles
                         from a cold start each, shifts checked against ``k``
=======================  =======================================================  ===============

The lock-time tests count cycles from the cold start and from the warm start to ``timing_locked`` and
hold them to the budgets of 2,048 and 384 cycles. On the reduced build, whose lock windows stay at 32
updates in every mode, the warm lock at /2 and /4 is held to the cold budget only.

The CI run (``make test-timing_recovery``) gives each of the first four tests 3,000 cycles, 43,100
cycles in all with the other tests, and takes about a minute and a half after the build. The long run
(``make test-timing_recovery-long``) gives them 25,000 each, 131,100 cycles in all, and takes about
seven minutes, so it stays out of CI. Both run the reduced build. The lock-time tests also run on the
full-size build outside CI (``make test-timing_recovery-lock-full``).

Results
-------

=======================================  =============================================================
run                                      result
=======================================  =============================================================
``make test-timing_recovery``            16 of 16 tests pass, 43,100 cycles, every output block exact
``make test-timing_recovery-long``       16 of 16 tests pass, 131,100 cycles, every output block exact
``make test-timing_recovery-lock-full``  4 of 4 tests pass, every output block exact
lint, both builds                        clean in the unit's own files
=======================================  =============================================================

=============  ========================  ========================  ========================
build          mode                      cold lock (cycles)        warm lock (cycles)
=============  ========================  ========================  ========================
reduced        full rate                 304                       194
reduced        /2                        208                       194
reduced        /4                        398                       514
reduced        /4, 2.5 GHz carrier       270                       258
full size      full rate                 273                       130
full size      /2                        369                       162
full size      /4                        175                       66
full size      /4, 2.5 GHz carrier       79                        66
=============  ========================  ========================  ========================

The budgets are 2,048 cycles for a cold and 384 for a warm timing lock, in every mode.

Synthesis and timing of the unit have not been run in this round. The fill bound and the order of
symbols through the buffer are also proved formally.

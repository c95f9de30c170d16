Polarization demultiplexer (scv_pol_demux)
==========================================

The polarization demultiplexer takes the T/2 sample pairs of both polarizations from timing recovery
and returns one equalized symbol per polarization and symbol. It is a 2x2 butterfly of four complex
9-tap T/2-spaced FIR filters whose taps adapt by CMA during acquisition and by decision-directed LMS
during tracking. Gradients are averaged over fixed periods of 8 cycles, so that the loop runs at
the same speed in cycles in every rate mode. The compensator, the matrix update with long and short
coefficients, and the three-multiplier products follow chapter 5 and appendix A.5 of
"Hardwareeffiziente Echtzeit-Signalverarbeitung für synchronen QPSK-Empfang".

Ports
-----

=========== ============================== ========================================================
Port        Type                           Use
=========== ============================== ========================================================
clk, rst_n  logic                          Core clock, synchronous active-low reset
in          scv_sym_if.sink (SPS = 2)      T/2 sample pairs, flags, tag
out         scv_sym_if.source (SPS = 1)    Equalized symbols, flags, tag of the producing input
dd_err      scv_dd_err_if.sink             Decision-directed error from the cpe
control     scv_ctrl_if.pol_demux          Configuration and loop control, ``cma_converged``
=========== ============================== ========================================================

``LANES`` is 65 in the full build and 9 in the reduced build. ``GRAD_LANES`` (G) is the number of
gradient lanes per cycle. It defaults to 8 when ``LANES`` is 33 or more and to 2 otherwise, because
4G lanes must fit in one block for the /4 cadence. The ``phase`` and ``decision`` fields of ``out``
are driven to zero.

From ``control`` the unit reads ``cfg``, ``ctrl``, ``frame_locked``, ``pilot_event`` and
``pilot_error``, and it drives ``cma_converged``, ``eq_singular``, ``eq_false_lock`` and
``eq_center_tap``. ``eq_center_tap[p][q]`` is the short center tap w_pq[4] (p the output, q the input
polarization, 12 bits per part), so the readout shows all four taps of one cycle together.

Formats
-------

================================ ======== ====================================================
Quantity                         Bits     Format
================================ ======== ====================================================
input sample component a, b      10       signed integer
output symbol component          10       signed integer, saturated at -512 and +511
short tap (filter)               12       signed, 9 fractional bits (1.0 = 512)
long tap (update)                18       signed, 15 fractional bits (1.0 = 32768)
tap coefficient sums             13       c + d and d - c of the short tap c + jd
error e (CMA and DD)             10       signed, output symbol units
gradient accumulator             28       signed integer, exact
period statistics                28       integer, exact
detector window sums             32       integer, exact
detector verdict arithmetic      36       signed integer, exact
pilot counts per window          9        unsigned
================================ ======== ====================================================

The short tap is ``sat12(floor((long + 32) / 64))``. The CMA radius is R2 = 65536, so a converged
output sits on a circle of radius 256, which is the decision radius of the cpe.

Filter
------

We number the symbols of the stream in arrival order over valid blocks, and T/2 sample 2n is the
on-time sample of symbol n, 2n + 1 the sample after it. Output symbol n of polarization p is

   y_p(n) = sat10( floor( (S_p(n) + 256) / 512 ) ),  S_p(n) = Σ_q Σ_{i=0..8} w_pq[i] · z_q(2n - 4 + i)

with the short taps w and X = 0, Y = 1 for p and q. Tap 4 is the center. Every complex product
w · z with w = c + jd and z = a + jb is formed as k1 = c(a + b), k2 = a(d - c), k3 = b(c + d),
Re = k1 - k3, Im = k1 + k2 (appendix A.5). The data sum a + b is formed once per sample and the
coefficient sums once per tap for all lanes. All products and sums are exact up to the rounding
of S, so the result equals the plain complex sum.

The window of symbol n reaches two symbols ahead (sample 2n + 4), so the output block lags the input
block by two symbols. Output lane j of the block produced by input block t is symbol S(t) + j - 2,
where S(t) is the number of lane 0 of block t. A history of the last 4 symbols (8 samples per
polarization) is kept across valid blocks. After reset the history holds zeros, so lanes 0 and 1 of
the first output block are formed partly from zero samples.

The flags of output symbol n follow the main taps: ``sat`` and ``low_power`` are the OR over both
polarizations of the input flags of symbols n - 1 and n (samples 2n - 1, 2n, 2n + 1). ``burst`` is
set when any symbol of the reach, n - 3 to n + 2, is a burst symbol, which is a symbol with ``sat``
on one polarization while the other polarization has ``sat`` on the same symbol or on the one before
or after it. The last output lane of a block is formed before the symbol after n + 2 has arrived, so
there that missing symbol counts as saturated and a clip on either polarization of n + 2 marks the
output. The other flag bits are zero, and both polarizations carry the same flags. Besides the
sample history we keep the ``sat`` flags of the two symbols before it (n - 3 of lane 0 and its
earlier neighbour).

``burst`` is kept apart from ``sat`` so that the units further on can tell a clipped symbol from
one that only lies in the filter's reach of a clip. Today both are treated alike there. The cpe
takes both out of its averages and holds its last clean estimate across a window without a clean
symbol, the demapper erases both, and our own gradients and statistics skip both.

The burst rule is there because a full-scale burst puts clipped samples into the outer taps of the
symbols next to it, with a weight that is small but a sample far above the normal level. For
example, with a burst starting at symbol b, symbol b - 1 takes clipped samples into taps 6 to 8 and
symbol b - 2 into tap 8, and neither is flagged by the main taps. The neighbours in the rule are
there for the edges of a burst. In the channel model a burst with a one-symbol edge often clips X a
symbol before Y, and a rule that took only symbols clipped on both would leave b - 2 unmarked when
symbol b clips on X alone.

The reach runs one symbol further after a burst than before it. The samples just after the last
clipped one still carry the burst's falling edge through the front-end low-pass. They are not
clipped, but for about three samples they differ from the burst-free signal by two to three times
its rms. A symbol carries ``sat`` when an ADC sample at the main taps of either of its points is
clipped, and the main taps of point 2b + 1 share a sample with those of point 2b + 2. So when b is
the last flagged symbol, the last clip lies at the earlier main tap of point 2b + 1 at the latest,
less than two ADC samples before point 2b + 2, and output b + 3 takes point 2b + 2 and the three
after it into taps 0 to 3. Before a burst, with a the first flagged symbol, the first clip lies
after the main taps of point 2a - 1, more than two ADC samples after point 2a - 2, which is all
that output a - 3 reaches, in tap 8. With the reach of n - 2 to n + 2,
``make test-top-slips-bursts`` (64 bursts, 14 dB) left one wrong symbol three outputs after a burst
once the frame unit carried the burst bit, and the reach of n - 3 to n + 2 removes it.

At the ADC loading of the clipping analysis a burst drives all four lanes into clipping, while
isolated clips come lane by lane and nothing before us mixes X and Y, so a symbol flagged on both
polarizations is rare for isolated clips. With q the probability of ``sat``
on one polarization of a symbol, the main taps flag 1 - (1 - q)^4 of the symbols. A symbol is a
burst symbol with probability at most 5·q², so the reach marks at most 30·q² more, and the last lane
adds at most 2·q/``LANES``. At 6e-5 clips per ADC sample, q is about 3.6e-4 at full rate and about
4.7e-3 at 7.68 GBd (from the 4.6% that an OR over every tap would erase). The main taps then flag
0.14% and 1.9% of the symbols, and in the full build the burst rule adds at most 1.5e-5 and 8e-4, so
the OR over the whole reach (0.4% and 4.6%) stays far off.

Latency
-------

``out`` is valid exactly ``PD_LAT`` = 10 cycles after ``in`` is valid, whatever the bubbles, and
carries the tag of that input block. The filter of a block whose valid is in cycle c uses the short
taps rounded from the long taps that were held in cycle c - 1.

=========== ==============================================================
Cycle       Stage
=========== ==============================================================
c           input block and history captured, data sums
c + 1       products (one multiply)
c + 2 to 6  five adder-tree levels (18 products per sum)
c + 7       Re and Im
c + 8       round and saturate
c + 9       output register, ``out.valid`` in cycle c + 10
=========== ==============================================================

Gradient lanes and cadence
--------------------------

Let F be 1, 2 or 4 for ``cfg.rate`` full, /2 and /4. Each valid block contributes F·G gradient
lanes, slot m = 0 to F·G - 1 taking lane ``floor(m · LANES / (F·G))``, in F groups of G slots.
Group g is handled in the g-th cycle after the block, so G lanes are taken per cycle in every
cadence. A valid block that arrives before the groups of the previous one are done cuts that block
short. The rate adapter does this only in the blocks that follow a rate change, and a checker
asserts the cadence outside them.

The tap-input windows of the gradient lanes are kept in a 64-word buffer (``scv_ram_1r1w``), one
word per group, at address ``(tag·F + g) mod 64``. A word holds the G windows, the saturation flag
of each symbol, the tag, F and g. Group g of the input block in cycle c is written in cycle
c + 1 + g. A second buffer with the same addresses keeps the G output symbols of the group, written
when the output-side group is issued.

Error and gradient
------------------

The gradient term of one symbol is e_p · conj(z_q(2n - 4 + i)) for every filter pq and tap i. Terms
of skipped symbols (``sat`` or ``burst`` on the output symbol) are zero in every gradient and
statistic, and DD terms whose ``err_valid`` is low are zero for that polarization.

CMA (``ctrl.eq_dd`` low). The error is formed from the output symbol y of the gradient lane as
e = sat10(floor((y · (R2 - \|y\|²) + 2^16) / 2^17)). Output group g of the block shown in cycle o is
issued in cycle o + g.

DD (``ctrl.eq_dd`` high). The cpe error is e = d - y, where d is the decision rotated back into the
output frame. Error lane j of the cpe block with tag t belongs to our output symbol (t, j - 8) for
j >= 8 and to (t - 1, LANES - 8 + j) for j < 8. We therefore hold the errors of the lanes below
LANES - 8 of block t until the cpe block t + 1 arrives, which brings the rest. Then, if its tag is
exactly t + 1, the errors of block t are complete and group g is issued in the g-th cycle after
that arrival. Otherwise the held errors are dropped. Pairing is by tag and lane only, never by
cycle count.

In every issue cycle the buffer address is that of the CMA slot (``eq_dd`` low) or the DD slot
(``eq_dd`` high), and only that slot makes gradient terms. The buffer is read 4 cycles after issue,
and the terms of a slot issued in cycle i enter the accumulator in cycle i + 11.

A word of group g of block t is overwritten by block t + 64/F. With blocks no closer than F cycles,
pairing is exact for a return latency of up to 45 cycles from our output to the cpe error block
(the budget is ``FE_LAT`` + ``CPE_ERR_LAT`` = 32).

Update
------

A free-running 3-bit period counter starts at 0 after reset, seeding or a warm start. At the end of
each cycle in which it is 7, the accumulated sums A (including that cycle's terms) are dumped and the
accumulators restart. With s equal to the CMA shift s_CMA (CMA) or the DD shift s_DD (DD) below,
sampled with ``ctrl.eq_dd`` in that cycle, the long taps become

   w_long = sat18( w_long + floor((A + 2^(s-1)) / 2^s) )    (A itself for s = 0)

two cycles after the dump, if ``ctrl.eq_run`` was high and ``ctrl.hold`` low in the dump cycle and
``ctrl.hold`` is still low in the cycle that writes the taps. The long taps therefore never change at
the end of a cycle in which ``ctrl.hold`` is high, even for an update that was on its way when the hold
came. In CMA the Y row is replaced in the same cycle by the time-reversed conjugate orthogonal
complement of the new X row, with each component saturated:

   w_yx[i] = -conj(w_xy[8 - i]),   w_yy[i] = conj(w_xx[8 - i])

In DD the four filters adapt freely, so that PDL can be equalized. The short taps follow the long
taps one cycle later and the coefficient sums one cycle after that. The update latency is therefore
4 cycles from the dump cycle x to the first input block filtered with the new taps (valid in cycle
x + 4). A CMA term from group g of the input block in cycle c enters the accumulator in cycle
c + 21 + g, so it reaches the filter at the latest with the block in cycle c + 32 + g. A DD term
from a cpe block that completes its output block in cycle r enters the accumulator in cycle
r + 12 + g and reaches the filter at the latest with the block in cycle r + 23 + g.

In the model, the defaults ``cma_step`` = 8 and ``dd_step`` = 9 give CMA convergence in about 1,000
cycles in the full build (G = 8). The reduced build takes four times as many cycles at the same
steps.

Update shifts. Our input is held at an RMS of ``cfg.agc_target`` (T) per component, the CMA and DD
errors are in output units, and the taps settle at about 1/T, so both loop gains go with T²·2^-s.
We therefore add k = round(log2(T² / 64²)) to each step and use

   s_CMA = min(15, max(0, ``cfg.cma_step`` + k)),   s_DD = min(15, max(0, ``cfg.dd_step`` + k))

The BPSK square-law term is part of the CMA error, so s_CMA normalizes it too. Timing recovery
adds the same k to its loop shifts.

k is 0 at the default target and ranges from -12 to 4. A tie cannot occur, because it would need
T⁴ to be an odd power of two. Target 0 counts as 1. k is taken from these bounds, each the first
target of its value:

====== ===== ===== ===== ===== ===== ===== ==== ==== ==== ==== ==== === === === === ===
Target 0     2     3     4     5     7     10   14   20   27   39   54  77  108 153 216
k      -12   -10   -9    -8    -7    -6    -5   -4   -3   -2   -1   0   1   2   3   4
====== ===== ===== ===== ===== ===== ===== ==== ==== ==== ==== ==== === === === === ===

For example, target 89 with ``dd_step`` = 8 gives s_DD = 9 and a loop gain of (89/64)²·2^(9-9) =
1.93 times the default, where the plain shift of 8 gave 3.87 times. The rounding leaves each gain
within a factor of √2 of its value at target 64 for the same step. The factor r = (T/64)²·2^-k is
lowest just above a bound and highest just below one:

====== ===== ===== ===== ===== ===== ===== =====
Target 45    53    54    64    76    77    90
k      -1    -1    0     0     0     1     1
r      0.99  1.37  0.71  1.00  1.41  0.72  0.99
====== ===== ===== ===== ===== ===== ===== =====

The shifts are formed from the configuration registers in the cycle of the dump, outside the
gradient path, so the update
latency does not change.

The DD loop is a delayed loop. A tap change first reaches the accumulator about 57 cycles after it
is written at full rate (filter, the cpe return of 32 cycles, pairing, issue). At 7.68 GBd the blocks
come every fourth cycle, so the filter waits for the next block, the pairing waits 4 cycles for the
next cpe block and the groups are issued over 4 cycles, which adds 3 to 9 cycles. That is about 7
periods against 8, and the gain at which the loop starts to ring falls with the delay. We checked
this in the bit-exact model (full build, static 3 dB PDL, 30 dB, errors returned as the unit
testbench returns them), with the gain given as a multiple of the unit tests' gain (amplitude 100
at the default steps):

============ ==================== ==================== ====================
Gain         Full rate            /2                   /4
============ ==================== ==================== ====================
2.2          -27.7 dB             -27.7 dB             -27.4 dB
2.4          -26.8 dB             -25.9 dB             -21.7 dB
2.6          -16.6 dB             -14.3 dB             -12.0 dB
============ ==================== ==================== ====================

The table gives the DD error power against the radius squared in the last 300 cycles of 2,400 after
DD starts. At 2.4 times the loop still settles at full rate and is slower at /2 and /4, and at 2.6
times it rings in every cadence, worst at /4. This is why the 7.68 GBd mode fails first when the gain
is raised. The model's level is not the top level's, so only the ratios carry over. At the top level
``DD_STEP`` 8 at target 64 (twice the default) ran clean at 7.68 GBd and four times the default did
not, in the runs that the verification plan lists for the loop settings.

The unit tests' amplitude of 100 is a component RMS of 69, so their gain is 1.16 times that of
target 64. The register block accepts ``dd_step`` 8 to 10. At 8 and target 76 the DD loop runs at
2.83 times the default, which is 2.43 times the unit tests' gain and still settles in the table
above, and at 10 and target 54 it runs at 0.35 times.

The CMA loop delay is only about 25 cycles (3 periods), but the CMA state gives each start matrix
only 1,024 cycles. ``make measure-pol_demux-gains`` runs the model of the full build (G = 8) from
a cold start with entry 0 on a clean link (40 dB, random unitary Jones matrix, carrier offsets of
0.41, -0.3, 0.2 and -0.41 rad per symbol at full rate, scaled with the rate) and counts the cycles to
the first ``cma_converged``, four starts per row. The gain is that of the setting against the
default step at target 64:

====== ========= ====== ================== ================== ==============================
Target CMA_STEP  Gain   DP-QPSK (full, /4) DP-BPSK (full,     DP-BPSK, share of later
                                           /2, /4)            cycles with the flag high
====== ========= ====== ================== ================== ==============================
54     8         0.71   386 to 1,202       386 to 990         1.00
64     8         1.00   306 to 850         314 to 742         1.00
76     8         1.41   266 to 706         266 to 566         0.90 to 1.00
64     7         2.00   242 to 618         266 to 898         0.18 to 0.57
76     7         2.82   210 to 482         674 to 1,914, or   0.00 to 0.56
                                           none (2 of 12)
====== ========= ====== ================== ================== ==============================

In DP-BPSK the loop with its square-law term is already noisy at 2 times, where the flag falls
again soon after it first rises, and at 2.8 times most starts miss the CMA state's budget. Two of
the eight DP-QPSK starts at 0.71 times miss it too, and the supervisor moves on to the next start
matrix. Each step of ``cma_step`` is a factor of two, so only ``cma_step`` = 8 keeps CMA
between 0.71 and 1.41 times at every legal target, and the register block accepts no other value.

Control
-------

================================= ==============================================================
Signal                            Effect
================================= ==============================================================
``ctrl.eq_run``                   Enables adaptation; low skips every update
``ctrl.hold``                     Freezes the long taps and clears the detector windows; the
                                  filter runs
``ctrl.eq_dd``                    Selects DD (high) or CMA (low) for gradients and step
``ctrl.cold_start``,              While high, the long taps are loaded with start matrix
``ctrl.eq_reseed``                ``ctrl.eq_seed`` in the center taps and zero elsewhere
``ctrl.warm_start``               The long taps are loaded from the saved copy
``ctrl.snapshot``                 The snapshot register takes the long taps of this cycle
``ctrl.promote``                  The saved copy takes the snapshot register
``cfg.rate``                      F for the gradient lanes; a change must come with a cold start
``cfg.cma_step``                  CMA update shift s_CMA, together with ``cfg.agc_target``
``cfg.dd_step``                   DD update shift s_DD, together with ``cfg.agc_target``
``cfg.modulation``                BPSK adds the square-law term and the gate to CMA; a change
                                  must come with a cold start
``cfg.bpsk_gate``                 Lowest square-law correlation that lets ``cma_converged`` rise
                                  in BPSK
================================= ==============================================================

Seeding (``cold_start`` or ``eq_reseed``) and ``warm_start`` both restart the short-term state: the
period counter, the gradient and statistics accumulators, every gradient term in flight, the
convergence count, the detector windows and counts, and both detector flags. They differ only in
where the long taps come from. If ``warm_start`` meets a seeding pulse, the seed wins.

``cma_converged``, ``eq_singular`` and ``eq_false_lock`` are driven straight from registers. In the
cycle of any of these pulses they still show their values from before it, and from the next cycle
on they read low until they are set again. The supervisor ignores our status in the cycle of its own
pulse, as its section states. Without that rule it would take the old ``cma_converged`` as the new
matrix converging, or the old flag as a second fault, and re-seed twice for one fault.

Saved taps
----------

The unit keeps two copies of the 36 long taps next to the live ones. ``ctrl.snapshot`` copies the
long taps shown in its cycle into the snapshot register, so an update written at the end of that
cycle is not in the snapshot. ``ctrl.promote`` copies the snapshot register into the saved copy. When
both pulse in one cycle, the saved copy takes the older snapshot and the snapshot register the new
taps. ``ctrl.warm_start`` loads the live long taps from the saved copy, and the short taps and
coefficient sums follow one and two cycles later, as after any update. ``cold_start`` and
``eq_reseed`` leave both copies alone. Only ``rst_n`` clears them, to start matrix 0. ``saved_age``
is not used here, because taps do not drift with time the way a frequency does.

Start matrices
--------------

The list holds 16 start matrices, indexed by the 4-bit ``ctrl.eq_seed``. Every one satisfies the CMA
constraint, so its Y row is (-conj(xy), conj(xx)) of its X row and the matrix is unitary up to
rounding. The X row picks an input polarization state, which we place on the Poincaré sphere by its
Stokes vector. Because the Y output takes the orthogonal state, a start matrix and its
polarization-swapped twin are the same start for CMA, so what matters is the axis through each point
rather than the point. The list is built as follows:

- Entries 0 to 3 are the regular tetrahedron of the first release (0 at the pole s1 = 1, 1 to 3 at
  s1 = -1/3 and 120 degrees apart). The axes of any regular tetrahedron are 70.5 degrees apart, the
  most that four axes can be.
- Entries 4 to 7, 8 to 11 and 12 to 15 are the same tetrahedron under three rotations chosen by a
  numerical search to keep all 16 axes apart. Any two of the 16 axes are at least 23 degrees apart,
  and any four entries that follow each other in the list (with wrap-around from 15 to 0) at least 46
  degrees.

A cold attempt tries four consecutive entries, so it always starts from well-spread states, and the
next cold attempt continues with four states it has not tried. The X row is given in long units
(1.0 = 32768), with xx real:

===== ======== ================= ===== ======== =================
Entry xx       xy                Entry xx       xy
===== ======== ================= ===== ======== =================
0     32768    0                 8     14104    -3473 - j29373
1     18919    26755             9     24300    -19549 + j10055
2     18919    -13377 + j23171   10    18500    19424 + j18819
3     18919    -13377 - j23171   11    31871    5166 - j5592
4     29797    -8649 + j10538    12    31050    -9909 + j3386
5     21148    23226 + j9330     13    13150    -21750 - j20682
6     8680     -31552 - j1705    14    26244    16101 - j11215
7     27148    1487 - j18290     15    17938    9541 + j25709
===== ======== ================= ===== ======== =================

Reset loads entry 0.

Statistics
----------

Over the same 8-cycle periods we sum, from the output side of every gradient lane that is not
skipped: the dispersion \|R2 - \|y_x\|²\| of the X output and its count N, the powers
P_x = Σ\|y_x\|² and P_y = Σ\|y_y\|², and the output cross-correlation C = Σ y_x·conj(y_y). These
sums are taken in CMA and in DD. From the DD slots only we sum the correlator K_pq = Σ y_p·conj(d_q)
with d = y + e (equation 5.10), over the symbols whose errors are valid on both p and q, and the
decision-error power E = Σ_p \|e_p\|² over the symbols whose error on p is valid. The center-tap
determinant D = w_xx[4]w_yy[4] - w_xy[4]w_yx[4] and the norm S = Σ\|w_pq[4]\|² of the short center
taps are formed every cycle. D and S of cycle t come from the long taps shown in cycle t - 5.

The convergence count reaches 16 when, for 16 consecutive periods, N > 0 and the dispersion sum is
below N·R2/2 (mean dispersion under half the radius squared). One failing period clears the count,
and so do seeding and a warm start. ``control.cma_converged`` is a register that takes the count at
16 (and in BPSK the open gate below) and is cleared by a restart pulse, so it follows the count by
one cycle. Only the X output counts, because in CMA the constrained Y row has
the same gain as X and cannot equalize PDL, so with 3 dB PDL the Y output sits about 3 dB off the
radius until DD takes over.

Singularity and false-lock detection
------------------------------------

Both detectors judge windows of 16 periods (128 cycles, 256 gradient symbols in the reduced build and
1,024 in the full build) and raise their flag when two windows in a row show the fault. The flags
are the supervisor's cue to re-seed, and they stay high until the next seeding, warm start or reset.

*Singularity* is both outputs converging on one source. It shows in two ways. When the center taps
carry the signal, the normalized determinant 2\|D\|/S falls towards 0 (it is 1 for a unitary
matrix, 0.94 for a matrix that equalizes 3 dB of PDL, and exactly 1 under the CMA constraint). When
both outputs carry one symbol stream, their cross-correlation \|C\|/((P_x + P_y)/2) rises towards 1.
For independent sources it stays near 0, and 3 dB of PDL left in the outputs bounds it by 1/3. A
window shows singularity if

- 8·mag(D) < S in every one of its 16 period samples (2\|D\|/S below 1/4), or
- 4·mag(C_w) > P_w, with C_w and P_w = Σ(P_x + P_y) the window sums (\|C\| above half the mean
  power).

mag(v) = max(\|Re v\|, \|Im v\|) + floor(min(\|Re v\|, \|Im v\|) / 2) stands in for the magnitude.
It is never below it and at most 11.8% above, which only makes both tests a little more cautious.

*Symmetric false lock* (chapter 5.7 of the reference, its figure on the suboptimal lock) is a matrix
that leaves crosstalk in both outputs arranged so symmetrically that the averaged correlation matrix
⟨K⟩ cannot be told from that of a good setting. The update then stops at that point. A 45-degree real
rotation of the two QPSK signals is the textbook case: each output component is (a_1 ± a_2)/√2, the
decisions of the two outputs are uncorrelated with the other stream, and ⟨K⟩ is exactly a multiple of
the identity. The decisions are wrong much of the time, so the error power gives the case away. With
K_w, E_w and the trace T = Re K_w,xx + Re K_w,yy summed over the window, a window shows false lock if
K_w is near a multiple of the identity,

   4·(\|K_xy\|₁ + \|K_yx\|₁ + \|Re K_xx - Re K_yy\| + \|Im K_xx\| + \|Im K_yy\|) < T,

with \|v\|₁ = \|Re v\| + \|Im v\|, and at the same time one of these holds:

- 4·E_w > T, a mean decision-error power above a quarter of the decision power. At the 45-degree
  lock it is about 0.8 of it without noise and 0.5 at 10.5 dB, and at the SNR of BER 10^-3 in a
  good lock about 0.09.
- The pilot error ratio is high: the window saw at least 8 pilot events and more than a quarter of
  them were errors. A pilot event counts once per polarization and cycle in which ``pilot_event``
  and ``frame_locked`` are high, and an error likewise with ``pilot_error``.

The error-power branch is the one that acts during acquisition, because a false lock keeps the frame
unit from locking (at the 45-degree lock only about 56% of the decisions are right). The pilot branch
can only pass in frame lock, for a lock that has drifted into heavy crosstalk. The flag then stays
high until the supervisor restarts the equalizer, and it is up to the supervisor to act on it in
that state.

Without DD slots K_w and T are zero, so the false-lock test cannot pass in CMA.

Windows and timing. After seeding, a warm start, reset or the end of a hold, the first window opens
with the next period dump. Window sums are taken from the registered period sums in the cycle after
each dump, and the 16th such cycle closes the window. The determinant test of such a cycle t uses D
and S of cycle t - 3, which come from the long taps shown in cycle t - 8. The pilot counts cover
every cycle from the one after the previous close up to and including the closing cycle. The verdict
of a window is reached 7 cycles after it closes, and a flag rises in the cycle after the second
verdict in a row, 8 cycles after the second window closes. No flag can rise within 256 cycles of a
restart, and a checker asserts this. A fault that is present from the start of a window is flagged
264 cycles later, and one that begins inside a window within 392 cycles, well inside the 1,024
cycles that the acquisition budget gives each start matrix. While ``ctrl.hold`` is
high the window sums, the pilot counts, the window position and the counts of faulty windows are held
at zero, and a flag that is already high stays high.

A window holds at most 1,024 gradient symbols (the full build), and no symbol adds more than 2^20 to
any sum, so every window sum stays within 2^30 in magnitude and the 32-bit sums are exact. The
largest verdict term, four times the off-identity total, stays below 2^35, so 36 bits hold every
step of the verdict. A verdict takes six pipeline stages with one add or compare each. With 40-bit
verdict arithmetic the reduced build missed the clock by 3 ps in the synthesis estimate, and at 36
bits the unit meets it with 30 ps to spare.

Corner cases:

- ⟨K⟩ exactly equal to a multiple of the identity with correct decisions (a good lock) passes the
  near-identity test but not the error tests, so it is not flagged.
- A window in which every gradient lane is skipped has zero sums. Neither test passes on zeros,
  because both compare with a strict inequality against a sum that is then zero.
- All center taps near zero, with the signal on the outer taps, gives small D and S together. The
  strict test 8·mag(D) < S then fails when both are zero, and the cross-correlation test still
  covers that case.
- A DD loop that has not settled (for example with steps far too large for the input level) can
  show ⟨K⟩ near the identity with a high error power. It is flagged like a false lock, which is
  what we want, because such a loop does not deliver usable decisions either.

DP-BPSK
-------

CMA alone cannot separate two BPSK sources. With real symbols s1 and s2, an output
y = e^(jφ)·(cos θ·s1 ± j·sin θ·s2) has a constant modulus for every θ, so CMA stops anywhere on
this family of quadrature mixes, and only θ = 0 and θ = 90 degrees are separated. At the
quadrature 45-degree state (s1 ± j·s2)/√2 the square y² = ±j·s1·s2 carries no carrier line, so the
frequency search and the cpe both fail. The CMA cost does not even stay neutral along the family,
because residual ISI and PDL make a separated BPSK output fluctuate more in modulus than a mix of
two sources, so CMA drifts towards the quadrature state. In BPSK mode (``cfg.modulation`` = BPSK)
we therefore add a square-law term to the X error that turns the matrix along the family towards a
separated state, and ``cma_converged`` stays low until a normalized square-law correlation shows
the separation on both outputs.

Statistic. For symbol k of an output and its successor we form t_k = y_(k+1)·conj(y_k), so that
t_k² = y_(k+1)²·conj(y_k²). A residual carrier offset ω turns every t_k by the same ω, so

   M = ⟨t_k²⟩,  Q = ⟨\|y_k\|⁴⟩,  ρ = \|M\| / Q

does not depend on the offset. On the family above ρ = cos²(2θ). It is 1 for a separated output, 0
at the quadrature 45-degree state, and 1/(1 + sin²(2θ)) for a real rotation by θ (0.5 at 45
degrees). A real rotation never passes, because it fails the dispersion test (\|y\|² is 0 or twice
the radius at 45 degrees).

Error term. The gradient of \|M\|²/Q² through y_k (the part through y_(k+1) has the same mean) is
the error

   e_B = 2^g·( conj(m)·y_(k+1)²·conj(y_k) - h·\|y_k\|²·y_k ),  h = \|m\|² / q

with m and q the leaky averages of M and Q, both scaled so that 1.0 is the CMA radius at the
nominal term count. The second part removes the radial pull of the first, up to the rounding of
h, whatever the gain, the term count or the noise, because \|M\|²/Q² does not change with the output scale.
Without it the first part grows with the sixth power of the gain and wins over CMA. Near the
quadrature state \|m\| falls like the square of the distance, so the plain gradient would leave it
at a rate that falls with the cube of the distance, too slowly for the budget and slower than CMA
drifts back. The gain 2^g, with g the power of two that brings the larger part of m to 256 or
above (at most 2^5), undoes most of that, so the pull depends on the direction of m and stays
within a factor of two of the plain gradient at a separated state. The X error in BPSK is
e_x = sat10(e_CMA,x + e_B). The Y error stays the CMA error, because the Y row is replaced by the
orthogonal complement of the X row after every CMA update anyway.

Fixed point. Rounding is round(v / 2^n) = floor((v + 2^(n-1)) / 2^n), as elsewhere in the unit.
L = log2(8·G) is 4 in the reduced build and 6 in the full build (G must be a power of two).

================================ ======== ======================================================
Quantity                         Bits     Definition
================================ ======== ======================================================
t' (per lane and output)         13       round(y_(k+1)·conj(y_k) / 2^8), 1.0 = 256
s' (X only)                      13       round(conj(m_g)·y_(k+1) / 2^8)
v = t'²                          26       exact
p' (per lane and output)         12       round(\|y_k\|² / 2^8), 1.0 = 256
q = p'²                          23       exact
r (X only)                       27       round(h_g·y_k / 2^8)·p'
e_B                              22       floor((s'·t' - r + 2^9) / 2^10)
period sums M_p (re, im), Q_p    32, 30   sums of v and q over the period, exact
leaky averages A_M, A_Q          33       A ← A + floor((S - A) / 8), S the period sum of X
m                                10       sat10(round(A_M / 2^(8 + L))) per part
q                                30       round(A_Q / 2^(8 + L))
h                                12       see below, saturated at 4,095
g                                3        min(5, max(0, 8 - b)), b the position of the leading one
                                          of \|m_re\| OR \|m_im\| (5 when m = 0)
m_g, h_g                         10, 12   m·2^g and h·2^g (h_g saturated at 4,095)
================================ ======== ======================================================

h is \|m\|²/q in units of 1/256, formed without a divide. With e the position of the leading one
of q, the mantissa n = floor(q·2^(8 - e)) lies in 256 to 511, and a 64-entry table holds
R(i) = round(2^17 / (258 + 4i)) for the bins i = floor((n - 256) / 4). Then
h = floor((round((m_re² + m_im²) / 2^8)·R(i) + 2^e) / 2^(e + 1)), and h = 0 when q = 0. The table
error is below 0.8%. At a separated state on the radius, m = q = 256 and h = 254. In output units
e_B is a quarter of the bracket above with m, h and y in radius units.

A term is zero (in e_B, M and Q) when symbol k or symbol k + 1 is skipped. In QPSK the
statistic runs in the same way, but neither e_B nor the gate is used.

Gradient lanes. Symbol k + 1 of gradient lane j is output lane j + 1 of the same block, which always
exists, because the highest gradient lane is ``floor((4G - 1)·LANES / (4G))`` < ``LANES`` - 1 in
every cadence. So the /2 and /4 cadences need nothing else. Every group contributes G terms per
cycle, so a period holds at most 8·G terms in every rate mode.

Pipeline. For a CMA slot issued in cycle i, i+1 to i+3 form t', s', h_g·y_k and p' (pre-adds,
multiplies of at most 13 bits, post-adds with the rounding), i+4 to i+6 form s'·t', r, v and q in
the three-multiplier form and e_B, and e_x is registered for cycle i+7. In BPSK a CMA slot
therefore reads the window buffer two cycles later than in QPSK, in cycle i+6, and its gradient
terms enter the accumulator in cycle i+13 instead of i+11. A term from group g of the input block
in cycle c enters the accumulator in cycle c + 23 + g and reaches the filter at the latest with the
block in cycle c + 34 + g. The slot uses m_g and h_g as shown in cycle i+1. DD slots read in cycle
i+4 as before. If a switch of ``ctrl.eq_dd`` makes a DD read and a late CMA read fall in one cycle,
the DD slot reads and the CMA slot is dropped. ``cfg.modulation`` is sampled with ``ctrl.eq_dd`` at
issue, and a change of modulation must come with a cold start, like a change of rate. The lane
terms of v and q enter the period sums in cycle i+9.

Period values. The period sums are dumped with the others at the end of period cycle 7 (cycle x).
The averages take the new sums at the end of x+2, and m_g and h_g change together in cycle x+10
after nine stages (differences, averages, rounding, squares and leading one, table index, table,
product, shift, gain). The gate verdict takes four stages (absolute values, larger and smaller part,
mag, compare), with gate·Q_p formed beside them from registered inputs in two 15-bit halves, and
the gate count takes it at the end of cycle x+5. ``cfg.bpsk_gate`` is sampled in cycle x+1.

Gate. Output p passes the gate in a period if Q_p > 0 and

   256·mag(M_p) >= ``cfg.bpsk_gate``·Q_p

on the period sums (not the averages), with mag() the magnitude stand-in of the detectors. So
``bpsk_gate`` is the lowest ρ in units of 1/256 that passes, read through mag(), which is up to
11.8% above the magnitude. A period passes if both outputs pass. A gate count runs like the
convergence count: it counts passing periods up to 16 and clears on a failing one. In BPSK,
``cma_converged`` is high in the cycle after both the convergence count and the gate count are at
16, so the dispersion test and the gate have both held for the last 16 periods. In QPSK the gate count is
ignored.

The default gate is 64 (ρ of 0.25). Under CMA with 3 dB PDL at 20 dB the X output reaches ρ of
about 0.95, but the constrained Y row cannot equalize the PDL, and its ρ ends between 0.5 and 0.9
depending on the channel. Circular noise leaves M unchanged and raises Q by the factor
1 + 4/ρ_s + 2/ρ_s² (ρ_s the Es/N0), so a Y output at 0.5 reads about 0.37 at 10 dB and 0.27 at
6.8 dB, near the BER of 10^-3 in DP-BPSK. The register block therefore takes ``bpsk_gate`` no higher
than the default. At 32 (0.125) the quadrature state below still passes a full-build period with a
probability of only about 0.12. At the quadrature 45-degree state t_k²
is ±e^(2jω) with a random sign, so the period estimate of ρ is that of a random walk of 8·G steps
of ±1 along a line. In the reduced build (16 terms) it passes 0.25 in 45% of the periods, and 16
passing periods in a row occur with a probability of 3·10^-6. In the full build (64 terms) the
probability per period is about 0.07, and a false pass is out of reach.

Degenerate family and re-seed. A start that lands close to the quadrature 45-degree state keeps
``cma_converged`` low, so the supervisor's CMA timeout (1,024 cycles in the full build) counts it
as a failed start matrix and re-seeds with the next entry. ``eq_singular`` and ``eq_false_lock``
keep their meanings, and the supervisor needs no change. The singularity test does not fire at the
quadrature state, because there C = Σ s1·s2 averages to zero. The band of starts that fail is
not small (see the results below), so a BPSK acquisition often needs a second or third entry.

Budget. Each start has the 1,024 cycles of the CMA timeout for CMA, the turn along the family and
the 16 gated periods (128 cycles). The supervisor's timeouts and its cold budget of 20,800 cycles
are unchanged. A warm start loads separated taps, so the gate passes with the first 16 periods
when the polarization has not moved much. After a fade that rotates the polarization arbitrarily,
the held taps are just another start, and a warm attempt that misses on them and on its one
re-seed ends in a cold start.

The top-level tests ``bpsk_quadrature_return_full``, ``_half`` and ``_quarter`` lock DP-BPSK at
11 dB and then fade twice, so that the held taps face the quadrature state and then a state 5
degrees off it. On the reduced build (``make test-top-modes-quadrature``, bound 32,768 cycles) the
returns at the quadrature state took 8,244, 7,202 and 12,284 cycles at 30.72, 15.36
and 7.68 GBd, and only the last one re-seeded. The returns 5 degrees off it took 6,195, 3,106 and
4,096 cycles without a re-seed. None started cold, so the re-seed order and start are unchanged.
The first frames with no erasure at all came 8,244, 8,226 and 16,380 cycles after the returns at the
quadrature state. The re-seeded return of ``warm_reseed_quarter_rate`` (7.68 GBd, another channel) took 12,284
cycles on the reduced build (``make test-top-modes-warm-reseed``) and 1,938 of 4,096 on the full
build (``make test-top-modes-warm-reseed-full``). On neither build did a frame without an erasure
come within the 8 frames that followed.
On the full build (``make test-top-modes-quadrature-full``, bound 4,096 cycles) every return at
the quadrature state re-seeded once and took 1,817, 2,157 and 1,938 cycles, and the returns 5
degrees off it took 792, 751 and 1,174 cycles without a re-seed. The first frames with no erasure
came 2,136 and 2,157 cycles after the quadrature returns at 30.72 and 15.36 GBd, and none within 8
frames at 7.68 GBd.

Hold, restarts and reset. ``ctrl.hold`` does not stop the statistic, the averages or the gate
count, just as it leaves the convergence count running. Seeding, a warm start and reset clear the
period sums, the averages, m_g, h_g, both period pipelines and the gate count, and drop every term
in flight, so the first period after a restart runs plain CMA (m = 0). ``cma_converged`` reads low
from the cycle after a restart pulse, as above.

DD in BPSK. The cpe returns e = d - y with d the BPSK decision (radius 256, on the carrier phase
axis) rotated back, so the DD gradient pulls each output onto the real axis of its carrier phase.
This removes the quadrature crosstalk that CMA cannot see and equalizes PDL with all four filters
free. The correlator K_pq = Σ y_p·conj(d_q) is near a multiple of the identity in a good BPSK lock,
so the near-identity test is unchanged. The error test is not. The BPSK error keeps the whole
quadrature noise, so on a good lock E/T is the noise variance σ² per symbol, as in QPSK, and
4·E_w > T would flag a good BPSK lock below an Es/N0 of 6.0 dB, only 0.8 dB under the BPSK point
of BER 10^-3. In BPSK the test is therefore 2·E_w > T, which keeps a good lock down to 3.0 dB. At
the 45-degree real false lock in BPSK (outputs (s1 ± s2)/√2) E/T is about 0.83 without noise, so
it is still flagged. ``cfg.modulation`` for this test is sampled in the cycle after the window
closes.

Verification
------------

The unit testbench drives a wrapper with flat ports and compares every output, every long tap after
every update or load, both detector flags, ``cma_converged`` and ``eq_center_tap`` in every cycle with
the bit-exact model in ``dv/unit/pol_demux``. The error of every DD slot is returned by the testbench
32 cycles after our output with the lane mapping above. A checker asserts the fixed latency, the tag,
the cadence (except for 256 cycles after a rate change, when blocks of the old rate may still
come), the ``sat`` and ``burst`` rules of every lane and their fixed delay to the output, that every DD pair's window tag and lane equal the error's, the constraint after CMA
updates, that the long taps stay still under hold, that a detector flag only rises after a
verdict and falls only with seeding, a warm start or reset, that the status reads low in the cycle
after a restart pulse, that ``cma_converged`` in BPSK implies a gate that was open in the cycle
before, and that a late CMA read comes exactly 6 cycles after its issue and never meets an early
read.

================================== ===============================================================
Test                               What it covers
================================== ===============================================================
test_cma_bubbles                   CMA at full rate with random bubbles and saturation flags
test_clip_burst                    Bursts of 1, 2, 7 and 30 symbols clipped on both
                                   polarizations, on and off block edges, and one of 5 whose
                                   edges clip X a symbol early and Y a symbol late, among
                                   isolated clips at 1% per polarization, checked against
                                   the ``sat`` and ``burst`` rules written in the test
test_dd_cadence_full               CMA then DD at full rate with bubbles
test_dd_cadence_half               CMA then DD in the /2 cadence
test_dd_cadence_quarter            CMA then DD in the /4 cadence
test_control                       hold, eq_run low, reseed with every seed, cold start, steps
test_reset_mid_traffic             rst_n in mid-traffic and a block in the first cycle after it
test_convergence                   3 dB PDL and an arbitrary Jones matrix, CMA then DD
test_dd_gain_shift                 CMA then DD at 89/64 of the usual level with target 89 and the
                                   DD step one lower, then the DD shift against the model for
                                   targets 64, 89 and 45, the rounding bounds next to 64 and 108,
                                   and both clamps (targets 0 to 2 and 215 to 255)
test_cma_gain_shift                CMA at 90/64 of the usual level with target 90 (shift one
                                   higher, converged within 2,000 cycles, no flag), then the CMA
                                   shift against the model for targets 45, 53, 54, 64, 76, 77
                                   and 90 with steps 7 and 8, and both clamps
test_reseed_restarts_convergence   A re-seed while converged clears the count, and
                                   cma_converged returns only after 16 new periods
test_seed_list                     Every one of the 16 entries in list order, its taps and its
                                   center-tap readout, and the spread of the list
test_warm_restore                  Snapshot, promote, both in one cycle, warm start, and a cold
                                   start and re-seed that leave the saved copy alone
test_hold_freezes_taps             Hold raised in every cycle of an update in flight
test_quiet_pdl                     No flag on a converged static channel with 3 dB PDL
test_quiet_noise                   No flag at the SNR of BER 10^-3
test_false_lock_identity           The 45-degree lock whose ⟨K⟩ is a multiple of the identity,
                                   flagged, with ⟨K⟩ checked against the identity
test_false_lock_pilots             The same case seen through the pilot error ratio alone
test_singular_recovery             Both outputs on one source after a DD start, flagged, and
                                   recovered by re-seeding from the list
test_bpsk_quadrature               BPSK from the quadrature 45-degree state with 3 dB PDL, which
                                   must hold ``cma_converged`` low for the whole CMA timeout, then
                                   re-seeds in list order as the supervisor does
test_bpsk_random                   BPSK from random Jones matrices with 3 dB PDL, one with a carrier
                                   offset of 0.05 rad per symbol, one followed by BPSK DD
test_bpsk_real_rotation            BPSK from a real 45-degree rotation with 3 dB PDL, /2 cadence
test_bpsk_cadence_quarter          BPSK from a random Jones matrix with 3 dB PDL and an offset of
                                   0.1 rad per symbol, /4 cadence
test_bpsk_false_lock               BPSK DD on a good lock at 5 dB (no flag) and on the real
                                   45-degree lock (flagged)
test_bpsk_cadences                 The quadrature state with an offset of 0.1 rad per symbol in
                                   the /4 cadence, and a random Jones matrix in the /2 cadence
================================== ===============================================================

The make target ``test-pol_demux`` runs the reduced build (9 lanes, G = 2), where the tests use
``cma_step`` = 6 and ``dd_step`` = 7 so that the loop moves as fast in cycles as the full build does
at the defaults. The target ``test-pol_demux-full`` runs the same tests on the full build (65 lanes,
G = 8) outside CI.

In the BPSK tests the testbench plays the supervisor. It pulses ``cold_start`` with an entry, waits
up to 1,024 cycles for ``cma_converged``, and re-seeds with the next entry on a timeout, for at most
four entries. A start counts as separated when both outputs are above 8 dB SINR after CMA, the
figure of the QPSK test, which the PDL left by the constrained Y row sets. The SINR of an output is
taken against its best transmitted polarization with the gain fitted and a known carrier offset
turned back. The DD part of ``test_bpsk_random`` returns BPSK decision errors.

All 25 tests pass on the reduced build with every output block, every long tap, the center-tap
readout, ``cma_converged`` and both flags equal to the model in every cycle. The figures they report
are these:

===================================== ==========================================================
Case                                  Result
===================================== ==========================================================
3 dB PDL, 20 dB, CMA then DD          no flag in 5,500 cycles, no bit error
Clipped bursts among isolated clips   every output in reach of the five bursts marked
at 1% per polarization                ``burst``, and none past the edges of the fifth. Away
                                      from them 3.75% of 3,524 symbols carry ``sat`` from the
                                      main taps and 4.17% carry ``sat`` or ``burst`` (15
                                      symbols more, where 30·q² + 2·q/9 bounds it at 18.4)
Noise, channel SNR 7.2 dB             output BER 1.2e-3, no flag in 5,500 cycles
Target 89, DD step 6, 20 dB           DD shift 7, no flag in 5,500 cycles, no bit error
Target 90, CMA step 6, 20 dB          CMA shift 7, ``cma_converged`` after 280 cycles, no flag
/2 and /4 cadences, CMA then DD       no flag
45-degree lock, taps held             ⟨K⟩ within 0.05 of the identity, error power 0.69 of
                                      the trace, ``eq_false_lock`` 264 cycles after DD starts,
                                      no bit error after a re-seed to entry 1
Pilot errors 40% in frame lock        ``eq_false_lock`` raised, quiet at 0.2% and out of lock
DD start with both outputs on one     ``eq_singular`` 264 cycles after DD starts, recovered with
source (3.1 dB PDL)                   entry 1 at 22.4 and 20.0 dB SINR, no bit error
Start-matrix list                     axes at least 23.1 degrees apart, 46.8 within any four
                                      consecutive entries
BPSK, quadrature 45-degree state      entries 0 and 1 time out, entry 2 passes the gate after
                                      330 cycles, 17.1 and 11.2 dB SINR after CMA
BPSK, random Jones matrices           gate passed after 410 cycles (with offset) and 718 cycles
                                      from the first entry, 19.4/8.4 and 19.0/9.1 dB after CMA,
                                      20.3 and 19.0 dB after BPSK DD, no flag
BPSK, real 45-degree rotation, /2     entry 0 times out, entry 1 passes after 378 cycles,
                                      20.2 and 9.2 dB after CMA
BPSK, random Jones matrix, /4         passes after 366 cycles, 18.7 and 8.8 dB after CMA
BPSK, quadrature state, /4            entries 0 and 1 time out, entry 2 passes after 346
                                      cycles, 16.5 and 11.6 dB after CMA
BPSK, random Jones matrix, /2         entry 8 times out, entry 9 passes after 398 cycles,
                                      20.4 and 16.0 dB after CMA
BPSK DD, good lock at 5 dB            no flag in 800 cycles
BPSK DD, real 45-degree lock          ``eq_false_lock`` 264 cycles after DD starts
===================================== ==========================================================

The share of BPSK starts that pass the gate within the 1,024 cycles of a start was measured on the
bit-exact model alone (reduced build, steps 6 and 7, 20 random Jones matrices with 3 dB PDL, entry
0, no bubbles). It is the figure that sets how often the supervisor has to re-seed:

============================ ========== ================= ============================
Channel SNR                  Gate       Starts that pass  Cycles to ``cma_converged``
============================ ========== ================= ============================
20 dB                        64         19 of 20          median 434, at most 630
20 dB                        128        19 of 20          median 558, at most 710
6.8 dB, near BPSK BER 1e-3   64         11 of 20          median 706, at most 1,006
6.8 dB, near BPSK BER 1e-3   128        0 of 20           none
============================ ========== ================= ============================

The starts that miss sit near the quadrature state and were still there after 1,100 cycles, so a
longer timeout would not help them. At 6.8 dB the constrained Y output stays below ρ of 0.5, which
is why the default gate is 64.

The full build (``make test-pol_demux-full``) passed all 23 tests before the burst rule took in
neighbouring symbols and the third output after a burst, and it has not been run since. In
``test_clip_burst`` there, away from the bursts, 3.80% of 25,940 symbols were flagged by the main
taps and 3.83% in all. The QPSK figures are unchanged: 1.2e-3 BER in the noise case, both flags 264 cycles after the fault starts, and 22.7 and
19.9 dB SINR after the singular start recovers. In the BPSK tests the quadrature state times out on
entries 0 and 1 and entry 2 passes after 346 cycles (18.1 and 10.6 dB, and 17.0 and 11.3 dB at /4),
the random matrices pass after 338 and 298 cycles and reach 20.6 and 19.4 dB after BPSK DD, the
real rotation passes on entry 1 after 330 cycles, the /4 case after 362 cycles, the /2 case after
430 cycles, and the real 45-degree BPSK lock is flagged after 264 cycles.

The synthesis estimate of the reduced build (``make synth-unit UNIT=pol_demux BUILD=reduced``)
misses 2.083 ns on the present tools. Without the DP-BPSK term it missed by up to 217 ps, its
latest paths in the CMA error product, the tap update and the filter. With it the latest path is
206 ps late in the same places, and the latest paths of the DP-BPSK module (the 33-bit mag add of
the gate and the period accumulator) are 118 ps late. The full build has not been synthesized
with the detectors or the DP-BPSK term.

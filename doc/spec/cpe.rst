Carrier-phase estimator (scv_cpe)
=================================

The carrier-phase estimator takes the derotated symbol blocks of the frequency estimator and adds a
carrier phase and a quadrant decision to every symbol. It works in the angle domain of chapter 4 of
"Hardwareeffiziente Echtzeit-Signalverarbeitung für synchronen QPSK-Empfang": every symbol angle is
taken to the fourth power (QPSK) or squared (BPSK) by a shift, the angles of a window of 2N+1 symbols
are averaged by a tree of two-input averaging cells with reliability bits, and the result is
unwrapped with jump numbers (chapter 2.5). It also returns the decision-directed error of every
symbol to the polarization demultiplexer.

Each polarization has its own trees, angles and unwrap state. The NCO phase field of the input is
the same for both polarizations. It is taken from the X polarization and used only for the error
return.

Ports
-----

=========== ============================ ==========================================================
Port        Type                         Use
=========== ============================ ==========================================================
clk, rst_n  logic                        Core clock, synchronous active-low reset
in          scv_sym_if.sink (SPS = 1)    Derotated symbols, flags, NCO phase of each lane, tag
out         scv_sym_if.source (SPS = 1)  Delayed symbols with carrier phase and decision
dd_err      scv_dd_err_if.source         Decision-directed error, one per lane and polarization
doubt       scv_doubt_if.source          Step and excursion flags of each output lane
control     scv_ctrl_if.cpe              ``cfg.modulation`` and ``cfg.cpe_n``
=========== ============================ ==========================================================

The parameter ``LANES`` is 65 in the full build and 9 in the reduced build.

Symbol stream and history
-------------------------

We number the symbols of one polarization in arrival order over valid blocks. Bubbles carry nothing
and change no state. The output block that a valid input block produces holds the ``LANES`` symbols
that start ``CPE_LAG`` = 8 symbols before lane 0 of that input block, so output lane i is the input
symbol 8 symbols before input lane i. Output lanes 0 to 7 are the last 8 symbols of earlier valid
blocks. A history of the last ``CPE_HISTORY`` = 16 symbols is kept across valid blocks for this. In
the 9-lane build it spans two earlier blocks.

The estimate for output lane i uses the window of input symbols k-N to k+N around it. With the lag
of 8 and a history of 16, every window for N up to 8 lies inside the history and the current block.

After reset the history is empty. A history slot that never received a symbol is absent. An absent
symbol is read as zero data, zero NCO phase, zero angle, flags with only ``erased`` set, and it
enters the trees with its valid bit cleared. The first valid block after reset therefore puts out 8
absent symbols in lanes 0 to 7, with ``erased`` set and no error return.

Configuration
-------------

``cfg.modulation`` and ``cfg.cpe_n`` are sampled with each valid input block and travel with it
down the pipeline, so every block is processed with one setting. A value of ``cpe_n`` below 2 is
taken as 2 and a value above 8 as 8. The history keeps the angles that earlier blocks got under
their own setting. A change of modulation is meant to come with a cold start, so a window that
spans the change mixes both kinds of angle.

Symbol angles
-------------

A symbol z = (I, Q) gets a quadrant number q and the auxiliary coordinates m and n of chapter 3.1.

================================ === ===== =====
Condition                        q   m     n
================================ === ===== =====
I > 0 and Q >= 0, or I = Q = 0   0   I     Q
I <= 0 and Q > 0                 1   Q     -I
I < 0 and Q <= 0                 2   -I    -Q
I >= 0 and Q < 0                 3   -Q    I
================================ === ===== =====

On an axis this rule keeps m nonzero. m and n lie in 0 to 512, so they take 10 bits.

The bit reduction shifts m and n right by the same amount s, the smallest shift that brings both
below 32. So m' = m >> s and n' = n >> s are 5 bits each, and the angle table has 1,024 entries of
8 bits::

   entry(m', n') = floor(128 * atan2(n', m') / (pi/2) + 0.5)     (0 for m' = n' = 0)

An entry is 0 to 128 and 128 occurs only for m' = 0. The symbol angle ψ is a 9-bit fraction of a
turn, ψ = (128 q + entry) mod 512.

The leaf angle θ is the fourth power (QPSK) or the square (BPSK) of the symbol, in the angle domain.
It is 4ψ or 2ψ modulo a turn, kept as an 8-bit fraction of one period (π/2 for QPSK, π for BPSK).
For QPSK θ = 2 (ψ mod 128), and for BPSK θ = ψ mod 256. A leaf has a reliability bit R, cleared
when the symbol carries ``flags.sat`` or ``flags.burst``, and a valid bit V, cleared for an absent
symbol.

The equalizer sets ``sat`` from its main taps and raises ``burst`` on every output within its
filter's reach of a symbol clipped on both polarizations (symbols n-2 to n+2 around a clipped symbol
n). We clear R for ``burst`` as well, because the equalizer's outer taps carry part of a clipped
value into those neighbors. With R kept for them, their angles led the estimator to slip on the
top-level burst test (3 slips at N = 4 and 6 at N = 8, against 0 and 3 with R cleared). A burst of
L symbols then leaves windows without a reliable leaf as soon as L + 4 >= 2N + 1, and those are
held (below). A leaf is clean when it is valid, has R = 1 and carries no ``burst``, which for a
present symbol now is the same as R = 1. Only clean leaves keep an estimate from being held. The
flag travels to ``out`` with the others.

Averaging cell
--------------

The cell ``scv_cpe_cell`` takes two angles α and β of W bits, each a fraction of one period, with
their R and V bits. Its output μ has W+1 bits, so nothing is rounded inside the tree. It has no
mode input, because every angle in it is a fraction of a period.

With σ = α + β (W+1 bits) and δ = α - β (signed), the average is::

   μ = σ                     for \|δ\| <= 2^(W-1)
   μ = (σ + 2^W) mod 2^(W+1)  for \|δ\| >  2^(W-1)

which is equation 4.6 with the half period 2^(W-1). At exactly half a period no half period is
added, so the region without correction is closed on both sides (equation 4.7). The rule depends
only on σ and \|δ\|, so the cell is commutative. The result lies within a quarter period of both
inputs along the shorter arc, exactly a quarter in the tie.

The cell reliability bit is 0 when 3·2^(W-3) <= \|δ\| <= 5·2^(W-3), that is when the distance of the
inputs lies between 3/8 and 5/8 of a period inclusive (3π/16 to 5π/16 for QPSK, chapter 4.5).

Inputs are selected before averaging:

============================================== ================== =============== ==========
Inputs                                         μ                  R               V
============================================== ================== =============== ==========
both valid, equal R                            average            cell R          1
both valid, R differs                          reliable input     1               1
only one valid                                 that input         its R           1
neither valid                                  average            0               0
============================================== ================== =============== ==========

A passed input is extended to W+1 bits with a zero LSB. Two equal inputs return themselves with R
= 1. Invalid leaves are left out of a window and the estimate comes from the valid part. A window
with no valid leaf has no clean leaf either, so the hold described below gives its estimate.

Trees
-----

Let x index the 16 history symbols (x = 0 oldest, x = 15 newest) followed by the current block
(x = 16 + lane), T = LANES + 16 leaves in all. Per polarization:

======= ============================== ========== ==============
Level   Cell inputs                    Out width  Indices j
======= ============================== ========== ==============
A1(j)   θ(j), θ(j+1)                   9          0 to T-2
A2(j)   A1(j), A1(j+1)                 10         0 to T-3
A3(j)   A2(j), A2(j+2)                 11         0 to T-5
A4(j)   A3(j), A3(j+4)                 12         0 to T-9
======= ============================== ========== ==============

Output lane i is x = i + 8. Its estimate is one more cell, of A3(x-N) and A3(x+N-4) for N <= 4 and
of A4(x-N) and A4(x+N-8) for N > 4. A3 values are extended to 12 bits with a zero LSB, so the
estimate e has 13 bits of a period. This covers exactly x-N to x+N and weights the middle more than
the edges. A full build has 374 cells per polarization.

Saturated symbols
~~~~~~~~~~~~~~~~~

Every tree value also carries a support bit S, set when at least one valid leaf with R = 1 lies
beneath it (for a leaf, S = R and V). A value enters the cell of the next level with R and S in place
of its R. The cell itself is unchanged. Without this, two saturated leaves that happen to lie close
together would leave their cell with R = 1 and be averaged with reliable values at the next level.
A clipped symbol sits on a diagonal of the ADC frame, so in the estimator frame its fourth-power
angle is close to random, and such averages pull the estimate of the unclipped symbols around a
burst. With S, a partial average of saturated symbols loses to any reliable sibling.

Because R is cleared for ``burst`` as well as for ``sat``, a leaf counted in S is a clean one, so S
also tells the hold whether a window has a clean leaf. The clean bit of an estimate is the OR of the
S bits of its two final inputs.

Hold of the last clean estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window without a clean leaf has an estimate made from clipped angles, or from symbols whose outer
taps took clipped samples. A burst that fills a window with its reach could move such an estimate
by up to a quarter period and make the unwrapping slip. Such an output holds the last clean estimate
instead. It takes e and V of the nearest lower output lane of the same block whose window has a
clean leaf, or, if there is none, the value carried from the previous valid block. The carried value
is the one the last output lane of that block would hold, so a run of held outputs can span any
number of blocks and always repeats an estimate whose window had a clean leaf. Bubbles change nothing.

For example, with N = 4, a burst clipped at symbols k to k+4 is flagged ``burst`` from k-2 to k+6.
Output k+2 is the only one whose window has no clean leaf, and it puts out the estimate of output
k+1, whose window still reaches symbol k-3. A burst of L >= 2N-3 symbols leaves L + 4 - 2N outputs
held in this way. The estimates around it average only the symbols outside the reach.

A held output repeats the f of the output before it, so n_j is 0 throughout the run. The first
clean estimate after the run takes its jump number against the held one in the usual way. Neither
raises a doubt flag (below).

Nothing is held with V = 1 before the first clean estimate after reset. Reset clears the carried value
to e = 0 with V = 0, so until then an output without a clean leaf has V = 0, takes part in no jump
number and raises no doubt flag, and its phase is that of a zero estimate (896 in QPSK and 0 in BPSK,
since n_b is still 0). Holding 0 with V = 1 instead would count a jump against the first real
estimate for half of all carrier phases, because the QPSK estimate includes the π/4 of the
constellation. In the same way an output whose own symbol is absent is never held, and has V = 1
only when its window has a clean leaf. The only absent symbols are those in lanes 0 to 7 of the first
valid block after reset, and they come out as described above.

Bursts
~~~~~~

The model ran full-scale bursts of 1 to 16 symbols at 10.5 dB, 391 bursts at each N, with the
clipped angles drawn as diagonals of a frame turned at random from symbol to symbol, as the
frequency offset turns it (``make measure-cpe-doubt``). These bursts carry ``sat`` alone, so here a
clean leaf is a reliable one. A burst counts as flagged when a doubt flag lies within 12 symbols of
it, and as slipped when the quadrant reference after it differs from the one before. The rows
without the hold come from the same measurement on the model before it was added, and the rows
without S from the model before S, on another draw of bursts (191 and 200 bursts) and with the
earlier doubt limits.

=============================== ============== =============== ============== ===============
Burst length and tree           N = 4 flagged  N = 4 slips     N = 8 flagged  N = 8 slips
=============================== ============== =============== ============== ===============
1 to 8 symbols, without S       43 of 191      12              6 of 191       0
1 to 8 symbols, S, no hold      4 of 203       2               1 of 203       0
1 to 8 symbols, S and hold      4 of 203       2               1 of 203       0
9 to 16 symbols, without S      152 of 200     52              76 of 200      19
9 to 16 symbols, S, no hold     124 of 188     53              4 of 188       0
9 to 16 symbols, S and hold     9 of 188       1               4 of 188       0
=============================== ============== =============== ============== ===============

Without the hold, more than a quarter of the bursts longer than 8 symbols slipped at N = 4 and most
were flagged, so the frame unit erased the span around them. The hold takes out nearly all of those
slips and flags. A burst up to 8 symbols long never fills a window at N = 4, so it is not held, and
its two slips remain. At N = 8 the bursts were rarely flagged in the model even before the hold. At
the top level they were flagged more often (``test_top_llr.clipped_bursts_and_signs`` at N = 8,
before the hold, erased symbols beyond the taps' reach for 2 of 16 burst and polarization pairs).
The model above clips only the burst's own symbols, and the symbols on each side of a burst, which
the equalizer's outer taps reach, are the likely difference. The equalizer now marks them ``burst``.

``make measure-cpe-bursts`` runs 120 bursts of 5 to 7 symbols at 10.5 dB (linewidth times symbol
period 5·10^-5, 65 lanes, seed 1) with both kinds of flag as the equalizer sets them. The clipped
symbols lie at random angles and carry ``sat`` and ``burst``. The two symbols on each side carry
``burst`` and get a share of a clipped value added, as the outer taps would give them. The share
depends on the converged taps, so the run sweeps it. The table gives the slips for the rules built
here (R cleared for ``burst``, hold without a clean leaf) and, from the same run on earlier versions
of the model, for R kept for ``burst`` with the same hold, and for the hold without a reliable leaf
that came before the clean bit.

======= ======= ============= ================ ==================
N       Share   Built         R kept for       Hold without
                              ``burst``, hold  reliable leaf
======= ======= ============= ================ ==================
4       0.05    0             1                4
4       0.10    0             2                6
4       0.15    0             4                7
4       0.20    0             15               16
4       0.30    0             28               32
8       0.05    0             0                0
8       0.10    0             1                1
8       0.15    0             1                1
8       0.20    0             2                2
8       0.30    0             13               13
======= ======= ============= ================ ==================

With R kept for ``burst``, the clean bit removed only a few of the slips at N = 4, since the outputs
next to the held ones still averaged one or two clean leaves with up to four burst-flagged ones, and
the held value came from such an output. At N = 8 a burst of 7 symbols and its reach never fill a
window, so nothing is held there (the built rules hold 488 outputs at N = 4 in this run). The
top-level burst test, with bursts of 1 to 32 symbols, still counted 3 slips at N = 8 with R cleared.

Unwrapping
----------

The estimate is rounded half up to the phase resolution, which is 8 bits of a period for QPSK and
9 for BPSK. It is kept in a 9-bit field f (QPSK: f = 2·((e + 16) >> 5 mod 256), BPSK:
f = (e + 8) >> 4 mod 512), with the V bit that the hold gives it.

The jump number of equation 2.18 compares f with the previous symbol's f (for lane 0, the last lane
of the previous valid block)::

   Δ = f(k) - f(k-1)
   n_j = -1 (3) for Δ >= 256,   +1 for Δ <= -256,   0 otherwise

n_j is 0 if either estimate has V = 0. At exactly half a period the floor of equation 2.18 counts a
jump. The reference quadrant number n_b (equations 2.22 to 2.24) is the running sum of n_j modulo 4
(modulo 2 for BPSK, bit 1 cleared), formed by a parallel prefix within the block and added to the
carry, which is n_b of the previous valid block's last lane. The carry and the previous estimate are
cleared by reset.

Doubtful estimates
~~~~~~~~~~~~~~~~~~

The estimate can go wrong in two ways that no pilot sees when they end before the next pilot: the
unwrapping slips and slips back, or the carrier makes an excursion that the estimate follows only
modulo a period and that returns. We flag a symbol as doubtful (``doubt``) when one of three rules
holds: the step and excursion rules below, and the lean rule for short excursions (its own section
further down). All three are the same in QPSK and BPSK, since f is a 9-bit fraction of the period in
both.

The step and excursion rules compare only estimates that were not held, that is whose windows have a clean leaf
(the clean bit of the hold), and V = 1. A held estimate repeats an earlier one, so a flag on it, or on
an estimate compared with it, would only measure how far the carrier moved while the burst lasted,
and the frame unit would erase the interval around the burst for it. Estimates whose windows keep a
few clean leaves beside a burst are compared as usual. They are noisier than full windows, but a
carrier excursion that overlaps a burst shows only in them, and without a flag there its rotated
symbols would leave unerased, since it turns no pilot.

The step rule looks at the same difference Δ as the jump number. With a narrow linewidth the estimate
moves a few units of 512 a period from one symbol to the next, but an unwrapping error needs a step
near half a period, because only there can noise push n_j the wrong way. So a step of 3/8 of a
period or more on the shorter arc is doubtful::

   step(k) = 1   for 192 <= |Δ| <= 320   (N >= 4)
   step(k) = 1   for 128 <= |Δ| <= 384   (N = 2 and 3)

with both estimates clean. A step of a quarter period, the limit we used before at every N,
stays 64 units clear of the jump threshold and flagged about four times as many intervals at N = 4
and the SNR of BER 10^-3, nearly all of them noise. At N = 2 and 3 the estimate slips more often, so
the step rule keeps the quarter period there, and the span rule of the frame unit keeps its cost
down.

The excursion rule looks at the net movement of the unwrapped estimate over a span of 8 symbols.
We form u = 512·n_b + f, an 11-bit count of periods and fractions (n_b has bit 1 cleared in BPSK,
so u is a 10-bit count there), and take its difference with the symbol 8 earlier on the shorter
arc of a turn::

   ν(k) = u(k) - u(k-8)   wrapped to -1024 .. 1023 (QPSK) or -512 .. 511 (BPSK)
   excursion(k) = 1   for |ν(k)| >= T, with both estimates clean and V = 1

A slip that builds up over several moderate steps moves u by a whole period, and a carrier
excursion moves it by the part of the excursion that the estimate can see (below), so both show here
even when no single step is large.

The limit T follows the noise of ν. A fixed limit cannot serve both ends of the SNR range: the
99.9% point of \|ν\| at N = 4 is 142 (25°) at 10.5 dB and 86 (15°) at 14 dB, while an excursion 30°
from a quarter turn moves u by at most 171. A limit low enough for that at 14 dB flags 0.7% of the
intervals at 10.5 dB, each of them erased whole by the frame unit. So each polarization keeps a
level M of the mean movement, and T is a multiple of it between a floor and a ceiling::

   T = min(max(((M >> s) · C) >> 6, F), 224)

============ ======== ==================
N            C        F
============ ======== ==================
2 to 5       52       144 (25.3°)
6 and 7      64       144 (25.3°)
8            64       160 (28.1°)
============ ======== ==================

After every valid block in which the first 8 lanes all compare and none of them carries
``low_power``, M takes the capped movement of those lanes::

   M <- M + Σ_{i=0..7} min(|ν(i)|, 127) - (M >> s)

so M >> s settles at 8 times the mean capped movement. The leak s is 7 in the 9-lane build and 4 in
the 65-lane build (s = clog2(1024 / LANES)), which gives both a time constant of about 1,000 symbols.
M has 10 + s bits. The cap keeps excursions and slips from lifting the level, and a fade, whose
symbols carry ``low_power``, leaves the level of the link before it. A block is compared against T
formed from M as it stood after the valid block two before it, so its flags depend on earlier blocks
only, whatever the bubbles (see the pipeline). Reset sets M to all ones,
which puts T at the ceiling until the level has come down. A block whose window or modulation differs
from that of either of the two valid blocks before it is compared against the ceiling, and one that
differs from the block just before it sets M to all ones again,
because a level learnt at N = 8 would put the limit of N = 4 at its floor and flag several percent of
the intervals for a few frames. The ceiling is the fixed limit we used before, so on a compared pair
the rule never flags less than then. The floor keeps to the limit of the frame format, 25°, and at
N = 8 a little above it, because the penalty budget is set at N = 8.

For example, at 10.5 dB and N = 4 the mean capped movement is about 28, so M >> s is about 230 and
T = (230 · 52) >> 6 = 186, 32.7° of carrier phase. A 50° excursion over 14 symbols, which the
estimate follows by -40° (228), is flagged on its entry and its return, and one 30° from a quarter
turn is flagged only when noise helps. At 14 dB the level is about 166 and T = 134, so T sits at the
floor of 144, and a -60° excursion over 18 symbols, which the estimate follows by +30° (171), is
flagged on both edges. A multiplier of 60, which keeps the limit at the ceiling at 10.5 dB, put it
at about 155 at 14 dB, and the top-level slip test then left 8 symbols of that excursion unerased on
one polarization.

At N = 2 and 3 the rule runs on the estimate that N = 4 would give instead of u, because the
estimate of a window of 5 or 7 is too noisy for it (on it, even the ceiling flags 2.3% of the
intervals at 10.5 dB and N = 2). That estimate is 2·A4(x-4), which the tree forms anyway. It is
rounded to f4 exactly as f is, is clean when S of A4(x-4) is set, and its movement over 8 symbols is taken on the
shorter arc of one period (-256 .. 255), with no unwrapping. So at N = 2 and 3 the excursion rule
costs and catches as it does at N = 4. At N = 8 the estimate needs about 17 symbols to follow a jump,
so an excursion moves u by less over 8 symbols and fewer are caught (tables below).

For lanes below 8 the earlier estimates of the excursion rule are the last 8 of the previous valid
block, kept in a register per polarization (u or f4, with their usable bits), as the rule used them. Reset
clears their bits, so the first 8 valid estimates after reset have no excursion flag, and the first
valid estimate after reset has no step flag. The two flags leave apart, as ``doubt.step`` and
``doubt.excursion``, in the same cycle and output lane as their symbol on ``out``. The lean rule's
flags leave on ``doubt.step``.

A change of ``cpe_n`` or of modulation between blocks can move u and raise flags around the change.
Flags only erase, and a change of modulation comes with a cold start.

What the estimate can see
~~~~~~~~~~~~~~~~~~~~~~~~~

The estimate averages the fourth power of the symbols (the square in BPSK). A carrier excursion by
an angle a moves the fourth-power angle by 4a, so the estimate follows a modulo a quarter turn and
shows only a - 90°·round(a/90°). A rotation by a multiple of 90° in QPSK (180° in BPSK) leaves every
fourth-power (square) angle as it was, so no estimator of this kind can tell a 90° or 180° excursion
that returns between two pilots from no excursion at all. Only a pilot inside the excursion or
differential decoding can. For QPSK:

============ ======================== ==============================
Excursion a  Decisions while it lasts  Estimate follows by
============ ======================== ==============================
below 45°    right, after the lag      a
50°          a quarter turn off        -40°
70°          a quarter turn off        -20°
90°          a quarter turn off        0
110°         a quarter turn off        +20°
135°         a quarter or half off     ±45° (half a period)
160°         half a turn off           -20°
180°         half a turn off           0
============ ======================== ==============================

The estimate noise near the SNR of BER 10^-3 is large against 20°, so there only the excursions the
estimate follows by about 35° or more can be flagged without erasing a large part of a clean link,
while at higher SNR the limit comes down to its floor. The model ran carrier excursions that return
after 2, 3, 5, 8, 12 and 19 symbols, both signs, 72 of each size, 800 symbols apart, at N = 4
(``make measure-cpe-doubt``). An excursion counts as harmful when it leaves 3 or more wrong
decisions, and as caught when a flag lies between 8 symbols before it and 24 after its end. The
table gives the harmful ones and, after the comma, those caught by either rule.

=========== ============ ============ ============
Excursion   10.5 dB      12 dB        14 dB
=========== ============ ============ ============
25°         4, 4         1, 1         0, 0
40°         28, 26       25, 24       23, 22
45°         39, 33       43, 38       45, 42
50°         50, 37       47, 42       49, 46
60°         59, 19       58, 28       58, 33
65°         59, 13       59, 18       60, 30
70°         61, 2        61, 2        60, 5
90°         61, 0        60, 0        60, 0
110°        60, 3        60, 6        60, 7
135°        60, 46       60, 52       60, 53
160°        60, 3        60, 5        60, 9
180°        61, 0        60, 0        60, 0
=========== ============ ============ ============

The limit sits at 35.0° at 10.5 dB, at 29.0° at 12 dB and on its floor of 25.3° at 14 dB (first
table below). Most of the excursions missed at 14 dB last 2 or 3 symbols, which move a 9-symbol
average by a third of their angle or less, so no limit above the noise sees them (the lean rule
catches part of them). At the lower rates
the laser moves the estimate more over 8 symbols, so the limit at 14 dB is 26.4° at 15.36 GBd and
32.0° at 7.68 GBd, and 26.0° at 20 dB at 7.68 GBd. At 7.68 GBd the band from 25° to about 32° stays
out of reach below about 20 dB. With the fixed limit of 224
the 10.5 dB run caught 20 of 21 harmful excursions at 40°, 36 of 43 at 45°, 43 of 48 at 50° and 43
of 62 at 135° (200 symbols apart). A caught excursion is erased with its whole interval by the frame
unit. The top-level run gives the rate of what leaves (frame unit section).

At larger N the estimate follows more slowly and its noise is lower, and at N = 2 the rule sees the
estimate of N = 4. The sweep of ``make measure-cpe-doubt`` runs 36 events of each size at 10.5 dB
(harmful, then caught with both rules):

=========== ============ ============ ============
Excursion   N = 2        N = 6        N = 8
=========== ============ ============ ============
40°         17, 16       9, 9         9, 9
45°         24, 22       18, 17       17, 14
50°         25, 17       24, 16       25, 16
60°         30, 18       29, 10       29, 10
65°         30, 8        29, 3        29, 2
70°         30, 5        30, 0        29, 1
90°         30, 1        30, 0        30, 0
110°        31, 3        30, 0        30, 0
135°        32, 30       31, 23       31, 19
160°        31, 6        31, 2        31, 2
180°        30, 1        30, 0        30, 0
=========== ============ ============ ============

Quarter and half turns made as ramps over 2 to 6 symbols and taken back after 3 to 11 symbols (192
harmful) were caught 57 times by the step rule and 73 times with both rules under the earlier
limits of a quarter and 5/16 of a period, through the estimate's disturbance while the fourth-power
angle sweeps a whole turn. This run was not repeated since.

The cost on a clean link is the share of 32-symbol intervals that hold a flag, the share of symbols
that the span rule erases (first to last flag of an interval, two more on each side), and the share
erased when an interval with an excursion flag goes whole and step flags keep the span, which is
the frame unit's rule (linewidth times symbol period 5·10^-5, QPSK). The estimator's own slips are
counted as in the first table of ``make measure-cpe-doubt``, and a slip counts as caught when a flag
lies within 16 symbols of it, by the step rule alone or by either rule. The limit is the median
excursion limit after the level has settled. The first rows come from that target (195,000 symbols
a point), the sweep over N from its second part (78,000 symbols a point, with the linewidths of the
lower rates in the last five rows).

============ === ========= ========= ======== ======== ====== ====== ====== ======
Es/N0        N   Step      Both      Span     Whole    Slips  Caught By     Limit
                 rule      rules                              (step) either
============ === ========= ========= ======== ======== ====== ====== ====== ======
14.0 dB      4   0         0         0        0        0      none   none   25.3°
12.0 dB      4   0         0.02 %    0.003 %  0.016 %  0      none   none   29.0°
10.5 dB      4   0.07 %    0.15 %    0.033 %  0.121 %  0      none   none   35.0°
10.5 dB      8   0         0.03 %    0.005 %  0.033 %  0      none   none   28.1°
10.2 dB      4   0.20 %    0.36 %    0.086 %  0.307 %  4      3      4      36.6°
10.2 dB      8   0         0.05 %    0.008 %  0.049 %  0      none   none   28.1°
9.8 dB       4   0.51 %    0.72 %    0.167 %  0.450 %  6      4      6      38.8°
9.8 dB       8   0.03 %    0.15 %    0.027 %  0.135 %  0      none   none   28.1°
8.0 dB       4   6.48 %    9.55 %    2.577 %  7.270 %  158    122    158    39.4°
6.5 dB       8   9.37 %    12.61 %   3.772 %  10.421 % 242    233    241    39.4°
9.8 dB       2   6.96 %    7.25 %    1.447 %  1.965 %  54     41     43     39.0°
9.8 dB       3   10.26 %   10.42 %   1.983 %  2.399 %  41     40     41     39.0°
9.8 dB       4   0.58 %    0.91 %    0.256 %  0.734 %  7      5      7      39.0°
9.8 dB       5   0.33 %    0.54 %    0.156 %  0.433 %  2      2      2      36.0°
9.8 dB       6   0.33 %    0.45 %    0.121 %  0.349 %  4      4      4      39.4°
9.8 dB       7   0.12 %    0.21 %    0.062 %  0.206 %  0      none   none   33.2°
9.8 dB       8   0.04 %    0.12 %    0.021 %  0.090 %  0      none   none   28.1°
10.5 dB      2   3.50 %    3.58 %    0.630 %  0.699 %  24     15     16     35.5°
10.5 dB      3   5.19 %    5.23 %    0.883 %  0.948 %  26     25     26     35.5°
10.5 dB      4   0.16 %    0.21 %    0.050 %  0.136 %  0      none   none   35.5°
10.5 dB      5   0.04 %    0.08 %    0.023 %  0.048 %  0      none   none   32.7°
10.5 dB      6   0.12 %    0.12 %    0.049 %  0.124 %  1      1      1      35.9°
10.5 dB      7   0         0         0        0        0      none   none   30.1°
10.5 dB      8   0         0         0        0        0      none   none   28.1°
10.2 dB (a)  4   0.37 %    0.49 %    0.109 %  0.283 %  2      2      2      39.4°
10.2 dB (a)  8   0         0         0        0        0      none   none   32.0°
14.0 dB (b)  4   0         0         0        0        0      none   none   26.4°
14.0 dB (a)  4   0         0         0        0        0      none   none   32.0°
20.0 dB (a)  4   0         0         0        0        0      none   none   26.0°
============ === ========= ========= ======== ======== ====== ====== ====== ======

(a) linewidth times symbol period 2·10^-4 (7.68 GBd). (b) 10^-4 (15.36 GBd). (b) 10^-4 (15.36 GBd).

At N of 4 and above every slip near the SNR of BER 10^-3 lies within 16 symbols of a flag. At N = 2
and 3 most of the flags still come from the step rule, and a quarter of the slips at N = 2 raise no
flag nearby. A slip that returns before the next pilot therefore lies inside the erased span, and one
that does not return is left to the pilots. With the fixed limit of 224 the same run erased 0.088%,
0.257% and 0.385% of the symbols at 10.5, 10.2 and 9.8 dB and N = 4 under the frame unit's rule, and
0.033% and 0.085% at 10.2 and 9.8 dB and N = 8. So the scaled limit costs 0.03% to 0.07% of the
symbols more at N = 4, and at N = 8 its floor of 28.1° costs 0.016% and 0.05% more.

An erased bit reaches the FEC decoder as LLR 0, which counts as half an error. At 10.2 dB and N = 4
the frame unit's rule erases 0.31% of the symbols, which adds about 1.5·10^-3 to the counted BER. At
N = 8 it is 0.049%, about 2.5·10^-4. The penalty runs (``make test-top-penalty`` and ``make
test-top-penalty-n4``) give the erased share of every point beside the BER of the kept bits.

The model also clipped bursts of 1 to 16 symbols at 10.5 dB (391 at each N, the third table of
``make measure-cpe-doubt``). With held estimates kept out of both rules 7 of them raised a doubt
flag within 12 symbols at N = 4 and 7 at N = 8, against 13 and 5 before, and the slips stayed at 3
and 0.

Short excursions
~~~~~~~~~~~~~~~~

An excursion of a few symbols that returns moves the estimate too little for the excursion rule and in
steps too small for the step rule, yet a 50° excursion turns every one of its symbols by a quarter.
The lean rule looks at the symbols themselves. Each symbol is compared with the estimate 9 symbols
back, whose window has not reached it at any N, and runs of 1 to 4 symbols whose residuals lean the
same way further than noise does are flagged. The carrier is common to both polarizations, so the
residuals of X and Y are added before the runs are summed. This halves the noise power against the
excursion, which is what lets a 3-symbol run at 30° stand out of the noise at 14 dB.

For output lane i the residual of each polarization is::

   ρ(i) = 4ψ(i) - f(i-9)     QPSK, 9-bit two's complement (-256 .. 255)
   ρ(i) = 2ψ(i) - f(i-9)     BPSK

in units of 1/512 of a period. ψ is taken to the period under the block's own modulation, also for
history symbols whose leaves were formed under another. ρ(i) is usable when the symbol's leaf is
clean and f(i-9) has V = 1 and a clean window. Lanes below 9 take f from the last 9 estimates of the
previous valid block, kept per polarization with their usable bits (cleared by reset). The runs of the
last 3 lanes reach 3 symbols past the output block. Those are input lanes LANES-8 to LANES-6 of the
current block, and their f(i-9) lie in the output block.

The two residuals are added. Where both stand near the half period on opposite sides, Y is moved by a
period first, so a symbol that noise puts at +44° on X and -44° on Y counts twice near the half period
instead of cancelling::

   c(i) = ρX(i) + ρY(i) + 512   for ρX(i) >= 144 and ρY(i) <= -144
   c(i) = ρX(i) + ρY(i) - 512   for ρX(i) <= -144 and ρY(i) >= 144
   c(i) = ρX(i) + ρY(i)         otherwise

144 is 25.3° on each polarization, and both residuals must reach it. A pair that is merely far apart,
such as -18° on X and +30° on Y, is noise on one polarization and stays as it is (c = 69). Moved by a
period it would count as about -40° on each, and near 12 dB two such symbols in a row reach the
2-symbol limit. The bound is a trade. At 14 dB a symbol 30° from a quarter turn is pushed past the half
period on one polarization about once in 20, and only a lower bound would move it back, but every step
below 144 adds flags at 11 to 12 dB (moving every pair more than 45° apart made most of the rule's
flags there), and at 128 the laser walk and the angle table already move some pairs at -18° and +30°
on a quiet link.

A pair that stays more than half a period apart is marked instead::

   apart(i) = |ρX(i) - ρY(i)| > 256 and Y was not moved

One of its residuals may have wrapped, so the run sums below may count it one period on, but only up
to 180, and it leans both ways. For example, noise can leave the middle symbol of a 60° excursion at
-84 on X and +236 on Y, so c = +152 where the symbol lies about 30° short of the quarter turn on both.
Two noisy pairs such as -18° and +30° reach at most 360 this way, below the 2-symbol floor of 384.
A larger hold of 256 in the runs of 3 and 4 alone would catch more wrapped runs at 14 dB, but the laser
walk and the noise of a neighbouring symbol then take noisy pairs past the 3-symbol floor on a quiet link
(``test_opposed_polarizations`` fails), so the hold stays at 180 for every run length.

c(i) is an 11-bit two's complement value (-767 .. 765) and is usable when both residuals are. A
symbol turned by a on both polarizations gives c of about 2·(a - 90°·round(a/90°)) in units of
0.176°, so a symbol 25° from a quarter turn gives about 284.

Near the decision boundary noise puts some symbols of a run at +42° and others at -42°, which cancel
in a plain sum. The pulse shaping does the same without noise: the symbols of a short excursion are
turned 10° to 20° more or less than the excursion, with the data, so a 140° excursion of 3 symbols
can leave them at 127°, 143° and 127°, that is 37° from a quarter turn one way, then the other. So
each run is summed twice. For the rising sum a value of -352 or below counts as c + 1024, and for the
falling sum a value of 352 or above counts as c - 1024 (352 is 30.9° on each polarization). Each term
is then clamped to ±400, so that one symbol near the boundary, which noise puts there about once in
1,000 symbols at 10.5 dB, cannot fire a run on its own::

   a↑(i) = clamp(c(i) <= -352 ? c(i) + 1024 : c(i), -400, 400)
   a↓(i) = clamp(c(i) >= 352 ? c(i) - 1024 : c(i), -400, 400)
   a↑(i) = max(a↑(i), min(c(i) + 512, 180))     when apart(i)
   a↓(i) = min(a↓(i), max(c(i) - 512, -180))    when apart(i)
   S↑L(k) = Σ_{j=0..L-1} a↑(k+j),   S↓L(k) = Σ_{j=0..L-1} a↓(k+j),   L = 1, 2, 3, 4
   riseL(k) = S↑L(k) >= TL,   fallL(k) = S↓L(k) <= -TL,   both only when c(k) .. c(k+L-1) are usable

The runs start at k = 0 to LANES-1.

Once a returning excursion is over, the estimates that followed it serve as f(i-9) for up to N + 9
more symbols, and those symbols lean the other way by up to about 25°. Such echo runs are dropped. A
run that reached its limit is a source of its direction, and we mark it at its last symbol
e = k + L - 1, unless one of its values was folded into its own sum or lies near the half period the
other way::

   rising source:   riseL(k) and no c(k+j) <= -352 and no c(k+j) >= 464,  j = 0 .. L-1
   falling source:  fallL(k) and no c(k+j) >= 352 and no c(k+j) <= -464

A rise at k does not count when a falling source ends at some e from k-20 to k-1, and a fall does not
count when a rising source ends there. A run of the source's own direction that starts 5 to 20 symbols
after it does not count either when it holds a value folded into its sum from below 464::

   rise dropped:   a falling source ends in k-20 .. k-1,
                   or a rising source ends in k-20 .. k-5 and some -464 < c(k+j) <= -352
   fall dropped:   a rising source ends in k-20 .. k-1,
                   or a falling source ends in k-20 .. k-5 and some 352 <= c(k+j) < 464

At N = 2 the estimate follows a 60° excursion within a couple of symbols, so after the return the
clean symbols whose f(i-9) still lies inside it read the excursion's fold the other way, about 33°
(c near 380 after a falling excursion). The rise they form is an echo, but folded into the falling
sum two of them fall by 800 and would be flagged 7 or 8 symbols after the return, in the next pilot
interval. The gap and the bound keep an excursion's own runs. The pulse shaping leaves the symbols of
a 140° excursion on both sides of the half period, so its first runs are sources and its later runs,
which start at most 4 symbols after them in a run of 6, hold folded values. Noise scatters an
excursion 45° from a quarter turn across the half period as well, but its values lie at 464 or more.

A folded value tells no direction. On a clean link the first symbol of a 60° excursion that the walk
turns to 58° gives c = -360, which the rising sum takes as +400. With the quiet symbol before it that pair would rise, and as a source it would drop the
excursion's own falls as echoes. A value of 464 or more (40.8° on each polarization) lies so near the
half period that noise can have put it on either side. Because a source must end before the run it
drops begins, the slightly turned symbol that the pulse shaping puts just ahead of an excursion
cannot drop the excursion itself. Two excursions of opposite sign less than 20 symbols apart lose the
second.

A lane is flagged when it lies in a run that counts and leans that way itself::

   up(i)   = c(i) >= 192 or c(i) <= -352 or apart(i)
   down(i) = c(i) <= -192 or c(i) >= 352 or apart(i)
   lean(i) = up(i) and riseL(k) counts for some L and k in i-L+1 .. i,
             or down(i) and fallL(k) counts for some L and k in i-L+1 .. i

lean(i) sets ``doubt.step`` of lane i on both outputs. The own lean of 192 (17° on each polarization)
keeps the flag off the quiet symbols just before a jump.

Across valid blocks the rule keeps, besides the 9 estimates per polarization, the counting runs that
start at k = -3 .. -1 (L - 1 of them for each L from 2 to 4) and the source marks at e = -20 .. 2 of
each direction. The marks at e = 0 .. 2 come from runs of the previous block that reach past its end,
and are ORed with those of the current block. Reset clears all of them.

The limits follow the noise. Each polarization keeps the level R of its own residuals::

   R <- R + Σ_{i=0..7} min(|ρ(i)|, 127) - (R >> s)

R has the width and leak s of the excursion level and is updated after the same blocks (lanes 0 to 7
of that polarization all usable, no ``low_power`` on them). A change of setting restarts R as it
restarts the excursion level, and reset sets it to all ones. The limits come from the sum of both
levels, Λ = (RX >> s) + (RY >> s), 11 bits::

   TL = min(max(((Λ · CL) >> 6) - KL, FL), 1536)

=== ====== ====== ====== ===================================================
L   CL     KL     FL     Floor per symbol and polarization
=== ====== ====== ====== ===================================================
1   48     0      192    17°
2   110    676    384    17°
3   131    765    576    17°
4   143    695    768    17°
=== ====== ====== ====== ===================================================

The limits are formed from R after the valid block two before, exactly as the excursion limit is. A
block is compared against the limits formed for the valid block before it, or against 1536 for every
L when its own window or modulation differs from one of the two valid blocks before it. Reset sets the
held limits to 1536. A limit of 401 or more switches its run length off, since no clamped term
exceeds 400, so a limit at 1536 leaves only 4-symbol runs near the boundary.

On a quiet link every limit rests on its floor, and a single symbol 20° or more from a quarter turn
on both polarizations is flagged. The walk of the laser over the 9 symbols back to the reference (about
3° rms at a linewidth times symbol period of 5·10^-5) is common to the symbols of a run and does not
average out over it, so every floor is the same 17° per symbol. Lower floors for the longer runs let the
walk flag a few symbols in 10^5 at 20 to 22 dB. With noise the levels rise, and the runs of 1
and 2 symbols switch off first: at 14 dB Λ is about 645, so T1 is about 484 (off), T2 434 and T3 and
T4 rest on their floors. At the SNR of BER 10^-3 Λ is about 910, T1 and T2 are off (T2 stays above
the 800 that two clamped terms reach) and T3 is about 1100. The offsets KL make T2 to T4 rise faster
than the noise of their sums. Near the decision boundary the noise of a run at 10 dB has a longer tail
than a scaled copy of the 14 dB noise, and at 14 dB the limits should sit as close to their floors as
the cost there allows, since the floors are what keep a quiet link free of flags.

For example, a +50° excursion over symbols k and k+1 on a quiet link folds to -40°, so c is about
-455 on each of them, clamped to -400, and S↓2(k) = -800, far past T2 = 384. The rising sum takes both
as +400 and reaches 800 as well, but only the fall is a source, since the rise holds folded values.
Both symbols lean down and are flagged, and the rises that follow from the estimate's own lag are
echoes of the falling source that ends at k+1. A single symbol turned by 60° (c about -340) fires
fall1 on its own.

We chose the sum over both polarizations after measuring the alternatives on the model. With one
polarization the noise of a 3-symbol run at 14 dB reaches a 30° run about once in 1,000 runs, so no
limit both catches such runs and keeps the erasure small. Taking the residual against the estimate
N + 1 symbols back at N = 4, instead of 9, took out part of the laser walk but let the estimate reach
the later symbols of a longer run, which then went unflagged. A residual against the mean of the
estimates before and after the run would take out the walk as well, but the estimate after a run at
the end of a block needs input that arrives only with the next block, so it would change the latency.

``make measure-cpe-lean`` runs the model (65 lanes, linewidth times symbol period 5·10^-5) on three
kinds of link. The cost comes from 97,500 symbols a point. Its erased share counts both outputs under
the frame unit's rules as far as they need no pilots: an interval goes whole when it holds an excursion
flag of its output, or a flag of one output followed by a flag of the other in the next interval, and
otherwise from its first flag to its last with two more on each side. With PDL after the noise both
polarizations see the same SNR. With 3 dB PDL ahead of the noise on the polarization axes, the
equalizer leaves X 1.25 dB above the stated Es/N0 and Y 1.76 dB below it. The last columns are the
median limits T1 to T4 once the levels have settled.

========== ======== === ========== ========== ========== ========================
Channel    Es/N0    N   Without    Lean adds  Flags per  T1, T2, T3, T4
                        lean                  10^5
========== ======== === ========== ========== ========== ========================
PDL after  9.8 dB   4   0.540 %    0.000 %    0.0        730, 998, 1228, 1481
PDL after  9.8 dB   8   0.049 %    0.000 %    0.0        709, 949, 1171, 1418
PDL after  10.2 dB  4   0.305 %    0.000 %    0.0        704, 937, 1157, 1403
PDL after  10.2 dB  8   0.000 %    0.000 %    0.0        684, 891, 1101, 1342
PDL after  10.5 dB  4   0.171 %    0.000 %    0.0        684, 893, 1103, 1344
PDL after  10.5 dB  8   0.000 %    0.000 %    0.0        665, 848, 1050, 1286
PDL after  10.8 dB  4   0.132 %    0.004 %    2.1        665, 848, 1050, 1286
PDL after  10.8 dB  8   0.000 %    0.007 %    3.1        645, 803, 997, 1228
PDL after  11.0 dB  4   0.115 %    0.004 %    2.1        653, 821, 1017, 1251
PDL after  11.0 dB  8   0.000 %    0.007 %    3.1        633, 776, 964, 1193
PDL after  11.3 dB  4   0.099 %    0.007 %    3.1        634, 778, 966, 1195
PDL after  11.3 dB  8   0.000 %    0.013 %    5.1        615, 733, 913, 1137
PDL after  12.0 dB  4   0.016 %    0.012 %    4.1        591, 678, 847, 1065
PDL after  12.0 dB  8   0.000 %    0.013 %    5.1        573, 638, 800, 1014
PDL after  14.0 dB  4   0.000 %    0.212 %    52.5       484, 434, 576, 768
PDL after  14.0 dB  8   0.000 %    0.140 %    28.8       469, 399, 576, 768
PDL ahead  10.5 dB  4   1.803 %    0.000 %    0.0        700, 929, 1146, 1391
PDL ahead  10.5 dB  8   0.255 %    0.000 %    0.0        682, 888, 1097, 1338
PDL ahead  11.0 dB  4   0.725 %    0.004 %    2.1        670, 860, 1064, 1302
PDL ahead  11.0 dB  8   0.073 %    0.004 %    2.1        652, 819, 1015, 1248
PDL ahead  11.5 dB  4   0.339 %    0.004 %    2.1        641, 793, 985, 1215
PDL ahead  11.5 dB  8   0.040 %    0.010 %    4.1        623, 752, 935, 1161
PDL ahead  12.0 dB  4   0.154 %    0.004 %    2.1        612, 728, 907, 1130
PDL ahead  12.0 dB  8   0.000 %    0.016 %    6.2        594, 686, 858, 1076
========== ======== === ========== ========== ========== ========================

Between 10.5 and 12 dB the rule adds at most 0.016% of the symbols on either channel, about 8·10^-5 of
counted BER, and raises up to 6 flags in 10^5 symbols, and at 10.5 dB with PDL after the noise it adds
nothing, since the runs of 1 and 2 symbols are off there. It pays at 14 dB instead, where it erases
0.14% to 0.21%.

On a link without excursions only the laser walk and the noise move the residuals. The same target
runs 520,000 symbols a point at 20, 22, 25 and 30 dB, N = 4 and 8, and the rule raised no flag at any
of them. With floors of 14° and 13° per symbol for the runs of 2 to 4 it flagged 3.8 and 1.5 symbols in
10^5 at 20 and 22 dB and N = 4, which the frame unit turns into erased intervals on both outputs.

The excursions of the catch tables pass through root-raised-cosine shaping (roll-off 0.2) and the
matched filter, each stepping at the start of its first symbol's period, so the symbols at its edges
are turned only in part. The target runs 3 events of each size, sign and length on the clean link and
40 at 14 dB, 300 symbols apart after a lead of 3,000 symbols. An excursion counts as harmful when it leaves a wrong decision on
either output, and as caught when every wrong decision lies within 2 symbols of a step flag of its
output, the span that the frame unit erases. An excursion after which the estimate keeps another
quadrant needs only a flag. The effective fold of a symbol is the distance of its rotation at the
symbol centre, after the shaping, from the nearest quarter turn. The tables give harmful, then
caught, on a clean link:

= ========= ====== ====== ====== ====== ====== ======
N Excursion 1 sym. 2 sym. 3 sym. 4 sym. 5 sym. 6 sym.
= ========= ====== ====== ====== ====== ====== ======
4 40°       0, 0   0, 0   0, 0   0, 0   0, 0   0, 0
4 50°       0, 0   2, 2   6, 6   6, 6   6, 6   6, 6
4 60°       6, 6   6, 6   6, 6   6, 6   6, 6   6, 6
4 65°       6, 6   6, 6   6, 6   6, 6   6, 6   6, 6
4 100°      6, 0   6, 0   6, 0   6, 1   6, 0   6, 0
4 110°      6, 1   6, 4   6, 6   6, 4   6, 6   6, 6
4 120°      6, 3   6, 6   6, 6   6, 6   6, 6   6, 6
4 125°      6, 3   6, 6   6, 6   6, 6   6, 6   6, 6
4 140°      6, 6   6, 6   6, 6   6, 6   6, 6   6, 6
4 150°      6, 6   6, 6   6, 6   6, 6   6, 6   6, 6
8 40°       0, 0   0, 0   0, 0   0, 0   0, 0   0, 0
8 50°       0, 0   4, 4   6, 6   6, 6   6, 6   6, 6
8 60°       6, 6   6, 6   6, 6   6, 6   6, 6   6, 6
8 65°       6, 6   6, 6   6, 6   6, 6   6, 6   6, 6
8 100°      6, 0   6, 0   6, 0   6, 0   6, 0   6, 0
8 110°      6, 1   6, 4   6, 5   6, 4   6, 6   6, 4
8 120°      6, 3   6, 6   6, 6   6, 6   6, 6   6, 6
8 125°      6, 3   6, 6   6, 6   6, 6   6, 6   6, 6
8 140°      6, 6   6, 6   6, 6   6, 6   6, 6   6, 6
8 150°      6, 6   6, 6   6, 6   6, 6   6, 6   6, 6
= ========= ====== ====== ====== ====== ====== ======

On the clean link every harmful excursion whose wrong decisions reach an effective fold of 25° or more
was caught, 226 of 226 at N = 2, 234 of 234 at N = 4 and 236 of 236 at N = 8. That covers every
excursion at 50°, 60°, 65°, 140° and 150° that turned data, down to single symbols. The misses all
lie below 25° (see the limits below).

At 14 dB:

= ========= ====== ====== ====== ====== ====== ======
N Excursion 1 sym. 2 sym. 3 sym. 4 sym. 5 sym. 6 sym.
= ========= ====== ====== ====== ====== ====== ======
4 40°       15, 4  23, 21 29, 27 28, 28 29, 29 27, 27
4 50°       40, 23 69, 67 73, 73 76, 76 76, 76 80, 80
4 60°       76, 37 80, 79 80, 79 80, 80 80, 80 80, 79
4 65°       78, 30 80, 69 80, 76 80, 79 80, 76 80, 75
4 100°      80, 4  80, 5  80, 2  80, 2  80, 3  80, 4
4 110°      80, 4  80, 16 80, 27 80, 52 80, 50 80, 46
4 120°      80, 10 80, 52 80, 65 80, 73 80, 80 80, 80
4 125°      80, 24 80, 66 80, 76 80, 80 80, 79 80, 80
4 140°      80, 29 80, 72 80, 80 80, 80 80, 80 80, 80
4 150°      80, 20 80, 71 80, 78 80, 80 80, 80 80, 79
8 40°       14, 7  27, 26 44, 43 61, 61 51, 51 46, 46
8 50°       43, 31 72, 72 77, 77 79, 79 80, 79 80, 80
8 60°       75, 48 80, 80 80, 80 80, 80 80, 79 80, 80
8 65°       79, 46 80, 72 80, 79 80, 78 80, 76 80, 75
8 100°      80, 6  80, 5  80, 2  80, 4  80, 2  80, 3
8 110°      80, 4  80, 18 80, 32 80, 45 80, 46 80, 38
8 120°      80, 15 80, 59 80, 68 80, 78 80, 80 80, 79
8 125°      80, 27 80, 71 80, 76 80, 80 80, 79 80, 79
8 140°      80, 44 80, 77 80, 80 80, 80 80, 80 80, 80
8 150°      80, 37 80, 74 80, 79 80, 79 80, 80 80, 79
= ========= ====== ====== ====== ====== ====== ======

At 14 dB the runs of 3 to 6 symbols 30° or more from a quarter turn (40°, 50°, 60°, 120°, 125°, 140°
and 150° where they turned data) were caught 1,984 times in 2,018 at N = 4 and 2,091 times in 2,118 at
N = 8, and 1,982 in 2,046 at N = 2. Of the misses, 29, 21 and 52 carried no flag at all. They are runs
whose symbols the shaping leaves 20° to 25° from a quarter turn (most of them at 120°), symbols that
noise of 3 to 4 standard deviations on one polarization takes past the half period, and single wrong
decisions just after the return, where the estimate has followed the excursion. T3 and T4 already rest
on their floors at 14 dB. Runs of 1 symbol are left to the clean link, since T1 is off at 14 dB, and
runs of 1 and 2 symbols together are caught 575 times in 943 at N = 4 (463 in 929 at N = 2, 668 in 951
at N = 8).

Limits of the lean rule
~~~~~~~~~~~~~~~~~~~~~~~

* A symbol whose effective fold is below about 25° cannot be told from the walk of the laser over 9
  symbols and the noise, yet it turns data when its rotation lies between 45° and 135°. This is a limit
  of the frame format, as 90° and 180° excursions are. Short excursions of 100° to 125° are the usual
  case, since the shaping and the neighbouring symbols put a single symbol at 125° anywhere from about
  98° to 125°. On the clean link of ``make measure-cpe-lean`` at N = 4, 80 of the 314 harmful
  excursions had no wrong decision at 25° or more, 26% of them were caught anyway, and the other 50
  leave wrong symbols with normal LLRs. Excursions at 100° were caught 1 time in 36, at 110° 27 times
  in 36, and at 120° and 125° 33 times in 36 each.
* At 14 dB 1.3% to 3.1% of the runs of 3 to 6 symbols 30° or more from a quarter turn leave a wrong
  decision more than 2 symbols from a flag, and 1.0% to 2.5% carry no flag at all (table above). A few
  of them are lost to the echo rule: a run that noise makes a source up to 20 symbols before an
  excursion drops the excursion's runs of the other sign, and from 5 symbols on also those of its own
  sign that hold a folded value below 464. A
  third to a half of the runs of 1 and 2 symbols go unflagged.
* Lean flags go to both outputs, so two lean flags in consecutive intervals erase the first interval
  whole on both outputs through the frame unit's support rule. This is counted in the cost table.
* At the lower rates the laser walk over 9 symbols raises the noise of every run, and the rule costs
  more there. The target does not measure those rates.

Phase and decision
~~~~~~~~~~~~~~~~~~

The unwrapped estimate is γ = {n_b[1:0], f[8:1]} for QPSK and γ = {n_b[0], f} for BPSK, a 10-bit
fraction of a turn. Because the QPSK estimate includes the π/4 of the constellation (equation 2.15),
the carrier phase put out is:

============= ======================= ============================================
Mode          ``phase``               ``decision``
============= ======================= ============================================
QPSK          γ - 128 (mod 1024)      d[9:8] with d = 2ψ - γ + 128 (mod 1024)
BPSK          γ                       {d[9], 0} with d = 2ψ - γ + 256 (mod 1024)
============= ======================= ============================================

So ``decision`` is the quadrant number q of the conventions whose symbol angle lies nearest to ψ
minus ``phase``, and ``data`` times e^(-j·phase) puts QPSK symbols at π/4 + qπ/2.

Output
------

============ ==============================================================================
Field        Content per output lane
============ ==============================================================================
valid, tag   Valid and tag of the input block that produced the output block
data         Input symbol, delayed (0 for an absent symbol)
flags        Input flags (only ``erased`` for an absent symbol)
phase        Unwrapped carrier phase, 10-bit fraction of a turn
decision     Quadrant number
============ ==============================================================================

Decision-directed error
-----------------------

The error of a symbol is the decision point in the estimator frame, rotated back by the carrier
phase and the NCO phase, minus the equalizer output. The equalizer output y is the input z rotated
back by the NCO phase φ, so the error is (d·e^(j·phase) - z)·e^(jφ). The decision radius is 256 LSB
of the symbol format, which must match the amplitude to which the equalizer normalizes. We compute::

   α  = γ + 256·decision (mod 1024)            angle of d·e^(j·phase)
   r  = P(α) - 2z                              half-LSB units
   err = sat10( floor( (r · P(φ) + 512) / 1024 ) )

P(a) = (round(512 cos(2πa/1024)), round(512 sin(2πa/1024))) comes from a quarter-wave table of 257
entries (round half up). The product r·P(φ) uses the three-multiplier form of appendix A.5. ``err``
is in LSB of the symbol format and saturates at -512 and +511 per component. ``err_valid`` is 0 for
an absent symbol and for one that carries ``sat`` or ``burst``, because the equalizer's gradients skip
both.

Error lane j of the block with tag t is output lane j of that tag. It belongs to the equalizer output
symbol (t, j - 8) for j >= 8 and (t - 1, LANES - 8 + j) for j < 8.

Latency and pipeline
--------------------

``out`` follows the input block by ``CPE_LAT`` = 16 cycles and ``dd_err`` by ``CPE_ERR_LAT`` = 24
cycles, whatever the bubbles. Every stage holds at most two narrow adds or one multiply.

===== ============================================================================
Cycle Stage
===== ============================================================================
1     q, m, n
2     Bit reduction
3     Angle table, ψ, θ, R, clean bit. The history takes the block at the end of this cycle
4-7   Tree levels A1 to A4
8     Window select by N
9     Final cell
10    Hold, rounding
11    Jump numbers and step flags
12    Prefix sums
13    Carry, n_b
14    Phase and decision, u
14    Lean residuals ρ and their sum c over both polarizations
15    Excursion movement \|ν\|, lean run sums and own lean, capped \|ρ\|
16    Excursion and lean limits and flags, capped sums
17    Level updates (no output waits for them)
15-16 Output alignment
15-21 Error: angle α and NCO phasor, decision point and coefficient sums, r,
      pre-add, products, post-adds, rounding
22-24 Error alignment
===== ============================================================================

The hold is a parallel prefix over the lanes that finds the nearest lane with a clean window at or
below each one. Each of its levels is a 2:1 select, and its 7 levels in the full build take about as
long as one narrow add, so they share cycle 10 with the rounding. The unwrap carry, the carried estimate
of the hold and the excursion level are the recursions that close in one cycle. Cycle 16 sums the 8
capped magnitudes of 7 bits and, beside it, forms the limit from the level by a constant multiply of
10 bits by 7 bits and a clamp, and compares. Cycle 17 updates the level from the registered sum, two
adds of 10 + s bits. The limit of a block must come from a fixed number of earlier blocks, or the
flags would depend on the bubbles: when the block before came in the previous cycle, its update is
still in cycle 17 and the level register holds the value after the block two back, and when a bubble
came between, that value is kept in a second register (``level_before``) loaded at each update.

The lean rule follows the same plan. Cycle 14 forms ρ of both polarizations, one 9-bit subtract,
and combines them into c with a sum and, beside it, compares of both residuals with ±144 that select
±512. Cycle 15 folds and clamps c for each direction and sums the runs, the pairs first and then the runs of 3 and
4, two adds of 11 and 12 bits. In cycle 16 the registered limits are compared with the sums, and the
source marks, echo windows and own lean give the flag, which is merged with the step flag into the
output register. Beside it, the four limits for the next block are formed from Λ by constant
multiplies, offsets and clamps and registered, so no multiply lies in front of the compare. The
levels update in cycle 17 beside the excursion level.

Verification
------------

The testbench in dv/unit/cpe compares the unit with a bit-exact NumPy model written from this
section. It checks every output field, the step and excursion flags apart, the error return, and
the rounded estimate f, n_j and n_b (read from inside the unit), block by block. It also checks
that output and error valid follow the input valid at the fixed latencies. Every test starts from random register contents and runs on a
fixed seed. The model counts the cases it passes through, and a test fails if its corner case did
not occur.

============================== ===============================================================
Test                           Content
============================== ===============================================================
cell exhaustive                Every pair of 8-bit angles under all 16 combinations of R and V,
                               in both input orders. Checks commutativity, the shorter arc for
                               a period of π/2 and of π, and equal inputs returned with R = 1
cell tie and band              The tie at half a period, the edges of the R = 0 band, a
                               reliable input passed, an invalid input ignored
windows (QPSK, BPSK)           Every N from 2 to 8 with phase noise, frequency offset, noise,
                               bubbles, saturated runs, burst flags, and neighbors exactly
                               half a period apart. Requires a tie, a window with R = 0
                               throughout, a window with absent symbols and an average of
                               saturated symbols that its cell marked R = 1
all unreliable                 Blocks in which every symbol is saturated
hold without clean leaf        Saturated blocks from reset on, then runs of saturated symbols
                               across block boundaries and over a whole block, at N = 2, 4
                               and 8 with bubbles. Apart from the model, checks that every
                               output without a clean leaf repeats the phase of the last
                               output with one (or that of a zero estimate after reset) and
                               has no step flag. Requires a held output before the first
                               clean estimate, one after it, and a held run that crosses a
                               block boundary
burst clears reliability       A run of 20 symbols at full scale on a diagonal, flagged
                               ``burst``, ``sat`` or both, with the hold checked as above.
                               Requires a window with R = 0 throughout and, for ``burst``
                               alone, leaves whose R only that flag cleared
burst neighbors                Bursts of 2N-3 to 2N+4 symbols clipped at random angles, with
                               ``burst`` on the two symbols on each side, at N = 4 and 8 in
                               QPSK and N = 4 in BPSK. Apart from the model, checks the hold as
                               above, that exactly L + 4 - 2N outputs of each burst are held,
                               that the estimate never changes its quadrant against the
                               carrier, and that no step or excursion flag comes from a held
                               output or from one compared with a held output. Requires a
                               window with R = 0 throughout
doubt flags                    Noise far below lock SNR at N = 2 to 4, QPSK and BPSK. Requires
                               step and excursion flags, also on output lane 0 and on lanes
                               whose earlier estimate lies in the previous block
carrier excursions             Jumps of 50°, 135° and 90° that return within 20 symbols, QPSK
                               and BPSK, checked against the model. Requires an excursion flag
                               without a step flag
excursion limit                500 quiet blocks, ±60° excursions over 18 symbols, a fade of 256
                               blocks of noise with ``low_power``, two more such excursions 100
                               blocks after it, a train of short excursions (below), then 300
                               noisier blocks, at N = 4 and N = 2. Apart from the model, checks
                               that every long excursion is flagged on both polarizations.
                               Requires a limit at the floor, one between floor and ceiling, a
                               level held over low power, a flag from the estimate of N = 4 at
                               N = 2, and a flag of the lean rule alone
short excursions               300 blocks at 10.2 dB and N = 8, where at most one symbol in 1,000
                               may carry a lean flag that no other rule raises. Then, as in the
                               excursion limit test, returning excursions of 40°, 50°, 60° and
                               140° over 2, 3, 5 and 8 symbols, both signs, in random order, on a
                               quiet link (noise 0.05 of the amplitude) after 300 blocks. Apart
                               from the model, checks that every wrong decision of an excursion
                               folded 40° and 2 or more long, or folded 30° and 3 or more long,
                               lies within 2 symbols of a step flag, that no step flag lies in
                               the 8 symbols before an excursion or 12 or more after its end, and
                               that an excursion after which the estimate keeps another quadrant
                               carries a flag. Requires a lean limit at its floor and a lean
                               flag from a run that started in the previous block
single-symbol excursions       Clean link (no noise, linewidth times symbol period 5·10^-5),
                               N = 4, after 300 blocks: returning excursions of 1 and 2
                               symbols at 50°, 60° and 140°, both signs. Apart from the model,
                               checks that every one leaves wrong decisions, that each lies
                               within 2 symbols of a step flag, and that no step flag lies in
                               the 8 symbols before an excursion. Requires a 1-symbol run at
                               its limit
three-symbol runs at 14 dB     14 dB, N = 4, after 600 blocks: eight returning excursions of
                               3 symbols at 60° and 120° (30° from a quarter turn), both
                               signs. Apart from the model, checks that every wrong decision
                               lies within 2 symbols of a step flag
opposed polarizations          Quiet link, N = 4, after 300 blocks: pairs of symbols turned by
                               -18° on X and +30° on Y (both ways round, both signs), and by
                               +42° and -42°. Apart from the model, checks that the first
                               pairs raise no step flag within 8 symbols before and 12 after,
                               and that both symbols of every near-half pair are flagged.
                               Requires a move of Y by a period
slip on a block boundary       A wrap of the estimate at output lane 0, which needs the carry
                               from the previous block, and π/2 jumps on input block boundaries
clipped burst                  Full-scale clipped blocks followed by very small symbols, with
                               errors that saturate
configuration change           N (0 to 15) and modulation changed between blocks, no reset.
                               Requires a restart of the excursion level
reset under traffic            rst_n in mid-stream, then a block in the first cycle after it.
                               Then 24 resets with blocks in flight at every pipeline depth,
                               each followed by a saturated lead of up to two blocks and a
                               carrier phase stepped round the turn in 15° steps, at N = 2, 4,
                               6 and 8, QPSK and BPSK. Checks the hold as above, that neither
                               the first clean estimate nor the outputs before it have a jump
                               number or step flag, and that no excursion flag comes within 8
                               outputs of it
============================== ===============================================================

A checker bound to the unit asserts that output and error valid follow input valid at the fixed
latencies, that output and error tags are those of the input block, that valid output tags advance
by one, and that ``err_valid`` is low for every symbol with ``sat`` or ``burst``.

``make test-cpe`` runs the cell tests and the 9-lane build (about two minutes on two cores).
``make test-cpe-full`` runs the same tests on the 65-lane build with shorter traffic and is not
part of CI, because its simulator build takes 10 to 20 minutes.

=============================== ====== ======= =====================================
Run                             Tests  Passed  Line and branch coverage of the unit
=============================== ====== ======= =====================================
test-cpe-cell                   2      2       not measured
test-cpe-reduced (9 lanes)      17     17      not measured since the doubt flags
test-cpe-full (65 lanes)        17     not run not run with the lean rule of runs of 1
                                               to 4 symbols
=============================== ====== ======= =====================================

The 9-lane run takes 109 µs of simulated time on seed 1.

An elaboration of the 9-lane unit found no latch, combinational loop or multiply driven net. Not
run yet: the formal proof of the cell, synthesis and timing of the unit.

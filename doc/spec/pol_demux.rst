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
are driven to zero. ``control.eq_singular`` and ``control.eq_false_lock`` are driven low because
the singularity and false-lock detectors are not built in this release.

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

The flags of output symbol n follow the main taps only: ``sat`` and ``low_power`` are the OR over
both polarizations of the input flags of symbols n - 1 and n (samples 2n - 1, 2n, 2n + 1). The
other flag bits are zero, and both polarizations carry the same flags.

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
short. The rate adapter never does this, and a checker asserts the cadence.

The tap-input windows of the gradient lanes are kept in a 64-word buffer (``scv_ram_1r1w``), one
word per group, at address ``(tag·F + g) mod 64``. A word holds the G windows, the saturation flag
of each symbol, the tag, F and g. Group g of the input block in cycle c is written in cycle
c + 1 + g. A second buffer with the same addresses keeps the G output symbols of the group, written
when the output-side group is issued.

Error and gradient
------------------

The gradient term of one symbol is e_p · conj(z_q(2n - 4 + i)) for every filter pq and tap i. Terms
of saturated symbols are zero in every gradient and statistic, and DD terms whose ``err_valid`` is
low are zero for that polarization.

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

A free-running 3-bit period counter starts at 0 after reset or seeding. At the end of each cycle in
which it is 7, the accumulated sums A (including that cycle's terms) are dumped and the
accumulators restart. With s equal to ``cfg.cma_step`` (CMA) or ``cfg.dd_step`` (DD), sampled with
``ctrl.eq_dd`` in that cycle, the long taps become

   w_long = sat18( w_long + floor((A + 2^(s-1)) / 2^s) )    (A itself for s = 0)

two cycles after the dump, if ``ctrl.eq_run`` was high and ``ctrl.hold`` low in the dump cycle. In
CMA the Y row is replaced in the same cycle by the time-reversed conjugate orthogonal complement of
the new X row, with each component saturated:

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

Control
-------

================================= ==============================================================
Signal                            Effect
================================= ==============================================================
``ctrl.eq_run``                   Enables adaptation; low skips every update
``ctrl.hold``                     Freezes the taps (updates are skipped), the filter runs
``ctrl.eq_dd``                    Selects DD (high) or CMA (low) for gradients and step
``ctrl.cold_start``,              While high, the long taps are loaded with start matrix
``ctrl.eq_reseed``                ``ctrl.eq_seed`` in the center taps and zero elsewhere; the
                                  period counter, accumulators, convergence count and every
                                  gradient term in flight are cleared
``cfg.rate``                      F for the gradient lanes; a change must come with a cold start
``cfg.cma_step``, ``cfg.dd_step`` Update shift s
================================= ==============================================================

The four start matrices form a regular tetrahedron on the Poincaré sphere, so that no two of them
are orthogonal and successive re-seeds start from clearly different polarization states. Each
satisfies the CMA constraint. The X row (xx, xy) in long units is:

===== ================= ========================
Seed  xx                xy
===== ================= ========================
0     32768             0
1     18919             26755
2     18919             -13377 + j23171
3     18919             -13377 - j23171
===== ================= ========================

The Y row is (-conj(xy), conj(xx)). Reset loads seed 0.

Statistics
----------

Over the same 8-cycle periods we sum, from the output side of every gradient lane that is not
saturated: the dispersion \|R2 - \|y_x\|²\| of the X output and its count N, the powers
Σ\|y_x\|² and Σ\|y_y\|², and the output cross-correlation Σ y_x·conj(y_y). From the DD slots we sum the
correlator K_pq = Σ y_p·conj(d_q) with d = y + e (equation 5.10). The center-tap determinant
w_xx[4]w_yy[4] - w_xy[4]w_yx[4] and the norm Σ\|w_pq[4]\|² of the short center taps are formed every
cycle, so that the normalized determinant 2\|det\|/norm can be compared without a divide. These are
internal signals for the detectors of the next release.

``control.cma_converged`` is set when, for 16 consecutive periods, N > 0 and the dispersion sum is
below N·R2/2 (mean dispersion under half the radius squared). One failing period clears the count,
and so does seeding. Only the X output counts, because in CMA the constrained Y row has the same
gain as X and cannot equalize PDL, so with 3 dB PDL the Y output sits about 3 dB off the radius
until DD takes over.

DP-BPSK
-------

Acquisition in BPSK mode is not built in this release, and the unit runs the QPSK algorithms
whatever ``cfg.modulation`` says. The rule that will come is this. In BPSK, CMA cannot separate the
polarizations, because a real rotation of two BPSK signals keeps a constant modulus. Acquisition
will therefore add a term that maximizes \|⟨y_k² · conj(y_(k-1)²)⟩\| per output, and the unit will
not leave CMA until that magnitude exceeds a minimum value that the register set will hold.

Verification
------------

The unit testbench drives a wrapper with flat ports and compares every output and every long tap
after every update with the bit-exact model in ``dv/unit/pol_demux``, with the error of every DD
slot returned by the testbench 32 cycles after our output with the lane mapping above. A checker
asserts the fixed latency, the tag, the cadence, that every DD pair's window tag and lane equal the
error's, the constraint after CMA updates, and that the unbuilt detector outputs stay low.

================================== ===============================================================
Test                               What it covers
================================== ===============================================================
test_cma_bubbles                   CMA at full rate with random bubbles and saturation flags
test_dd_cadence_full               CMA then DD at full rate with bubbles
test_dd_cadence_half               CMA then DD in the /2 cadence
test_dd_cadence_quarter            CMA then DD in the /4 cadence
test_control                       hold, eq_run low, reseed with every seed, cold start, steps
test_reset_mid_traffic             rst_n in mid-traffic and a block in the first cycle after it
test_convergence                   3 dB PDL and an arbitrary Jones matrix, CMA then DD
test_reseed_restarts_convergence   A re-seed while converged clears the count, and
                                   cma_converged returns only after 16 new periods
================================== ===============================================================

The make target ``test-pol_demux`` runs the reduced build (9 lanes, G = 2), where the tests use
``cma_step`` = 6 and ``dd_step`` = 7 so that the loop moves as fast in cycles as the full build does
at the defaults. All eight tests pass with every output block and every tap update equal to the
model. In the convergence test (arbitrary Jones matrix, 3 dB PDL, 20 dB SNR) the outputs reach
19.0 and 13.7 dB SINR after 2,500 cycles of CMA, the second one limited by the constraint, and
18.9 and 21.1 dB after 2,500 cycles of DD. The full build has been linted but not simulated, and
the singularity and false-lock detectors, DP-BPSK acquisition and synthesis timing are not done.

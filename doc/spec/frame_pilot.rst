Frame and pilot unit
====================

The frame unit (``scv_frame_pilot``) finds the frame in the symbol stream from the phase estimator,
resolves polarization swap and the quadrant ambiguity of each polarization, and checks every pilot
for a cycle slip. Every symbol leaves marked as training, pilot or payload, with the swap undone, the
quadrant correction applied to its decision and phase, and an erasure mark wherever the pilots cannot
vouch for its rotation. The demapper does the final rotation with the phase field we hand on.

We work on blocks of ``LANES`` symbols per polarization (65 in the full build, 9 in the reduced one).
Every decision about a block is taken at a chain stage 11 cycles after the block is registered,
while the symbols themselves wait in a delay line of whole valid blocks. The delay is long enough that
each interval leaves only after every pilot that can change its correction or erasure has been judged.

Ports
-----

================== ========= ==========================================================================
Port               Direction Use
================== ========= ==========================================================================
``in``             sink      Symbol blocks from the phase estimator: data, unwrapped phase, decisions
                             as quadrant numbers, flags and tag
``doubt``          sink      Doubt flag of every input symbol, from the phase estimator, with ``in``
``out``            source    Marked and corrected symbol blocks to the demapper and the monitor tap
``control``        modport   ``frame_pilot`` view of the control interface (tables below)
``LANES``          parameter Symbols per block and polarization
================== ========= ==========================================================================

================================ ========= ===============================================================
Control signal                   Direction Meaning
================================ ========= ===============================================================
``ctrl.frame_run``               in        Search and lock are allowed. Low forces the search state
``ctrl.frame_warm``              in        A single detection at or above the warm threshold locks
``cfg.modulation``               in        QPSK or BPSK tables and quadrant set
``cfg.frame_miss_limit``         in        Consecutive missed training words that end frame lock
                                           (0 acts as 1)
``cfg.diff_decode``              in        Differential decoding from the next frame on
``frame_locked``                 out       Lock state at the chain stage
``frame_boundary``               out       One-cycle pulse, in lock, two cycles after the block holding
                                           frame symbol 0 is presented at the input
``lock_lost``                    out       One-cycle pulse when the lock-quality rule ends the lock
``slip_event``                   out       One-cycle pulse for a block in which a slip was confirmed on
                                           either polarization
``pilot_count[p]``               out       Pilots of output polarization p judged in this block (0 to 3)
``pilot_error_count[p]``         out       Those of them whose hard offset disagreed with the correction
                                           in force
``pilot_event[p]``               out       ``pilot_count[p]`` is not zero
``pilot_error[p]``               out       ``pilot_error_count[p]`` is not zero
``quadrant_x``, ``quadrant_y``   out       Correction in force per output polarization, quarter turns
``pol_swap``                     out       Input X carries the transmitted Y polarization
================================ ========= ===============================================================

A block of the full build can hold up to three pilots, and the reduced build at most one. Every
status output leaves a flip-flop. The four pilot outputs, ``slip_event``, ``lock_lost`` and
``frame_locked`` are loaded together, one cycle after the chain stage, from the same next-state
values, so ``pilot_event[p]`` is high exactly when ``pilot_count[p]`` is not zero and both line up
with ``slip_event``. ``frame_locked`` is loaded from the next lock state, so it changes in the same
cycle as a decode of the state register would. These registers add no cycle to any status output
that the supervisor and the monitors read.

``frame_run``, ``frame_warm``, ``cfg.modulation``, ``cfg.frame_miss_limit`` and ``cfg.diff_decode``
are registered on entry, so every rule below sees them one cycle after they change. This keeps the control port off
the paths into the slip table and the correlator.

Training-word search
--------------------

Every lane of every block is tried as the last training symbol (frame index 63). For each lane, each
input polarization, each training word and each quadrant offset o, we count the training symbols k
for which ``(decision - expected(k)) mod 4 == o`` over the 64 decisions that end in that lane. The
decisions of the previous 63 symbols are kept in a history register. The expected quadrant of a label
is the Gray mapping in QPSK and ``2 * b1`` in BPSK, where only offsets 0 and 2 can win.

The best offset per polarization and word is the one with the highest count, the lowest offset on a
tie. Two hypotheses are then scored per lane, each out of 128:

* straight: count of input X against word X plus input Y against word Y
* swapped: input Y against word X plus input X against word Y

The lane's hypothesis is the swapped one only if it scores strictly higher. A lane detects when its
score is at least 96 (``TH_COLD``), and a detection is strong when the score is at least 120
(``TH_WARM``). Random decisions score about 42 in QPSK and about 72 in BPSK. A block reports its
first detecting lane, and, separately, both hypothesis scores at the lane where the current frame
position puts index 63.

Frame lock
----------

=========== ======================================================= =========================================
State       Leaves on                                               To
=========== ======================================================= =========================================
search      a detection (the first detecting lane in the block)     locked if ``frame_warm`` and strong,
                                                                    confirm otherwise
confirm     the block where index 63 is due one frame later         locked if that lane scores at least 96
                                                                    on the stored hypothesis, search if not
locked      index 63 due: hit, or miss number ``frame_miss_limit``  search after the last allowed miss
locked      ``lock_lost`` or ``frame_run`` low                      search
=========== ======================================================= =========================================

A detection in search sets the frame position (the detecting lane holds index 63), the swap and,
when it locks, the quadrant offsets. In lock, the training word is judged on the hypothesis in force
only. A hit takes the new quadrant offsets, a miss keeps the correction and erases the last interval
of the frame. ``frame_run`` low and ``lock_lost`` act in any cycle, also without a block.

When a detection moves the frame position or the swap, the blocks already in the pipeline have had
their pilot lanes picked on the old grid. Their pilots, and those of the block that moved the
position, are not judged. They count as disagreeing for erasure but not for lock quality, and they
are not counted in ``pilot_count``. This only matters on a warm lock at a new position, where the
first intervals of the first frame (up to about 11 blocks of pilots) leave erased. A cold lock has set
the grid one frame earlier. Pilots that are not judged always come right after the lock starts, so
no slip window is open when they arrive.

Pilot measurement
-----------------

Pilots sit at frame index ``64 + 32 k`` for k = 0 to 125. For each pilot and output polarization we
measure, on the symbol of the input polarization that the swap selects:

* the angle of the data by an 8-step vectoring CORDIC in 1/4096 of a turn (atan constants 512, 302,
  160, 81, 41, 20, 10, 5, after folding the left half plane by half a turn), rounded to the 10-bit
  phase grid as ``(z + 2) >> 2``
* the angle error against correction 0,
  ``e = angle - phase - 256 * q - (QPSK ? 128 : 0)`` modulo 1024, where q is the pilot's expected
  quadrant
* the hard offset against correction 0, ``h0 = (decision - q) mod 4``

With a correction c in force, the pilot's hard offset is ``h = h0 - c`` and its wrapped error is
``e(c) = wrap(e - 256 c)`` in (-512, 512]. For a candidate slip of m quarter turns the pilot's gain is

``t(c, m) = |e(c)| - |e(c + m)|``

which is ``|eps| - |wrap(eps - m pi/2)|`` in phase units. Note that ``|e(c)|`` and
``|e(c + m)|`` always have the same parity, so every gain and every window sum is even.

The pilot checker computes ``|e(c)|`` for all four values of c and keeps those of the last three
pilots on the grid. For the window of four pilots that ends at each pilot it forms
``S(c, m) = sum |e_k(c)| - sum |e_k(c + m)|`` and picks, for every c, the best slip m (the largest
sum among m = 1, 2, 3, the lowest m on a tie, and always m = 2 in BPSK) and whether that sum passes its
limit. The chain then only selects these bits with its own c.

======================= ==================== ==========================
Best slip               Limit on the sum     Meaning of the limit
======================= ==================== ==========================
m = 1 or 3 (quarter)    sum > 512            more than pi
m = 2 (half)            sum > 1024           more than 2 pi
======================= ==================== ==========================

A true quarter-turn slip gives about 256 per pilot and a true half turn about 512, so each sum is
twice its limit when the pilots are clean.

The checker also marks a pilot as strong for correction c when ``|e(c)| > 192`` (``STRONG_LIMIT``,
67.5°). A real quarter-turn rotation puts a pilot about 90° off, while noise at the SNR of BER
10^-3 passes 67.5° about 37 times less often than it passes the 45° decision boundary. The strong
flag decides how much a lone wrong pilot erases (below). It plays no part in slip decisions.

A pilot is mixed on an output polarization when its error lies at least 96 (``MIXED_LIMIT``,
33.75°) from the nearest quarter turn, that is when ``e mod 256``, read as a signed 8-bit value, has a
magnitude of 96 or more. A clean or noisy pilot sits near a quarter-turn multiple, and so does a pilot
turned by a slip. An output mixed by a polarization step does not: in the identity-correlation state
it carries ``(s1 + s2) / sqrt(2)``, which lies on an axis, 45° off, for half of the symbol pairs. The
bit of every judged pilot at frame index 64 or later is kept per slot and output polarization in a
table of its own, written one cycle after the chain stage. The erasure rules below use it.

Slip decision
-------------

Each output polarization keeps its correction c, an open window of up to three pending pilots with
their hard offsets, the unexplained flags of the last 16 decided pilots, and a suspect flag. Pilots
are taken in order. A pilot with a nonzero hard offset opens a window when none is open, and the next
three pilots join it, whatever their offsets. A pilot with offset 0 and no window open is decided at
once as agreeing.

The fourth pilot of the window decides it. The window is confirmed when the best slip m passes its
limit and, in BPSK, all four pilots show the hard offset 2. Then the correction becomes ``c + m`` from
the first pilot of the window on, and ``slip_event`` is raised. Each of the four pilots is unexplained
if its own hard offset differs from m.

A window that is not confirmed slides. Its first pilot is decided as unexplained, the following pilots
with offset 0 are decided as agreeing, and the first later pilot with a nonzero offset opens the new
window with the pilots behind it. The new window needs more pilots before it can decide, since the
last one is already in it. So when noise spoils the first window of a true slip, the slip is
confirmed one or more pilots later, and the intervals in between are erased rather than rotated.

A slip confirmed from pilot j leaves the interval before pilot j between two different corrections,
so that interval is erased whole. We never trim it to the symbols just before the pilot, even for a
slip on a block boundary next to the pilot. A one-way jump of 90° at offset 8 of the interval moves
no fourth-power estimate and raises no doubt flag, and an estimator slip without a flag (about a
quarter of them at N = 2) does the same, so the unit cannot tell such a slip from one on the pilot.

Noise can also read the first pilot after a slip back into the old quadrant. For example, a quarter
turn at offset 8 of interval 30 whose pilot 31 reads 35° instead of 90° lets pilot 31 agree, and the
window opens at pilot 32. Interval 30 would then keep the old correction in both of its slots and
leave offsets 11 to 31 rotated. So when a slip m is confirmed from pilot j, we look at the signed
error e of the last pilot decided before it, pilot j - 1, against the correction finally applied to
that pilot. The pilot leans toward the slip when e >= 64 for m = 1, e <= -64 for m = 3, and
``|e| >= 64`` for m = 2, in phase units of 1,024 a turn (64 is 22.5°). A leaning pilot is rewritten
as disagreeing, which erases the two intervals it bounds. In the example, intervals 30 and 31 are
erased. The rewrite changes only the class in the slot. The pilot stays counted as agreeing in the
lock-quality history, and its correction is not changed. The rule applies equally to a window decided
by the training word, where the pilot before the first pending pilot is checked, or pilot 125 when
none is pending. The training word itself never leans, so a window opened at pilot 0 marks nothing.
A pilot that was not judged clears the candidate, since it already disagrees.

A carrier jump on the symbol of pilot j - 1 itself gives the same pilots. Pilot j - 1 reads between
the two corrections, less than 45° toward the slip, and the pilots after it read the slip. The data
before pilot j - 1 are then right with the old correction, and erasing the interval after it is
enough. So a leaning pilot is not rewritten, on either output, when both outputs confirm the same
quarter turn m (1 or 3 in QPSK, 2 in BPSK) from the same pilot j, or from the same pending pilot by
the training word, and pilot j - 1 holds h = 0 in its slot on both outputs. For example, a +90° jump
on pilot 30 that both outputs read at 35° is confirmed from pilot 31 on both. Pilot 30 stays
agreeing, and only interval 30 is erased, by the change of correction. The rewrite stays in every
other case: a slip confirmed on one output only (an estimator slip), different slips on the two
outputs, different first pilots other than the split below, or h not 0 on either output. The
first example on both outputs at once, a carrier jump early in interval 30 whose pilot 31 noise reads
back below 45° on both, is then taken as a jump on pilot 31 and leaves offsets 11 to 31 of interval
30 rotated (see the limits).

By the design review's estimate, a clean pilot j - 1 leans 22.5° toward the slip in about 4% of
confirmed slips. That costs one interval more for a slip on one output, but nothing for a carrier
jump that both outputs confirm from the same pilot.

The two outputs can also split on a pilot j that the carrier turns at. One of them reads it 45° or
more toward the slip and confirms from it (the early output), and the other reads it less and
confirms from pilot j + 1 (the late output). By the design review's estimate a quarter turn at a pilot's centre does this in
about half of the cases on a clean link, because the pilot's reading depends on its neighbours' data,
which differ between X and Y. The carrier is common, so we decide on the mean of both readings.
When both polarizations take a pilot, the slot gets two pair bits: the sum of the two signed errors, each against its own output's correction in force at that moment, is at least 256
(up), or at most -256 (down). That is a mean of 45° toward m = 1 or m = 3. The split is resolved when
the late output confirms a quarter turn m in QPSK from pilot j + 1 (or by the training word, with
pilot 126 as pilot j + 1), the early output's correction changes by the same m at pilot j, pilot j
holds h = 0 in its slot on the late output and h = m on the early one, and the reads show a straddled
pilot: the late output's pilot j leans toward m (22.5° or more, the lean limit of the slip decision), or
the early output's pilot j is not strong against its old correction (``|e(c)| <= 192``). The carrier
step inside the pilot's period adds interference from the neighbouring symbols at right angles to the
45° line, and the neighbours differ between X and Y, so the two reads of one pilot can lie more than
45° apart. For example, a -90° turn 0.1 symbol after the centre can be read at -4° on X and -60° on Y.
When the late read does not lean, the early one is at most 67.5°, so the sum stays below 256 and such a
pilot is always taken as old. One output reading a pilot a whole quarter turn off while the other reads
it near its old quadrant is what an estimator slip on that polarization, or a pilot error of 90°, looks
like, and the mean of 45° would then decide either way. So a late read below 22.5° with a strong early
read keeps both intervals erased.

* Below 45° toward m, pilot j is old on both. The early output's slot of pilot j is rewritten with
  its old correction and as agreeing, and pilot j is not rewritten as leaning on the late output.
  Both outputs then change at pilot j + 1, and only interval j is erased.
* At 45° or more, pilot j is new on both. The late output's slot of pilot j is rewritten with its
  new correction. Both outputs then change at pilot j, only interval j - 1 is erased, and pilot j's
  disagreement is not held against interval j (the jump on a pilot, under the erasure rules).

For example, a +90° turn at the centre of pilot 20 read at 35° on X and 50° on Y is confirmed by Y
from pilot 20 and by X from pilot 21. The mean is 42.5°, so only interval 20 is erased. Read at 40°
and 60°, the mean is 50°, X takes the new correction from pilot 20 on, and only interval 19 is erased.
Read at 20° and 53°, X does not lean, but Y is not strong, so pilot 20 is old on both and only interval
20 is erased. Read at 17° and 78°, the outputs stay apart and intervals 19 and 20 are erased.
The same rule serves a jump at offset 8 of interval 19 whose pilot 20 noise reads back to 40° on X
alone. With Y at 90° the mean is 65°, and interval 19 alone is erased. The rewrite comes with the
decision from pilot j + 1, which is also when pilot j is rewritten as leaning, so intervals j - 1 and
j are still in the delay line (see the delay line below). The pair bits are selected in the step that
takes the pilot, and the decision from pilot j + 1 always comes in a later block. A decision of the
early output in the same block as the late one's, one pilot earlier, is taken from the step itself
rather than from the table. Half-turn slips and BPSK are left out, and there a split still
erases both intervals (see the limits).

The opposite case is a first pilot j that noise moves toward a slip that happens only later in
interval j. For example, pilot 16 reads 55° off where the carrier turns at offset 27 of interval 16.
Pilot 16 opens the window, the turned pilots 17 to 19 confirm it from pilot 16, and pilot 16, whose
offset equals m, would agree. Interval 16 would then take the new correction over offsets 1 to 26,
which the carrier had not yet turned. A pilot turned by a real slip reads about 90° off, so when the
first pilot of a confirmed window is not strong against the old correction (``|e(c)| <= 192``) it is
written as disagreeing, and both of its intervals are erased. As with the leaning pilot, only the
class in the slot changes. A true slip leaves its first pilot that weak about 3% of the time at the
SNR of BER 10^-3, and then costs one interval more. A half-turn window always has a strong first
pilot, since its hard offset is 2. The rule applies equally to a window decided by the training word.

Two examples with a quarter-turn slip in interval 39 (between pilots 39 and 40), all other pilots
clean:

* pilot 41 hit by noise so that it reads offset 0: the sum is about 256 + (2 e - 256) + 256 + 256, well
  past 512, so the slip is confirmed from pilot 40. Pilot 41 disagrees with the new correction and is
  unexplained, so intervals 39, 40 and 41 are erased.
* pilots 40 to 43 all read an error of 192 against the old correction: each gains 128, the sum is 512
  and does not pass. Pilot 40 is unexplained and the window slides to pilot 41, which confirms with
  pilot 44. Pilot 41 is not strong, so intervals 39, 40 and 41 are erased. With one of the errors at
  193 the sum is 514 and the slip is confirmed from pilot 40, which is not strong either, so intervals
  39 and 40 are erased.

Frame end
---------

A window still open when the next training word is judged is decided by that word. A hit with
offset o confirms a slip of ``m = o - c`` from the first pending pilot on, with each pending pilot
unexplained if its hard offset differs from m. A hit with ``o = c`` or a missed word confirms nothing,
and every pending pilot with a nonzero offset is unexplained. A hit with ``o != c`` and no window open
(a slip in interval 125, which no pilot sees) also changes the correction and raises ``slip_event``.

Slip table
----------

Every pilot owns a slot of a 64-entry table per polarization, slot ``(k + 1) mod 64``. The training
word of a frame owns slot 0 and, as pilot 126 of the frame before, slot 63. Both are written together.
A slot holds the correction of the interval that follows the pilot, the pilot's class (agreeing,
weak or disagreeing, below), a suspect flag and the pilot's hard offset h against the correction in
force when the pilot was taken (0 for a pilot that is not judged). The interval after pilot k is
therefore bounded by slots k + 1 and k + 2.

Each step writes the slot of the pilot it takes, and a step that decides a window rewrites the slots
of all pilots of that window. Every slot written by a step gets the suspect flag as it stands at the
end of that step. A pending pilot with a nonzero offset is written as disagreeing, so an interval that
must leave before its window is decided is erased, never rotated.

The slot index of a step is taken from the position carried from the block before, never from the
detecting lane, to keep the correlator's result off the path into the table. A block that moves the
grid on a warm lock therefore writes its pilots, which are not judged, into the slots of the carried
grid. Its pilots on the new grid (frame indices 64 and 96, slots 1 and 2, where the block holds them)
are written as not judged as well, in the same step. The extra slots either belong to the frame that
the move ends, whose symbols leave erased, or are rewritten by their own pilots before any interval
that they bound leaves.

A decided pilot gets its class from the way its window ended. c is the correction before the
decision, and h the pilot's hard offset against it.

================================================ =============================================
Pilot                                            Class
================================================ =============================================
decided at once (h = 0, no window open)          agreeing
in a confirmed window with slip m                disagreeing if h differs from m or, for the
                                                 first pilot, if it is not strong, else agreeing
first pilot of a window that slides              disagreeing if strong, if another pilot of
                                                 the window has the same h, or if the same pilot
                                                 on the other output polarization has the same
                                                 h, else weak
in a window closed by a hit with o = c           h = 0 agreeing, otherwise as the first pilot
                                                 of a sliding window (among the pending pilots)
in a window closed by a hit with o != c          as in a confirmed window with m = o - c
in a window closed by a missed word              disagreeing if h is not 0
pilot before a window, leaning toward its slip   disagreeing (rewritten when the window is
                                                 confirmed), unless both outputs confirm the
                                                 same quarter turn from the same pilot and the
                                                 pilot has h = 0 on both, or the outputs split on
                                                 it and it is old
first pilot of the early output in a split that  agreeing, with the old correction (rewritten
takes the pilot as old                           when the late output confirms)
not judged                                       disagreeing
================================================ =============================================

A weak pilot reads a wrong quadrant with an error of at most 67.5° against the correction, no other
pilot of its window repeats its offset, and the other polarization reads that pilot correctly or
with another offset, which is what noise does. It still counts as unexplained for the lost test and
for the end of the suspect state, but not for its start (below). The same-offset test keeps a true
slip covered when its window slides: the pilots behind the rotation show the same offset, so the
first one disagrees whatever its error. A carrier excursion turns both polarizations alike, so a
pilot that it covers shows the same offset on both and disagrees, even when noise leaves it within
67.5° on each. The other polarization's offset is read from its slot, which was written when that
pilot was taken, always in an earlier step than any decision on it.

For example, pilots 40 and 42 both 55° off on one polarization and the pilots around them clean make
pilot 40 disagree (pilot 42 repeats its offset), and the window then slides to pilot 42, which is
weak because no later pilot repeats it. Intervals 39 and 40 are erased and no suspect state follows.
With pilot 30 60° off on both polarizations, it disagrees on both and erases intervals 29 and 30 on
both, while pilot 80 at +58° on X and -58° on Y stays weak on each (offsets 1 and 3).

Fade hold
---------

A fade that ends before loss of signal is declared can leave the equalizer on a new polarization. Its
pilots then disagree one at a time, and until two unexplained ones fall among the last four the
suspect state does not cover the intervals in between. So we erase from the fade on. The phase
estimator passes the rate adapter's ``low_power`` flag with every symbol. When a block at the chain
stage holds a symbol with ``low_power`` on either input polarization while the lock holds (or starts in
that block), both output polarizations enter the fade hold and their count of decided pilots is
cleared. This happens before the block's training word and pilots are taken.

While a polarization is in the fade hold, every slot written for it carries the suspect flag, so
every interval bounded by such a slot is erased. Every decided pilot that is not excused (see the
lock quality below) adds 1 to the count, which stops
at 16 (``FADE_CLEAR``). At the end of each step, after its slots are written, the hold ends when the
count is 16 and none of the last 16 decided pilots is unexplained, which is the same as 16 agreeing
pilots in a row since the fade. The slots written in that step still carry the suspect flag. We test
once a step rather than after every pilot to keep the test off the path of the slot writes. After a
45° rotation about 56% of the pilots agree by chance, so 16 in a row pass wrongly about once in 10^4
fades.

A lock that starts clears the hold, and the hold does not change the slip rules. A
clean link has no low-power blocks and pays nothing for the hold. A fade costs its own intervals and
the 16 that follow it on each polarization (about 500 payload symbols).

Doubtful estimates
------------------

A slip that the phase estimator makes and takes back before the next pilot touches no pilot, and
neither does a carrier excursion that returns before the next pilot, so the pilot rules cannot see
them. The estimator passes two flags with every symbol (see the phase estimator): ``step`` for an
estimate that stepped too far in one symbol, and ``excursion`` for one that moved too far over the
last 8 symbols. Their limits are given in the phase estimator's section. The two are erased
differently.

A step flag marks the symbol where an unwrapping slip happens, so we erase the span of an interval
from its first flagged symbol to its last, widened by two symbols on each side (``DOUBT_GUARD``) and
clipped to the interval. An estimator slip that returns before the next pilot lies inside that span,
and one that does not return turns the next pilot, which the pilot rules then handle. A slip that
returns after crossing a pilot turns that pilot by exactly a quarter or half turn. The pilot is then
strong about 95% of the time, and otherwise weak with a flag in the intervals on both sides, which
erases both intervals whole. An unwrapping error cannot happen without such a movement.

An excursion flag says less about where the damage lies. The excursion rule looks back 8 symbols
while the estimate lags by up to N, and it often fires on only one edge of an excursion, so the
rotated symbols can start well before the first flag. For example, a 50° excursion on offsets 1 to
12 of an interval at N = 4 and 10.2 dB may first raise a flag at offset 14, on its return. We
therefore erase every interval that holds an excursion flag whole.

A carrier excursion turns both polarizations alike, and the estimate follows it by the same folded
angle on both. Near the excursion limit noise alone decides on each polarization whether the flag is
raised, so one polarization can carry the flag while the other keeps the same rotated symbols with
none. Erasing both outputs for a flag on either would cover that, but it doubles the clean-link cost
of the excursion flags. So a flag erases both outputs only where the other output supports it with a
mixed pilot or a flag in its next interval (see the erasure rules), and otherwise each output reads
the flags of its own input polarization (see the limits).

An excursion can also have started in the interval before the one that holds its first flag. A
flagged entry lies at most 8 + N symbols before the flag, but when only the return is flagged the
leading edge can lie anywhere in the interval before. For example, a 130° excursion on offsets 21
to 31 that returns on the next pilot may first raise a flag at offset 2 of the next interval, 13
symbols after it began. A return can only be flagged that early in an interval when it happened in
the interval before, so when the first excursion flag of the next interval lies at an offset F below
8 + N, the interval before is erased whole as well, unless the estimate has moved for good on both
input polarizations (the moved bits below). A returning excursion leaves the estimate where it stood before it, but a one-way jump of
30° to 60° leaves it moved by the jump's distance to the nearest quarter turn, and then the flag marks
the jump's own leading edge. For example, a +45° jump at offset 6 of interval 26 is flagged from about
offset 9 and erases interval 26 only, and a -30° jump at offset 1 of interval 69 erases interval 69
only. At larger offsets the
return lies in the flagged interval itself, and an excursion that started in the interval before has
turned the pilot between them, which the pilot rules see. N is ``cfg.cpe_n``, registered on entry,
and is taken as 4 below 4, so that the reach also covers an excursion rule run on the N = 4
estimate at the smaller windows.
The first 32 symbols of the training word count as the interval after interval 125 for this rule, and
there any excursion flag erases interval 125, whatever its offset. Frame index 0 is not judged as a
pilot, and a training word with a dozen symbols turned still hits with the correction in force, so an
excursion from late in interval 125 into the word turns nothing that the pilot rules see, and its
return can be flagged as late as word offset 19. Step flags never reach across an interval boundary.

We chose whole intervals rather than a span from the reach before the first flag to the last flag,
because a span misses the excursions whose leading edge raises no flag, as in the examples above. The
price is paid on a clean link, where noise alone raises excursion flags (see the limits below).

The flags of a one-way jump late in an interval can run on across the next pilot. For example, a +40°
jump at offset 28 of interval 77 can be flagged from offset 27 to offset 4 of interval 78. The
jump's own interval is erased by its flags, and the symbols of interval 78 lie at least two symbols
past the jump. So the flags of interval k (slot k + 1) are taken as carried across pilot k, and erase
nothing in interval k (neither whole, nor by span, nor with the other output's support), when all of
these hold on their input polarization:

* the estimate shifted for good across interval k on both input polarizations (the shifted bits of
  slot k + 1, below)
* interval k - 1 holds a flag whose last offset L lies within the excursion reach of its end,
  ``32 - L < 8 + max(N, 4)``, or it holds no flag at all and both outputs change their correction at
  pilot k by the same nonzero number of quarter turns
* the flags of interval k continue that run across pilot k: the first flag of either kind lies at
  offset 0 or 1
* the flags of interval k lie no farther past L than a jump's flags reach past the jump: the last
  excursion flag at an offset o with ``o + 32 - L < 8 + max(N, 4)``, and the last flag of either kind
  with ``o + 32 - L < 12 + max(N, 4)``. When interval k - 1 holds no flag within the excursion reach
  of its end, L is taken as 32, pilot k itself

The jump lies at or before L, so its flags cannot reach farther past L than past the jump. For
example, a +60° jump at offset 28 of interval 40 flagged on offsets 27 to 31 and a +50° excursion on
offsets 6 to 8 of interval 41, flagged there, would pass every test but the third. The excursion's
flags start at offset 6, so they are not carried, and offsets 4 to 10 of interval 41 are erased.

A jump in the last symbols of an interval, or at the start of the pilot's own period, can leave all
of its flags after the pilot. For example, a -70° jump at offset 31 of interval 10 is flagged on
offsets 0 to 4 of interval 11 only. Both outputs then confirm the quarter turn from pilot 11, and we
take that common change in place of the flag before the pilot. It shows that the carrier turned
before pilot 11, which a returning excursion never does, and it erases interval 10 on both outputs
(see the erasure rules), so the jump's own symbols stay covered. The reach is then counted from the
pilot, so at N = 4 the excursion flags of interval 11 may run to offset 11 and the others to offset
15. A change on one output only, or by different turns on the two, carries nothing, and neither does
a change after an interval with a flag that ended early in it. A -70° jump at offset 10 of interval
100 flagged on offsets 11 to 15 has no run that reaches pilot 101, so flags at the start of interval
101 belong to something else.

In a differential frame the common change stands for the flag only when both outputs also read pilot
k at the hard offset of the change (h = m on both). The difference at offset 1 takes pilot k's
decision as its reference, and a jump that steps at the pilot's centre can leave one output's pilot
decision in the old quadrant. For example, a +70° jump at the centre of pilot 41 read at 50° on X and
42° on Y resolves the split new, so both corrections change by +1 at pilot 41, but Y decided the pilot
in the old quadrant and its difference at offset 1 is a quarter turn off. The flags of interval 41
are then not carried, and their span keeps offset 1 erased.

The reach follows from the phase estimator's rules. The excursion rule compares the estimate with the
one 8 symbols before (``EXCURSION_SPAN``), and the estimate of a symbol stops moving N symbols after a
jump, so its flags lie less than 8 + N symbols past the jump. The lean rule compares a symbol with the
estimate 9 symbols before it (``LEAN_BACK``), which stops moving 9 + N symbols after the jump, and a
run of up to 4 symbols (``LEAN_RUN``) can flag a noisy symbol 3 places later, so its flags lie less
than 9 + N + 3 symbols past it. The difference of the two reaches is ``LEAN_EXTRA`` (4). N is taken
as 4 below 4, as for the reach before a flag. With L = 31 at N = 4, the excursion flags of interval k
may therefore run to offset 10 and the others to offset 14, and at N = 8 to offsets 14 and 18.

A returning excursion across pilot k leaves the estimate where it was, and so does an unwrapping slip of
the estimator, so neither lifts anything. A returning excursion that turns data by 45° or more also
turns pilot k, which the pilot rules see. A quarter turn in interval k - 1, which moves no estimate,
followed by a short excursion at the start of interval k changes both corrections at pilot k, but its
flags are not carried, because the estimate did not shift. The rule applies in both modes, in
differential frames to the flagged symbols of interval k and their span. The first interval of a frame
is never lifted, because the training word before it has no doubt entry.

How far the estimate of a symbol after the jump still lags depends on the window. We measured it on
the phase estimator's bit-exact model on a link without noise, for jumps of 20° to 160° at every
position within a 9-lane block. Two symbols past the jump the estimate lagged by at most 0.20 of the
folded angle at N = 4 (9° for a jump folded to 45°) and 0.50 at N = 8 (23°). At N = 8 it was still
0.29 three symbols past and 0.23 four past, because the last cell of the tree passes its reliable
half when the other straddles the jump. A count of the tree's weights gives 3/16 and 11/32 two symbols
past, which the R bits exceed at N = 8. The check was made once and no make target repeats it. These
symbols leave with normal LLRs (see the limits).

A carrier excursion is flagged only as far as the estimate can follow it, by a - 90°·round(a/90°) in
QPSK, so a 90° or 180° excursion leaves no trace at all (see the limits below).

The doubt table holds, per slot and input polarization, a flag bit and the offsets within the
interval (0 for the pilot to 31) of the first and the last flagged symbol. It is written from the
registered input block, on the grid the input side holds (``input_pos``), while that grid is
aligned. A symbol at frame index 64 or later belongs to the slot of its interval,
``index_slot(index)``, which counts the pilot that opens the interval as its first symbol. Training
symbols belong to no slot. For each slot that the block touches, a block that holds the interval's
pilot starts the entry afresh from its own flags. A later block sets the flag bit and the first
offset if the entry had no flag yet, and moves the last offset to its own last flag. The table
takes the block two cycles after the input register.

The table also holds, per slot and input polarization, an excursion bit and the offset of the first
excursion flag, built in the same way from the excursion flags alone. The span entry takes both kinds
of flag. Slot 63 takes, besides interval 62, the excursion flags of the first 32 training symbols,
started afresh by the block that holds frame index 0. Interval 62 has left long before the training
word enters, and the next frame's interval 62 enters long after interval 125 has left.

Step flags get two more bits per slot and input polarization, built in the same way from the step
flags alone: one for a step flag anywhere in the interval, its pilot included, and one for a step flag
on the pilot itself. Only the differential mode reads them.

Two bits per slot and input polarization serve the carried flags. The late bit is set by a flag of
either kind at an offset o with ``o + 8 + max(N, 4) > 32``, within the excursion reach of the
interval's end. The beyond bit is set when the interval's first flag lies past offset 1, by an
excursion flag with ``o + 32 - L >= 8 + max(N, 4)``, or by a flag of either kind with
``o + 32 - L >= 12 + max(N, 4)``, where L is the last flag offset of the interval before. That
interval has ended by the time a block holds this one, so L is final, either in the table or in the
same block. Both bits are built in the same way as the flag bit, and the offsets are compared with N
as it stands when the flags are written. When the late bit of the interval before is clear, whether
it holds a flag or not, L is taken as 32, so the beyond bit then counts the reach from pilot k. The
late bit of the interval before is read from the table, or from the same block where that interval
ends in it.

The moved bit of a slot and input polarization compares the phase field across its interval. The
symbols on the 32-symbol grid (every pilot, and training symbols 0 and 32) pass their phase into a
history of two. When the grid symbol that closes interval k passes (pilot k + 1, or frame index 0 of
the next frame for interval 125), interval k's bit is set when ``(phase - phase_before) mod 256``,
read as a signed 8-bit value, has a magnitude of at least 72 (``MOVED_LIMIT``, 25.3°, the floor of
the estimator's excursion limit), where ``phase_before`` is the phase of the grid symbol two before it
(pilot k - 1). Folding to a quarter turn takes out the estimator's own unwrapping. In DP-BPSK the
estimator unwraps by half turns only, so the difference is taken ``mod 512`` as a signed 9-bit value
instead. A +80° jump moves the BPSK estimate by 228, which a quarter-turn fold would read as -28. For example, a -30°
jump in interval 69 moves the estimate by -85, while a 50° excursion on offsets 27 to 30 of interval
60 moves it by nothing. On the penalty channel the difference has a spread of about 9° to 11° (1
sigma) with nothing moved, about 8° from the laser's walk over the 64 symbols and the rest from the
estimate's noise at both ends.

The bit also needs the shape of a one-way move. A jump leaves pilot k somewhere between pilots k - 1
and k + 1, while an excursion that returns after pilot k leaves pilot k standing apart from both. So
the bit stays clear when the change against the grid symbol just before (pilot k),
``phase - phase_last``, is opposite in sign to the movement ``phase - phase_before`` and has a
magnitude of at least 51 (``RETURN_LIMIT``, 18°), both read as signed 10-bit values. For example, a
+40° excursion from offset 26 of interval 50 to offset 2 of interval 51 on a carrier that walks +28°
between pilots 50 and 52 moves the estimate by +80 across the two intervals. Pilot 51 stands 148
ahead of pilot 50 and pilot 52 lies 68 back from it, so interval 51's bit is clear.

The signs of this test are read before folding. Between two grid symbols the field moves by the folded
jump, at most 45°, plus the walk, so apart from the estimator's own slips it never comes near half a
turn, while a jump folded to 45° moves the estimate by about 128, where the folded sign turns over with
one unit of noise. For example, a +45° jump at offset 6 of interval 89 moved X's estimate by -131 from
pilot 88 to pilot 90 and by -128 from pilot 89. Folded, these read +125 and -128, which looked like a
return.

The reach-back of an excursion flag takes no smaller move than 72. At 7.68 GBd the laser's walk
alone moves the estimate by 36 or more over an interval often enough, and an excursion that returned
just before pilot k pulls the estimate at pilot k only part of the way. For example, a +130° excursion
on offsets 21 to 31 of interval 40 that steps back at pilot 41 and is flagged only at offset 3 of
interval 41 can leave the phase field at pilots 40, 41 and 42 at 112, 123 and 58 on one input. That
is a move of -54 across the two intervals, made after pilot 41 (-65 from pilot 41 to pilot 42), and
the interval with the turned symbols must still be erased. So an early jump folded 20° to 30° whose move noise leaves below 72 on one polarization
erases the interval before it too (see the limits).

The shifted bit of a slot and input polarization is set when the return test above does not hold and
the movement either reaches 72 after folding (to a half turn in DP-BPSK, as for the moved bit) or
reaches 36 (``SHIFT_LIMIT``, 12.7°) with pilot k already standing at least 18 (``LEAD_LIMIT``, 6.3°)
from pilot k - 1 in the direction of the movement, both read as signed 10-bit values. The carried flags use this bit, because a late jump folded 20°, such
as +20°, -70°, +110° or +160°, moves the estimate by only about 57. A late jump has moved the estimate
at pilot k by at least about half of its fold, since the estimate is centred on its symbol, while a
walk or a noisy estimate after pilot k moves only the second half. For example, a step flag at offset
31 of interval 89 and a 50° excursion on offsets 1 to 3 of interval 90, flagged on offsets 1 to 4, on a
carrier that walks +16° later in interval 90, shift the estimate by 45 across the two intervals, all of
it after pilot 90, so the flags of interval 90 are not carried. Folds below 15° raise no flag that
reaches across a pilot on a link without noise.

The same grid history gives every slot and input polarization the turn of its interval, the quarter
turns that the phase field took across it. When the grid symbol that closes interval k passes, we
take the change ``d = phase - phase_last`` against the grid symbol just before it (pilot k). The turn
is the s in 0 to 3 with ``|wrap(d - 256 s)| <= 72`` (``MOVED_LIMIT``), where wrap gives a signed
10-bit value, and 0 when there is none. A still bit is set when ``|fold(d)| < 72``, where fold gives
``d mod 256`` as a signed 8-bit value, so the field stayed on a quarter turn. Slot k + 1 keeps both.
The span from training symbol 32 to pilot 0 gives slot 0 its turn and still bit, and the span from
pilot 125 to frame index 0 of the next frame gives slot 62 its own. Only the differential mode reads
them.

A flag on output polarization p is read from input polarization ``p xor swap``. The flags of the last
symbol of an interval are in the table at the latest 2 cycles after its block enters, long before the
interval's first symbol leaves the delay line, so the order of writes and reads needs no care. A slot
is reused 64 intervals (2,048 symbols) later, after its interval has left.

Blocks in flight when the input grid moves write on the old grid. Their intervals are erased anyway,
because their pilots are not judged, and a bit they leave elsewhere can only erase more. Reset clears
the table. ``frame_run`` and the lock state do not touch it.

The phase estimator's section gives the share of payload that the flagged spans erase on a clean
link. It is 0.04% to 0.18% at N = 4 between 10.5 and 9.8 dB, where erasing each flagged interval
whole had cost 0.9% to 2.6% of the intervals. The larger cost of erasing whole intervals for
excursion flags is given in the limits.

Erasure and lock quality
------------------------

A slip or carrier jump leaves erased or wrong symbols in at most one pilot interval of each output,
and every wrong one is erased.

The interval after pilot k (31 payload symbols) is bounded by slots k + 1 and k + 2. It is erased
whole on an output polarization when any of these hold:

* slot k + 1 or slot k + 2 disagrees on either output polarization (the training word is pilot 126,
  and a missed one disagrees). A weak slot is not disagreeing, and a pilot that a carrier jump right
  at it leaves between two corrections is not held against the side that the corrections put right
  (below)
* for the first interval of a frame (k = 0), slot 0 disagrees, so a missed training word erases the
  interval on each side of it. Pilot 0 alone cannot vouch for that interval, for example after a
  polarization step at the word that leaves pilots 0 and 1 agreeing by chance
* the corrections of slots k + 1 and k + 2 differ on either output polarization, which is the
  interval in which a slip confirmed on either of them happened
* the corrections of slots k and k + 1 differ on one output polarization and those of slots k + 2 and
  k + 3 on the other (for interval 125, slots 0 and 1 of the next frame take the place of slots k + 2
  and k + 3)
* the suspect flag of either polarization is set in slot k + 1 or slot k + 2
* slot k + 1 is weak and the doubt flag of slot k or slot k + 1 is set (slot k only for k > 0, since
  the training word has no doubt entry)
* slot k + 2 is weak and the doubt flag of slot k + 1 or slot k + 2 is set
* slot k + 1 holds an excursion flag that is not carried across pilot k (see the doubtful estimates)
* slot k + 2 holds an excursion flag whose first offset is below 8 + N and the moved bit of slot
  k + 2 is clear on either input polarization
  (for interval 125, any excursion flag in the first 32 symbols of the next training word)
* one output's input polarization holds a doubt flag (step or excursion) in slot k + 1 that is not
  carried across pilot k, and the other output supports it: its pilot k + 1 or pilot k + 2 is mixed,
  or its own input polarization holds a doubt flag in slot k + 2. Pilot k + 2 counts only up to
  k = 123, and the rule does not apply to interval 125
* the output frame is being completed after the lock was lost or moved

Otherwise, when the doubt flag of slot k + 1 is set and not carried, with first and last offsets F and
L, a payload symbol at offset o (``index mod 32``) is erased when ``F - 2 <= o <= L + 2``, unless the
flag lies on a pilot that both outputs turn at (see below). For example,
flags at offsets 10 and 14 erase the payload symbols at offsets 8 to 16, and a flag at offset 30 erases
28 to 31.

The weak-pilot rules follow how an estimator slip that crosses a pilot shows. It flags the
interval where it starts and the one where it returns, and these need not be the two intervals of
the pilot. For example, a slip that starts at offset 20 of interval 49 and returns exactly on pilot
51's symbol leaves flags in intervals 49 and 51 only, with pilot 50 turned and perhaps weak. Pilot 50
is slot 51, interval 50 is bounded by slots 51 and 52, and the flag of slot 50 (interval 49) erases
interval 50 through the first of the two rules.

A disagreeing pilot erases its two intervals on both outputs, for the same reason as the suspect flag
below. A polarization step turns both outputs at once, but each pilot of a mixed output still agrees
by chance about 9 times in 16, so the first strong wrong pilot often comes on one output only. For
example, after a step at offset 16 of interval 60, output 1 may read pilots 61 and 62 strongly wrong
and turn suspect only when pilot 65 decides its window, while output 0 reads pilots 61 and 62 right.
No slot that bounds interval 60 is then suspect, and only output 1's disagreeing pilot 61 keeps the
last 16 symbols of interval 60 on output 0, a 45° mixture, from leaving with normal LLRs. Weak pilots
are left out because noise makes nearly all of them. A pilot that the slip rules write as
disagreeing (a leaning pilot before the window, or a first pilot that is not strong) erases on both
outputs in the same way.

A polarization step in mid-interval mixes both outputs from the step on, but the estimator may flag it
on one output only, and the other output's pilots can agree by chance. A flag on one output that the
other output supports, with a mixed pilot after it or a flag in its own next interval, therefore
erases the interval whole on both outputs. For example, after a 45° step at offset 16 of interval 91,
X flags offsets 17 to 30 while Y reads pilots 92 and 93 in the right quadrant, pilot 92 40° off. Y's
pilot 92 is mixed, so interval 91 is erased whole on both outputs. A noise flag on X with Y's pilots
clean erases only its own span, because noise at the SNR of BER 10^-3 (about 13.5°, 1 sigma) moves a
pilot 33.75° from its quarter turn only about 1.2% of the time. The support must come from the other
output, because an estimator slip on one output that crosses a pilot leaves flags in two intervals
and can leave that pilot weak, and neither says anything about the other output.

A change of correction on either output also erases its interval on both. A carrier jump turns both
polarizations alike, but the two outputs need not show it alike. One output can come through the
jump with no change of correction and still leave part of the interval a quarter turn off with both
of its pilots agreeing. Noise can also make the two outputs confirm the slip at different pilots.
The output that changes one pilot early has applied the new correction to the symbols of that
interval before the jump, and the output that changes late has kept the old correction on the
symbols after it. So interval k is erased on both outputs when either output's correction changes at
pilot k + 1 (slots k + 1 and k + 2 differ), and also when one output's changes at pilot k and the
other's at pilot k + 2 (slots k and k + 1, and k + 2 and k + 3). The rule takes the corrections as
they stand, whichever rule changed them (a confirmed window, a training word hit with o != c, a
lock, or a split resolved in the slip decision, which moves a quarter-turn change one pilot apart
onto a common pilot first).

For example, take a one-way jump of -110° at offset 23 of interval 83 (event 616 of the long slip
run). X reads pilot 84 turned and confirms the slip from it, so X's slots 84 and 85 differ. Y's
estimate had slipped a quarter turn on its own in interval 81, so Y's pilot 82 disagreed and pilot 83
read weak, and the jump turned Y's symbols back. Y's correction never changes, and 23 symbols of Y's
interval 83 leave a quarter turn off with no doubt flag. X's change at pilot 84 erases interval 83 on
Y as well. In
another case noise reads X's pilot 83 more than 67.5° toward the jump, so X confirms from pilot 83,
and Y's pilot 84 back to offset 0 with no lean, so Y confirms from pilot 85. X's interval 83 then
carries the new correction before the jump and Y's the old one after it. The changes at pilots 83
and 85 erase interval 83 on both, and each of them erases the interval before it (82 and 84) on
both. A slip that both outputs confirm from the same pilot erases nothing more than its own
interval.

The price is paid on a clean link, where the estimator's own slips change the correction of one
output at a time and now cost the other output the same interval. At 10.5 dB and N = 4 the erasure
overhead of ``test_top_slips.erasure_overhead`` (``make test-top-slips``, 12 frames, reduced build)
rises from 0.211% and 0.465% of the payload of X and Y to 0.277% and 0.531%. Erasing the other output
only where its own correction also changes within a pilot would cost nothing there, but it misses
the case of event 616, where only one output changes.

A carrier jump right at pilot j can leave that pilot reading between the two corrections. When both
outputs read it more than 45° toward the slip, both confirm it from pilot j, and pilot j is written as
disagreeing on an output where it is not strong. A slot is taken as such a jump when all of these
hold:

* it disagrees on at least one output
* both outputs change their correction at that pilot by the same quarter turn m (1 or 3 in QPSK, 2
  in BPSK), and neither changes it at the next pilot
* the pilot's hard offset h in the slot is 0 or m on both outputs, so it reads between the two
  corrections

Its disagreement is then not held against the interval after it, which the new correction puts
right. The change still erases the interval before it. For example, a -90° jump at pilot 34 read at
-50° on both outputs, or at -70° on X and -60° on Y, erases interval 33 only. A jump later in
interval j reaches this pattern only when noise moves pilot j more than 45° toward it on both
outputs at once, less than once in 10^6 jumps at the SNR of BER 10^-3.

A carrier that steps inside the pilot's period also mixes the pilot symbol, and the phase estimator
often raises a step flag on that symbol, on both input polarizations. The payload after the pilot is
right with the new correction. So when the only doubt flags of a slot lie on its pilot (F = L = 0)
and both outputs change their correction at that pilot as above (the same quarter turn, not again at
the next pilot, h = 0 or m on both, whether or not the pilot disagrees), the flag erases no span in
the absolute mode. For example, a +90° turn at the centre of pilot 20 read at 62° on both outputs and
flagged on the pilot erases interval 19 only, where the span would also take offsets 1 and 2 of
interval 20. An estimator slip on one polarization changes one output only, so its flag keeps its
span. Differential frames keep the span, because the difference at offset 1 takes the mixed pilot as
its reference.

Any other offset means that the carrier turned again after the pilot. For example, +90° jumps at
offset 10 of interval 112 and at offset 22 of interval 113 make pilot 113 read h = 1 and pilots 114
to 116 h = 2 on both outputs, so both confirm a half turn from pilot 113. Interval 113 needs
correction c + 1 up to offset 21 and c + 2 after it, so pilot 113's disagreement must erase it, and
intervals 112 and 113 leave erased, one for each jump. A pilot read less than 45° toward the slip on
both outputs is covered by the leaning-pilot rule, and one read past 45° on one output and below it on
the other by the split (see the slip decision).

A half turn in QPSK is never taken as a jump on the pilot. A half turn at a pilot's centre nearly
cancels the pilot, so each output reads it at a random angle, but two quarter turns in consecutive
intervals whose middle pilot noise moves 45° on one output read the same way, and clearing the
interval after the pilot would then leave a quarter-turn span with normal LLRs. A 180° jump at the
centre of pilot 30 therefore erases intervals 29 and 30.

The rules of this section as they stand (the moved bit, mixed pilots with the other output's
support, a jump on a pilot and the split) add nothing measurable on a clean link. At 10.5 dB and N = 4
``test_top_slips.erasure_overhead`` (``make test-top-slips``, 12 frames, reduced build) erased 0.277%
and 0.531% of the payload of X and Y, the same as without them. In the same run's
``slip_containment`` (40 events, each output counted alone), 7 of the 20 one-way jumps and estimator
slips still corrupted two intervals of an output, against 9 without these rules, and no one-way event
left a wrong symbol unerased. These runs were made before the quarter-turn and offset conditions of
the jump on a pilot, the leaning pilot that is kept agreeing and the split, and were not repeated with
them.

The training word takes both slot 63 and slot 0, so the rule reads across the frame edges as follows:

* interval 125 is bounded by slot 62 (pilot 125) and slot 63 (the next training word). A hit with
  o != c on either polarization erases interval 125 on both outputs, and a window that the word
  confirms from pilot 125 on either polarization erases interval 124 on both
* for interval 125, pilot k + 2 is pilot 0 of the next frame (slots 0 and 1), so changes at pilot
  125 on one output and at the next pilot 0 on the other erase interval 125 on both. For interval
  124, pilot k + 2 is the training word (slots 62 and 63)
* a change at pilot 0 (slots 0 and 1 differ) bounds no payload of its own, because the training word
  lies before pilot 0. Training symbols are never erased
* a new lock writes its offsets into slots 63 and 0 without a slip, and the rules see this as a change
  at the word like any other. Interval 125 before that word normally belongs to a frame that is not
  handed on, or that is being completed erased after the lock was lost or moved
* a pilot that is not judged keeps the correction in force, so a move of the grid changes no
  correction by itself

The rule needs no longer delay line. Slot k + 3 holds pilot k + 2, whose window is decided at the
latest with pilot k + 5, which is the point at which the interval is settled anyway (see the delay
line below). For interval 125, pilot 0 of the next frame is decided at the latest with its pilot 3
(frame index 160), and interval 125 leaves only after frame index 190 of the next frame is judged.
Both polarizations take the same pilots in the same step.

The examples in the sections above give the erasure of the output whose pilots they describe.

Each block reads the slots as they stand when it leaves the delay line, and a symbol's erasure uses
the class, correction and suspect flag in force at that moment. Every window, and the pilot before
it, is decided before the intervals they bound leave, at the frame end too (see the delay line
below). Both polarizations take the same pilots in the same step, so the slots of the other output
are settled as early as the output's own.

A decided pilot that disagrees with the correction finally applied to it is unexplained. Pending
pilots are counted once their window is decided. After every decided pilot, in order, we update the
last 16 flags, note whether the pilot is unexplained and not weak, and then test:

=================================================== ==========================================
Condition on the last decided pilots                Result
=================================================== ==========================================
at least 2 of the last 4 unexplained and not weak   suspect (every interval erased)
suspect and at most 1 of the last 16 unexplained    suspect ends
at least 8 of the last 16 unexplained               ``lock_lost``, one cycle after the step
=================================================== ==========================================

We leave weak pilots out of the suspect start because at the SNR of BER 10^-3 about 2 to 3 pilots in
a thousand read a wrong quadrant from noise, nearly all of them weak. Two of those among four pilots
happen about once in 10^4 pilots, and each such pair erased about 17 intervals, as much payload as
all the doubt spans together. They still count toward loss of lock and hold the suspect state once
it runs.

Note that the suspect state does not end after four agreeing pilots. With unexplained pilots 30 and
32 and all others clean, it starts when pilot 32 is decided (with pilot 35) and ends when pilot 46 is
decided, so intervals 29 to 45 are erased. The tests run after each pilot because one step can decide
up to four pilots, and a count taken once per block could miss a moment at which 8 of 16 were
unexplained.

The suspect state of either polarization, which includes its fade hold, erases the intervals of both
outputs. A polarization step mixes both outputs at once, but in a state such as the identity
correlation each pilot of one output still agrees by chance about 9 times in 16, so that output can
reach its own suspect state several intervals after the other. The price is that a suspect run started
by noise on one polarization erases both.

Some pilots are excused from the lock quality. A pilot is excused when it is taken while
``ctrl.hold`` is high, when its block at the chain stage holds a ``low_power`` symbol, or when it is
the first pilot after such a block. An excused pilot is decided, classed and written to the slip
table like any other, but it enters neither the last 4 nor the last 16 flags and is not counted
toward the end of the fade hold. A fade turns the pilots under it to random angles, and without this
a fade of a dozen pilots would reach 8 unexplained in 16 and drop a lock that the pilots after the
fade still confirm. A pending pilot keeps the excuse it had when it was taken, whenever its window is
decided.

Delay line and output
---------------------

Mid-frame, the interval after pilot k is settled once pilot k + 5 is judged, 159 symbols after its
first symbol, since a window opened at pilot k + 2 can still mark pilot k + 1 as leaning or rewrite
its slot for a split. At the frame end a window opened at pilot 123 waits for the next training word
and can then mark or rewrite pilot 122.
The last symbol of that word comes 222 symbols after the first symbol of interval 121, so this span
(``FRAME_DECIDE_SPAN``) sets the delay line. With the chain 11 cycles behind the input and one cycle
of table read at the output, the delay line holds ``DELAY = floor((LANES + 221) / LANES) + 11``
valid blocks (``scv_pkg::frame_delay_blocks``, which the supervisor uses too):

=============== ======= ========== ========== ==============
Build           LANES   Blocks     Symbols    RAM (bits)
=============== ======= ========== ========== ==============
full            65      15         975        16 x 4,688
reduced         9       36         324        37 x 656
=============== ======= ========== ========== ==============

The delay line is a ``scv_ram_1r1w`` of ``DELAY + 1`` words. Output block n is the input block
n - ``DELAY``; it leaves 4 cycles after the input block n is presented and carries that block's tag.
The first ``DELAY`` blocks after reset produce no output. The unit passes every symbol exactly once and
in order.

The output side keeps its own frame counter. A frame starts only where the lock (in lock at that
moment) places frame index 0, only when no earlier frame is still running, and only while
``ctrl.hold`` is low. ``ctrl.hold`` is registered on entry like ``frame_run``. The supervisor raises it
for a mode change one cycle after ``frame_boundary``, long before the next frame's index 0 reaches
the output side (at least 14 cycles), so the frame after a boundary at which the mode changes is
never handed on in the old mode. In a fade it means that no further all-erased frame starts after
the running one. A started frame always
runs to index 4095. If the lock drops or moves while it runs, every symbol of that frame from then on
is erased. Symbols outside a frame carry no role flag and no correction. The flags ``sat``,
``burst`` and ``low_power`` pass through with the swap, so that the demapper can erase them. On the symbols of a frame, the decision leaves as
``decision - c`` and the phase as ``phase + 256 c`` modulo 1024, with c the correction of the
symbol's slot (of slot 0 for training symbols).

Differential decoding
---------------------

Some transmitters precode the payload differentially: each payload symbol carries its information as
the quarter turns from the symbol before it in the frame, which is a payload symbol, a pilot or the
last training symbol. ``cfg.diff_decode`` selects this mode. It is registered on entry and latched by
the output side at the first symbol of every frame, so a frame never changes mode. The demapper forms
the difference of consecutive decisions (equation 2.19 of "Hardwareeffiziente
Echtzeit-Signalverarbeitung für synchronen QPSK-Empfang", with the jump numbers already in our
unwrapped decisions) and gives its LLR rule.

An unwrapping slip at symbol k turns every decision from k on by the same quarter, so only the
difference at k is wrong, and symbol k carries the estimator's doubt flag. The frame unit therefore
changes its marking in a frame decoded differentially:

* decision and phase leave without the frame correction, because a correction that changes at a pilot
  would turn one difference there and the differences do not need it
* a payload symbol is erased when the frame is being completed after a lost or moved lock, when the
  suspect flag (which includes the fade hold) of either polarization is set in either slot of its
  interval, or when it carries a doubt flag itself or lies in the doubt span of its interval (from
  input polarization ``p xor swap``), ``F - 2 <= o <= L + 2`` as in the absolute mode, unless those
  flags are carried across the interval's pilot
* the interval is erased whole on both outputs when a doubt flag of one output is supported by the
  other, as in the absolute mode, because a polarization step turns many differences
* the interval is erased whole on both outputs when a change of correction that would erase it in
  the absolute mode (either output at pilot k + 1, or one at pilot k and the other at pilot k + 2) is
  not explained
* interval k is also erased whole on both outputs when pilot k + 1 disagrees on an output whose
  correction then changes at pilot k + 2 without being explained (for interval 124, at the training
  word)
* other pilot disagreements and a lone excursion flag erase nothing

A change of an output by m at pilot j is explained when all of these hold:

* its input polarization has a step flag in interval j - 1 or on pilot j itself
* the phase field of that input turned across interval j - 1 by the quarter turns s = -m that the
  change takes back, ``|wrap(d - 256 s)| <= 72``, with d the change of the field from pilot j - 1 to
  pilot j (so the turn of interval j - 1 equals ``-m mod 4``)
* the field of the other input polarization stayed put across the same interval, ``|fold(d)| < 72``
  (its still bit)

At pilot 0 the flag must lie on pilot 0 and the field is read from training symbol 32 to pilot 0. At
the training word the flag must lie in interval 125 and the field is read from pilot 125 to frame
index 0 of the next frame.

A change explained this way has the signature of the estimator's own unwrapping slip. The demapper
turns a symbol by its phase plus 256 c, and a slip of the estimate leaves that carrier phase where it
was, so the phase field moves by ``-256 m``: a slip confirmed as m = 1 moves it by -256 (turn 3), m = 3
by +256 (turn 1) and m = 2 by 512 (turn 2). A carrier jump by a moves the phase field by its folded
angle ``a - 90°·round(a/90°)``, which lies within 72 of a multiple of 256 only for a jump within 25.3°
of a quarter-turn multiple, and then the turn is 0. For example, a +60° jump at offset 23 of interval
105 whose flags start one symbol late changes the correction by 1 at pilot 106 while the phase field
moved by about -85, so interval 105 is erased on both outputs, the wrong difference at the jump with
it. A +90° jump in an interval that also holds a noise step flag moves the phase field by nothing and
is erased the same way.

The laser's walk and the estimate's noise add to the folded angle, so a jump just past 45° can still
read as a turn. A +50° jump moves the field by -40°, and a walk of -35° across the same interval puts
it at -75°, within 25.3° of -90°. A carrier jump moves both polarizations, while an estimator slip
moves one, so the change is explained only when the other input's field stayed on a quarter turn.
Noise that leaves both fields within the tolerance still lets the change through, and then the guard
of the span covers the jump's own difference when its flags start at most two symbols late. For
example, the +50° jump above at offset 12 of interval 30 with flags at offsets 14 to 16 erases offsets
12 to 18, and the interval as well unless both fields read the turn.

A pilot read back after a carrier jump is the other gap. A +50° jump at offset 31 of interval 39
whose pilot 40 noise reads back below 45° on an output is confirmed on that output from pilot 41, and
the jump's difference lies in interval 39. The leaning-pilot rule writes pilot 40 as disagreeing, and
its change at pilot 41 is not explained, so interval 39 is erased on both outputs with interval 40, as
the absolute mode erases both intervals of a leaning pilot. A pilot that disagrees for another reason
before such a change (the first pilot of a window that slid, or a pilot that was not judged) erases
the interval before it in the same way. A read-back on both outputs at once, which the leaning-pilot
rule keeps agreeing, is covered only by a flag in interval 39 (see the limits).

The training word, the pilot measurements, slip decisions, lock quality, the fade hold and every
status output run as in the absolute mode. For example, a slip at frame index 2000 (offset 16 of
interval 60) in a differential frame erases symbols 1998 to 2002, and the demapper also erases 2003,
whose difference takes 2002 as its reference. A quarter-turn carrier jump raises no flag but
changes the correction of both outputs at the next pilot, so a +90° jump at frame index 1000 erases
interval 29 on both outputs, and the one wrong difference with it. An estimator slip without a step
flag is treated the same way, and so is one whose phase field the laser's walk moves more than 25°
from the quarter turn. A jump of another size that the estimator follows modulo a quarter turn
turns the differences of the few symbols after it where the estimate still lags, and when it changes
no correction these leave with normal LLRs (see the limits). A jump and its return between two pilots
cost a handful of wrong symbols instead of a rotated span.

The doubt flags travel with their symbols through the delay line for this (two more bits a lane).

Numbers for verification
------------------------

========================================= ==============================================
Item                                      Value
========================================= ==============================================
Detection threshold, strong threshold     96, 120 of 128
Window                                    4 pilots from the first with a nonzero offset
Window sum limits (phase units)           > 512 quarter turn, > 1024 half turn
Tie between slips                         lowest m
Strong pilot                              ``|e(c)| > 192`` (67.5°)
Pilot before a window leans toward m      e >= 64 (m = 1), e <= -64 (m = 3), ``|e| >= 64``
                                          (m = 2), against its final correction
Leaning pilot kept agreeing               both outputs confirm the same quarter turn from
                                          the same pilot, h = 0 on both
Split pilot j (QPSK, m = 1 or 3)          one output confirms m from pilot j, the other
                                          from j + 1, h = m and h = 0 at pilot j, the late
                                          read leaning toward m or the early read not
                                          strong. Sum of both errors toward m at least
                                          256 (mean 45°): new on both, else old on both
First pilot of a confirmed window         disagrees unless strong against the old correction
Suspect on, suspect off, lost             2 of 4 unexplained and not weak, at most 1 of 16, 8 of 16
                                          unexplained
Fade hold ends                            16 agreeing pilots in a row (``FADE_CLEAR``)
Excused pilots                            taken with ``ctrl.hold`` high, in a block with a
                                          ``low_power`` symbol, or first after such a block
Doubt flags                               phase estimator (step and excursion rules)
Doubt span guard                          2 symbols on each side (``DOUBT_GUARD``)
Excursion flag erases the interval before first offset below 8 + max(N, 4)
                                          (``EXCURSION_SPAN`` + ``cfg.cpe_n``) in the next
                                          interval, and the estimate not moved on both
                                          input polarizations
Estimate moved                            ``|fold(phase(k + 1) - phase(k - 1))| >= 72``
                                          (``MOVED_LIMIT``), fold to signed 8 bits (9 bits
                                          in DP-BPSK), and not
                                          ``wrap(phase(k + 1) - phase(k))`` of the opposite
                                          sign to ``wrap(phase(k + 1) - phase(k - 1))``
                                          with magnitude >= 51 (``RETURN_LIMIT``), wrap to
                                          signed 10 bits
Estimate shifted                          ``|fold(phase(k + 1) - phase(k - 1))| >= 72``, or
                                          >= 36 (``SHIFT_LIMIT``) with
                                          ``wrap(phase(k) - phase(k - 1))`` of
                                          the same sign as the movement and magnitude >= 18
                                          (``LEAD_LIMIT``); and not returned as above
Turn of interval k                        the s in 0 to 3 with ``|wrap(d - 256 s)| <= 72``
                                          for ``d = phase(k + 1) - phase(k)``, wrap to
                                          signed 10 bits, else 0
Still bit of interval k                   ``|fold(d)| < 72``
Flags of interval k carried across        shifted bits of slot k + 1 on both polarizations,
                                          last flag of interval
pilot k                                   k - 1 at L with ``32 - L < 8 + max(N, 4)``, or no
                                          flag in interval k - 1 and both outputs changing
                                          by the same nonzero m at pilot k (then L = 32; in
                                          a differential frame also h = m on both),
                                          first flag of
                                          interval k at offset 0 or 1, its last excursion
                                          flag at o with ``o + 32 - L < 8 + max(N, 4)`` and
                                          its last flag at o with
                                          ``o + 32 - L < 12 + max(N, 4)``; never interval 0
Mixed pilot                               ``|fold(e)| >= 96`` (``MIXED_LIMIT``)
Pilot read between corrections            disagreeing on an output, both outputs changing by
                                          the same quarter turn m at it and not at the next
                                          pilot, h = 0 or m on both (or m = 2 in QPSK with
                                          different h on the two outputs)
Flag on a turned pilot                    only flags of the slot on its pilot (F = L = 0),
                                          both outputs changing by the same quarter turn
                                          m at the pilot and not at the next, h = 0 or m
                                          on both: no span (absolute mode)
Quarter turn                              m = 1 or 3 in QPSK, m = 2 in BPSK
Flags that erase both outputs             suspect (with the fade hold), disagreeing slots and
                                          changes of correction, from either polarization,
                                          and a doubt flag of one output that the other
                                          supports with a mixed pilot k + 1 or k + 2 or a
                                          flag in interval k + 1 (both modes)
Differential frames                       doubt span with ``DOUBT_GUARD`` as in the absolute
                                          mode. A change by m is explained by a step flag,
                                          a turn of ``-m mod 4`` and the other input's still
                                          bit, and otherwise erases the interval on both
                                          outputs, and the interval before a pilot that
                                          disagrees on that output just before it
Chain stage after the input register      11 cycles
Unit latency, input valid to output valid 4 cycles
Delay line                                15 blocks (full), 36 blocks (reduced)
========================================= ==============================================

Limits and known issues
-----------------------

* A carrier excursion that returns before the next pilot is seen only through the phase estimator's
  flags, and the estimate moves by the excursion's distance to the nearest multiple of 90° (see the
  phase estimator). An excursion whose distance stays below the estimator's excursion limit raises
  no flag, so the rules cannot see it. At 90° and 180° nothing can, which is a limit of the frame
  format. On the model at 10.5 dB and N = 4 (``make measure-cpe-doubt``) the
  harmful excursions flagged were 1 of 60 at 70°, 0 of 60 at 90°, 1 of 61 at 110°, 1 of 61 at 160°
  and 0 of 61 at 180°, against 20 of 21 at 40°, 43 of 48 at 50° and 43 of 62 at 135°. Their symbols
  leave rotated with normal LLRs. Only differential decoding or denser pilots cover them.
  ``test_jump_back_between_pilots`` drives a 100° excursion and fails for this reason (listed in
  ``dv/known_failures.txt``). The requirement on injected phase jumps is therefore met in the
  absolute mode only for jumps that persist to the next pilot and for excursions that the estimate
  can follow.
* Erasing the whole interval of every excursion flag, and the reach before it, costs payload on a
  clean link. The design review's estimate from the phase estimator's model is 0.436% of the symbols
  at 10.2 dB and N = 4, against 0.103% for the span rule, which adds about 1.7·10^-3 to the counted
  BER. At N = 8 it is 0.023% against 0.008% at 10.2 dB, and 0.046% against 0.008% at 9.8 dB. The
  counted penalty at N = 8 should move by about 0.1 dB, and the known miss of the N = 4 penalty
  target grows by about 0.3 dB. On the penalty channel (3 dB PDL, 2 GHz offset) the frame-level
  model erases 0.897% and 0.463% of the payload at 9.8 and 10.2 dB and N = 4, of which whole
  excursion intervals take 0.68% and 0.31% (``make model-ber-n4``), and 0.104% and 0.057% at N = 8
  (``make model-ber``). The penalty runs (``make test-top-penalty`` and ``make
  test-top-penalty-n4``) were not repeated with this rule.
* Erasing the whole interval before a flag within 8 + N symbols of its interval's start raises that
  cost by about a quarter. By our estimate from the phase estimator's model (fixed limit of 224, the
  excursion rules alone, 40,000 intervals a point) the share rises from 0.20% and 0.25% of the payload
  to 0.26% and 0.32% at 10.2 dB and N = 4, and from 0.043% and 0.049% to 0.055% and 0.065% at 9.8 dB
  and N = 8. A suspect run started by noise erases both outputs, which noise alone starts too rarely
  to measure. The penalty runs were not repeated with these rules.
* An excursion flagged on one polarization only leaves the other output's rotated symbols unerased,
  as the +130° excursion of ``test_top_slips.returning_excursions`` does at 14 dB with the estimator's
  fixed limit (10 wrong symbols on Y). Erasing both outputs for a flag on either covered it in that
  test, but it doubled the clean-link cost (0.54% and 0.53% of the payload at 10.5 dB and N = 4 in
  ``test_top_slips.erasure_overhead`` against 0.19% and 0.23%), and the frame-level model put the
  counted penalty at N = 8 over its target with it and the estimator's lower limits, so it is not
  built. A flag now erases both outputs only where the other output supports it with a mixed pilot
  after it or a flag in its next interval. That covers a polarization step, but after a carrier
  excursion the other output's pilots sit on a quarter turn again, so the excursion case stays.
* A disagreeing pilot erases its intervals on both outputs, so every strong noise error costs the
  other output two intervals as well. By the design review's estimate this adds about 10^-4 of the
  intervals per polarization at the SNR of BER 10^-3, some 0.04 dB of counted penalty. The penalty
  runs were not repeated with this rule. A polarization step whose first pilots read right by chance
  on both outputs (about one step in ten) is still erased only from the first disagreeing or suspect
  slot on, unless the phase estimator flags it. A flag on one output covers both only when a pilot
  after it reads mixed on the other output or the other output flags its next interval. Counting the
  symbol pairs of a random pilot, a mixed output's pilot reads mixed in 9 of 16 cases, so about one
  step in five that the other output does not flag soon after still leaves the step's interval
  unerased (not measured). Interval 125 takes no help from this rule.
* The split is decided on the mean of two noisy readings. A wrong call needs the mean to lie 45° from
  the truth on one side, which is about 4.9 sigma at the SNR of BER 10^-3 by the design review's
  estimate (9.3° for the mean). A jump early in interval j - 1 whose pilot j noise reads back on both
  outputs with a mean below 45° is taken as old and leaves the symbols of interval j - 1 after the
  jump rotated, as for the read-back on both outputs below. The early read that is not strong adds one
  such case without a lean, a read-back to between 45° and 67.5° on one output and below 22.5° on the
  other. With reads that pass 22.5°, 45° and 67.5° about 4.7·10^-2, 10^-3 and 2.7·10^-5 of the time at
  the SNR of BER 10^-3 (the estimate behind the strong limit), that is about 2.5 in 10^6 quarter turns
  early in an interval, against about 1 in 10^6 for the read-back below 45° on both outputs. With the
  design review's Gaussian reads it is about 10^-8. A quarter turn at a pilot's centre that the late
  output reads below 22.5° and the early one past 67.5° still erases both intervals around the pilot,
  and no symbol leaves wrong. A half-turn split, and any split in BPSK,
  still erases both intervals around the pilot, and no symbol leaves wrong. The rate of splits at the
  top level was not measured.
* A half turn at a pilot's centre erases both intervals around the pilot, and no symbol leaves
  wrong.
* A pilot that noise pushes 45° toward a jump later in its interval on both outputs at once is taken
  as a jump on that pilot, and the symbols of that interval before the jump leave rotated. It takes
  two pilot errors of about 45° in the same event.
* One-way jumps near the ends of an interval can still erase two intervals, with no wrong symbol. On the
  frame-level model at N = 4 (``make model-edge-jumps``, 480 jumps of 15° to 160° at offsets 0 to 10 and
  24 to 31 for each point) this happens to 3 of 480 on a link without noise and 56 of 480 at 14 dB. At
  14 dB most (41 of the 56) are early jumps folded 20° to 30° whose move the noise leaves below 72 on
  one polarization, so that their first excursion flag reaches back to the interval before, and jumps at
  the start of a pilot's own period. A jump folded close to 45° right at a pilot can turn the two
  estimates opposite ways, so that only one output changes its correction at that pilot, and that change
  erases the interval before it. A late jump whose flags pause across the pilot (first flag after it
  past offset 1) still erases the span of its flags after the pilot. A jump whose flags all lie after
  the pilot is carried on the common change only after an interval without flags, so a noise flag
  anywhere in the interval before (at offset 22, say) leaves it erasing both intervals. Both input
  polarizations must read shifted or moved. An equalizer that walks by one symbol on one polarization
  moves that estimate alone, and the span it shifts stays erased
  (``test_top_loop_settings.fast_dd_symbol_slip``). The walk of the penalty channel adds to the
  estimate's noise, and the shares there were not measured.
* A second event within the reach of a late jump whose flags do run on across the pilot, or of a jump
  just before the pilot that changes both corrections there after an interval without flags, such as
  an estimator slip and return or a short excursion a few symbols into the next interval, is carried
  with the jump's flags, and its turned symbols leave with normal LLRs.
* The estimate is formed over a window centred on each symbol, so it starts to turn N symbols before a
  jump and is still turning a few symbols after it. A one-way jump within N symbols after a pilot
  therefore gives the last symbols of the interval before up to half the jump, and a late jump whose
  flags are carried across the pilot leaves the first symbols after it up to 0.20 of the folded angle
  at N = 4 and 0.50 at N = 8, 9° and 23° for a 45° fold (see the doubtful estimates). On a link
  without noise none of them is decided wrong for jumps up to 90°, but with noise they are more often
  wrong than other symbols, and once the moved bit lifts the erasure of the interval before, or the
  flags after the pilot are carried, they leave with normal LLRs. The design review's floating-point
  model found an extra wrong symbol 2 to 14 symbols after the jump in about 1% to 2% of late jumps at
  N = 8 and 10.5 dB, beyond the noise baseline. In a differential frame the same holds for their
  differences.
* With nothing moved, the moved test reads moved at the limit of 72 in about 1.2% of the grid pairs at
  10.5 dB and N = 4 on the penalty channel, and about 0.5% at N = 8 (from the 9° to 11° spread above).
  The shifted bit takes half that limit, and a walk or noise that moves the estimate the right way
  across the right interval passes it more often. A returning
  excursion whose leading edge raised no flag in the interval before then loses that interval's erasure,
  and the symbols it turned there leave with normal LLRs. A returning excursion of less than 45° that
  crosses a pilot and is flagged on both sides of it can carry its flags after the pilot in the same
  way, unless the shape test sees pilot k stand apart. A returning excursion during which the estimator
  slipped a quarter turn on both polarizations changes both corrections at the next pilot like a jump,
  and its flags after that pilot can be carried, leaving the lagging symbols after its return with
  normal LLRs. A -40° excursion of 10 symbols from offset 20 at 10.5 dB did this on the frame-level
  model. On a link without noise and phase noise none of this happens.
* In a differential frame, a carrier jump that is not a multiple of a quarter turn and changes no
  correction turns the differences of the few symbols where the estimate still lags, and these leave
  with normal LLRs unless a flag lies on them.
* In a differential frame a carrier jump just past 45° can still read as an estimator slip, when the
  walk and noise put both polarizations' fields within 25.3° of the quarter turn. Its change is then
  explained, and its difference leaves wrong if its flags start more than two symbols after it. The
  design review's floating-point model put the share of jumps whose change the turn alone explains at
  about 0.3% of +46° jumps at full rate and 14 dB, and up to 5% at 7.68 GBd and 10.5 dB. There the
  test on the other polarization cut it from 19 to 8 of 378 jumps. The rate with both tests and the
  guard was not measured.
* In a differential frame an estimator slip is explained only when its own field lies within 25.3° of
  the slip's quarter turn and the other polarization's field within 25.3° of a quarter turn. By the
  design review's model about 0.4% of estimator slips at full rate and 5.5% at 7.68 GBd (10.5 dB,
  N = 4, more at N = 2 and 3) fall outside the first, and the second costs about 5% more at 7.68 GBd.
  Each costs its interval on both outputs.
* In a differential frame a carrier jump late in an interval whose next pilot noise reads back below
  45° on both outputs at once is taken as a jump on that pilot, as in the absolute mode, and its
  difference is erased only by a flag within two symbols of it in its own interval.
* A pilot that noise pushes more than 67.5° toward a slip that comes later in its interval is strong,
  so that output's window still confirms from it. After a carrier jump the other output normally
  confirms from the next pilot, and the split takes the pilot as old on both unless the mean of the
  two readings reaches 45°. A slip on one polarization alone (an estimator slip), or a jump whose
  pilot noise pushes that far on both polarizations, still leaves the offsets before the slip rotated. The single case is about 37
  times rarer than the 45° case that the first-pilot rule covers.
* Two outputs that confirm a carrier jump three pilots apart leave the jump's interval rotated. It
  takes three pilot errors of more than 67.5° in the same event.
* At the top level, ``make test-top-slips-long`` (1,000 events at 10.5 dB and N = 4, reduced
  build, seed 1) corrupted at most one interval per event (242 events none, 758 one). None of the
  500 one-way jumps and turns left a wrong symbol unerased. 358 returning events did, against 261
  with the earlier doubt limits and whole-interval erasure. Quarter and half turns made as ramps
  and taken back fail in 241 of 250 events, and jumps of 90° and 180° that return in 35 of 39.
  Returning jumps of other sizes fail in 82 of 211 events: 25° 1 of 19, 45° 2 of 19, 50° 10 of 29,
  70° 19 of 23, 110° 21 of 21, 135° 12 of 26, 160° 17 of 21, and none of those of 3°, 10° and 40°.
  The erasure overhead of the same run on a clean link is 0.13% (X) and 0.11% (Y) of the payload,
  against 1.58% and 1.61% with the earlier doubt limits. These figures were taken before
  excursion flags erased their whole interval, and the run was not repeated since.
* A slip that builds up over several moderate steps of the estimate raises the excursion flag once
  its net movement over 8 symbols reaches the estimator's excursion limit.
* A carrier excursion of about a quarter turn that covers exactly one pilot and returns turns only
  that pilot, on both polarizations. The pilot then disagrees unless it is weak on one polarization
  (about 3.5% at the SNR of BER 10^-3) and noise also moves it back to another offset on the other
  one (about 10^-3), with no doubt flag in the intervals around it.
* A one-way quarter-turn slip whose next pilot noise reads back below 45° leaves the symbols of its
  interval after the jump (after the flagged span) rotated in two cases. One is a slip on one
  polarization alone (an estimator slip) whose pilot leans less than 22.5° toward it, or away from it.
  The other is a carrier jump whose pilot reads back on both outputs at once, at any lean, because the
  unit cannot tell it from a quarter turn on that pilot, which the leaning-pilot rule keeps to one
  interval. A carrier jump whose pilot reads back on one output only is decided on the mean of both
  readings (the split in the slip decision). The read-back happens to about 1 to 2 slips in 10^3 at
  the SNR of BER 10^-3,
  so on both outputs at once to about one jump in 10^6, the same coincidence as a pilot pushed 45°
  toward a later jump on both outputs (above). How many single read-backs stay below the lean limit
  was not measured.
* The fade hold needs a ``low_power`` flag. A change of polarization without any low-power block is
  left to the suspect state as before.
* A quarter-turn slip is estimated to miss its first window about once in a thousand at a BER of
  10^-3 (not measured here). A miss costs erased intervals, never rotated ones.
* In the full build the chain takes the training word and up to three pilots in one cycle, and each
  step can decide four pilots, so the logic of one block holds 15 pushes into the lock-quality
  history one behind the other. Synthesis of the unit at full size (``make synth-unit
  UNIT=frame_pilot BUILD=full``) meets 2.083 ns with 67 ps to spare by the layout estimate. The
  latest paths run through the chain, from the lock state into the suspect bits of the slot table. The unit missed by 439 ps before three changes that leave every output as it was.
  The unexplained count and the count of pilots since a fade are kept as thermometer codes, so that
  a push shifts them by one place instead of passing an adder. A window that slides finds its next
  offset pilot by a priority rather than one pilot after the other. The registers that the chain
  reads (the last two stages of the correlator results, the position, block and low-power pipelines
  and the pilot checker's outputs) are reset, although they hold data. Synthesis keeps what the
  logic does with a register that leaves reset unknown, and with those registers unreset the chain
  came out about 500 ps slower. With the resets alone the unit missed by 402 ps, and with the chain
  changes alone by 526 ps. The reduced build meets the clock with a few tens of picoseconds to spare
  by unit synthesis (``make synth-unit UNIT=frame_pilot BUILD=reduced``), on a path from the delay
  line into the output marking, and its chain from the lock state into the suspect bits of the slot
  table is short before repair by up to about 100 ps across the last netlists. The rules that keep a
  leaning pilot and resolve a split add compares of the two polarizations' slips and slot entries to
  the chain's path into the correction and class bits of the slot table. The pair bits are formed in
  the pilot checker for every pair of corrections, so the chain only selects two of them. The other
  rules of differential frames and late jumps add nothing to the chain. Unit synthesis moves by tens
  of picoseconds between netlists that differ this little, and the layout (``make pnr
  UNIT=frame_pilot``) gives the figure that counts.

Verification
------------

The unit testbench drives decisions and phases directly and compares every output symbol, the slip,
loss and pilot-count outputs against a NumPy model written from this section, and checks every
unerased payload symbol against the transmitted one. Pilots can be given an exact angle error, which
the window tests use to put a sum exactly on its limit. All tests run with bubbles on the input.

=================================== ==============================================================
Test                                What it checks
=================================== ==============================================================
``test_training_every_lane``        Lock at every lane offset (nine chosen ones in the full build),
                                    with swap and each quadrant offset
``test_slip_mid_interval``          A quarter turn each way erases its interval on both outputs
``test_unflagged_jump``             One-way 90° jumps at offset 8 with no doubt flag erase their
                                    whole interval, offsets 8 to 31 included
``test_slip_and_back``              A slip across one pilot erases the two intervals around it,
                                    on both outputs
``test_slip_back_between_pilots``   An estimator slip that touches no pilot, erased by its doubt
                                    flags
``test_jump_back_between_pilots``   A 100° carrier jump and back between two pilots (fails, see
                                    the limits above)
``test_doubt_flags``                Doubt flags on a pilot, on both ends of an interval and in the
                                    training word, with the polarizations swapped
``test_fade_new_polarization``      A short fade that returns with a 45° polarization rotation
``test_fade_hold_ends``             The hold after a short fade ends after 16 agreeing pilots
``test_differential_slips``         Differential frames with a confirmed slip, a slip back between
                                    pilots and a slip on a pilot: only the flagged spans with two
                                    symbols on each side are erased, and every kept difference is
                                    the transmitted one
``test_isolated_pilot_errors``      Single strong wrong pilots erase two intervals on both outputs
                                    and confirm nothing
``test_weak_pilot_errors``          Wrong pilots within 67.5° erase nothing alone (one of them decided
                                    by the training word), a weak pilot with a flagged interval
                                    erases both of its intervals whole, and so does a strong one
``test_weak_pilot_repeated``        Two weak pilots two apart with the same offset: the first
                                    disagrees, the second stays weak, and no suspect state follows
``test_weak_pilots_not_suspect``    Two weak pilots with opposite offsets erase nothing and start
                                    no suspect state
``test_weak_pilot_both_``           A pilot with the same weak offset on both polarizations
``polarizations``                   disagrees (also one decided by the training word), opposite
                                    weak offsets stay weak
``test_weak_pilot_doubt_before``    A weak pilot with a doubt flag only in the interval on the
                                    other side erases both of its intervals
``test_doubt_span``                 Flags erase their interval from the first to the last flag and two
                                    symbols on each side, clipped to the interval
``test_excursion_reach``            50° and 135° excursions flagged late, on their return or across
                                    an interval boundary and the training word: the flagged interval
                                    is erased whole, and the interval before when the first flag lies
                                    below offset 8 + N, and no rotated symbol leaves unerased
``test_excursion_both_``            130° excursions on both polarizations that end on the next pilot,
``polarizations``                   flagged only on their return, early in the next interval: both
                                    intervals around the pilot leave erased, swapped too and across
                                    the training word; ``sat`` and ``burst`` pass through
``test_excursion_into_training_``   A 130° excursion from offset 22 of interval 125 to training
``word``                            symbol 12, flagged only at word offsets 14 to 19: interval 125
                                    erased
``test_late_one_way_jump``          One-way jumps of +45°, +135°, +60°, -150°, -30°, +40°, -30° and
                                    +40° at offsets 24 to 31, flagged across the next pilot on both
                                    polarizations: only the jump's interval is erased on both
                                    outputs, in absolute and in differential frames
``test_late_jump_then_``            A +60° jump at offset 28 flagged up to offset 31, then a +50°
``excursion``                       excursion on offsets 6 to 8 of the next interval flagged there:
                                    not carried, offsets 4 to 10 erased. A run that crosses the
                                    pilot but ends 16 symbols past the last flag before it is not
                                    carried either. Both modes, none rotated
``test_returning_excursion_on_``    A 40° excursion across pilot 51 on a carrier that walks 28°
``walk``                            between pilots 50 and 52: the moved bit stays clear and interval
                                    51 is erased as well as 50, in both modes
``test_slip_on_block_boundary``     The fourth pilot of the window in the first and the last lane
``test_consecutive_slips``          Slips in two neighbouring intervals
``test_pi_slip_both_signs``         A half turn whose errors wrap to both signs
``test_third_pilot``                A quarter turn with small margins on its first three pilots, the
                                    first of them not strong
``test_slip_after_noisy_pilot``     Quarter turns at offset 27 whose opening pilot noise reads 55°
                                    toward them, also decided by the training word: both intervals
                                    of that pilot erased, none rotated
``test_early_change_other_output``  -110° jumps on both polarizations at offset 23 of intervals 40,
                                    80 and 125. Output 1 confirms from pilot 40 (125) one pilot
                                    before output 0, whose read of it does not lean, and output 0
                                    from pilot 80 two before output 1: intervals 39 and 40, 79 to
                                    81, 124 and 125 are erased on both outputs, none rotated
``test_late_change_other_output``   -110° jumps on both polarizations at offset 20 of interval 39
                                    and at training symbol 56, with output 1's pilot 40 or 0 read
                                    at -7°, no lean: output 1 confirms one pilot after output 0,
                                    and intervals 39 and 40 (or interval 0) are erased on both
                                    outputs, none rotated. Changes at pilot 125 on output 0 and at
                                    the next pilot 0 on output 1 erase intervals 124 and 125 on both
``test_phase_jump``                 A 100 degree carrier jump
``test_one_way_jump_near_edge``     One-way jumps of -30° at offset 1 of interval 69 and +45° at
                                    offset 6 of interval 26, flagged from three symbols after the
                                    jump: one interval each on both outputs. A 50° excursion flagged
                                    only on its return early in interval 61, on a carrier that walks
                                    24° between pilots 60 and 62: intervals 60 and 61 erased
``test_jump_on_one_``               A -30° turn at offset 1 of interval 90 on input 0 only, flagged
``polarization``                    from three symbols after it: input 1 did not move, so output 0
                                    erases intervals 89 and 90
``test_jump_on_pilot``              -90° jumps at pilots 34 and 50, read at -50° on both outputs and
                                    at -70° with -60°: both outputs confirm from the pilot, and only
                                    the interval before it is erased
``test_quarter_turns_consecutive_`` Two quarter turns on both polarizations in intervals k and
``intervals``                       k + 1, at offsets 6 to 26, of equal and of opposite signs:
                                    intervals k and k + 1 erased on both outputs, none rotated
``test_polarization_step_mixed_``   A 45° step at offset 16 of interval 91 flagged on output 0 only,
``pilot``                           output 1 reading pilot 92 40° off in the right quadrant:
                                    interval 91 erased on both outputs, in absolute and in
                                    differential frames. A lone flag on output 0 in interval 50
                                    erases nothing on output 1
``test_differential_jump``          Differential frames with unflagged quarter turns at index 1000,
                                    at offset 1 of interval 70 and on one input in interval 100:
                                    each interval erased on both outputs, and a flagged slip in
                                    interval 40 costs its flag and two symbols on each side
``test_differential_jump_late_``    Differential frames with jumps of ±50°, ±60°, ±135° and -150°
``flags``                           whose step flags start one or two symbols late, +60° in interval
                                    125 and +90° beside unrelated step flags: each interval erased on
                                    both outputs, no wrong difference kept. Estimator slips of +1
                                    and -1 with their flags cost their guarded span only
``test_differential_jump_read_``    +50° jumps with flags two symbols late on an estimate that walks
``as_slip``                         -35° on input 0, so its field reads a slip m = 1: with input 1's
                                    field 40° off a quarter turn the change is not explained and the
                                    interval erased on both outputs, and with both fields on the
                                    turn only the guarded span is erased
``test_differential_read_back``     +50° jumps at offset 31 of intervals 39 and 124 whose next pilot
                                    both outputs read back to 35°, output 0 confirming one pilot
                                    later (or by the word): the interval before the leaning pilot is
                                    erased with the one after it, on both outputs
``test_noise_keeps_lock``           Pilot errors at a rate of 1/12 without loss of lock
``test_burst_loses_lock``           A burst of wrong pilots, and the frame completed with erasures
``test_warm_lock``                  Warm lock on one strong word
``test_frame_run_drop``             ``frame_run`` low in mid-frame
``test_bpsk``                       Half-turn offsets and a half-turn slip in BPSK
``test_reset_mid_traffic``          Reset while locked, traffic in the first cycle after it
``test_window_threshold``           Sums of 510, 512, 514 (quarter) and 1022, 1024, 1026 (half)
``test_noise_on_second_pilot``      Noise on pilot i + 1 of a true slip
``test_window_slides``              An isolated error opens a window that slides to a slip
``test_slip_at_frame_end``          Slips in intervals 122, 124 and 125 decided by the training word
``test_slip_read_back``             Quarter turns on one polarization at offset 8 whose next pilot
                                    reads back to 35°: the leaning pilot disagrees, two intervals
                                    erased, none rotated
``test_read_back_frame_end``        Read-back slips in intervals 121 and 122, decided by the next
                                    training word within the delay line
``test_lean_limit``                 Leans of 63, 64 and 65 units toward quarter turns of both
                                    signs, and 65 away
``test_quarter_turn_at_pilot``      Quarter turns on pilots 30, 60 and 125 and on pilot 123 of the
                                    next frame, read 25° to 40° toward the slip on both outputs
                                    and confirmed by the next pilot or the training word: only the
                                    interval after the pilot erased. A turn on pilot 90 read at 35°
                                    and 50° erases interval 90
``test_split_pilot``                Quarter turns at pilots 20, 40, 61 and 80 read on opposite sides
                                    of 45° by the two outputs, with means of 42.5°, 50°, 45° (a sum
                                    of 256) and 44.6° (254): intervals 20, 39, 60 and 80 erased. A
                                    turn at offset 8 of interval 99 whose pilot 100 reads back to
                                    40° on one output: interval 99 erased, none rotated
``test_split_pilot_one_output_``    A turn at offset 8 of interval 99 whose pilot 100 reads 88° on
``turned``                          output 0 and at the old quadrant on output 1: no lean, so no
                                    split, intervals 99 and 100 erased, none rotated
``test_split_pilot_frame_``         Splits decided by the training word: at pilot 125 with no pilot
``end``                             pending on one output (old and new), at pilot 123 with both
                                    pending, and at pilot 122 with the early output confirmed at
                                    pilot 125. One interval erased each
``test_centre_flag_on_pilot``       Quarter turns at pilots 20, 40 and 61 confirmed from the pilot on
                                    both outputs or split as new, with a step flag on the pilot
                                    alone on both inputs: only the interval before each pilot is
                                    erased. An estimator slip on input 0 at pilot 80, flagged there,
                                    keeps offsets 1 and 2 of interval 80 erased on output 0
``test_centre_split_weak_early``    Quarter turns at pilots 20, 40 and 61 read at 20° and 53°, -4°
                                    and -60°, 55° and 9.5°, the late read below the lean limit and
                                    the early one not strong: old on both, interval 20, 40 and 61
                                    erased. The same by the training word at pilot 125 and, with
                                    the early output confirmed at pilot 125, at pilot 122. Read at
                                    17° and 78° at pilot 80: intervals 79 and 80 erased
``test_half_turn_at_pilot``         180° jumps on pilots, read at the same or at different
                                    offsets: both intervals around each pilot erased, none rotated
``test_suspect_exit``               Suspect state ends at 1 of 16, not after four agreeing pilots,
                                    and the other output loses the same intervals
``test_polarization_step_other_``   A 45° step at offset 16 of interval 60, with output 0 right at
``output``                          pilots 61 and 62 and output 1 strong wrong at both and suspect
                                    from pilot 65: interval 60 erased on output 0
``test_lock_loss_count``            7 of 16 unexplained keep the lock, 8 of 16 lose it
``test_excused_pilots``             Twelve wrong pilots under ``ctrl.hold`` and a fade over twelve
                                    pilots keep the lock
``test_status_after_reset``         ``frame_locked`` and ``pol_swap`` against the model in every cycle
                                    through a swapped lock, a reset and a straight lock
``test_rate_cadences``              The /2 and /4 rates (a valid block every second or fourth
                                    cycle, with the elastic buffer's bubbles), slips and doubt
                                    flags in QPSK, a half-turn slip in BPSK
``test_hold_stops_frame_start``     ``ctrl.hold`` across the first symbol of a frame: the frame
                                    before completes, that frame is not started, the next one is
``test_diff_change_at_boundary``    ``cfg.diff_decode`` set and cleared in mid-frame: each frame
                                    leaves whole in the mode present at its first symbol
``test_missed_word_erases_first_``  A training word missed in lock erases interval 125 before it
``interval``                        and interval 0 after it, on both outputs
``test_late_edge_jumps``            One-way jumps of +20° at offset 28 flagged across the pilot,
                                    -70° flagged only after the pilot and +45° at offset 6 after a
                                    -4° walk: one interval each on both outputs, in absolute and
                                    differential frames. +22° at offset 8 moves the estimate by 63
                                    and also erases the interval before in absolute frames. Flags
                                    after a flagless quarter turn with no shift, after a jump flagged
                                    early in the interval before, and after a pilot whose shift comes
                                    only from a walk after it, are not carried
``test_excursion_returned_``        A +130° excursion on offsets 21 to 31 of interval 40 that steps
``before_pilot``                    back at pilot 41, flagged only at offset 3 of interval 41, with
                                    phase fields of 130, 144, 49 and 112, 123, 58 at pilots 40 to
                                    42: intervals 40 and 41 erased on both outputs, none rotated
``test_differential_jump_at_``      A +70° jump at the centre of pilot 41 in a differential frame,
``pilot_centre``                    read at 50° and 42° and split new, flagged on offsets 0 to 3:
                                    interval 40 and offsets 1 to 5 of interval 41 erased, no wrong
                                    difference kept
``test_late_edge_jumps_bpsk``       DP-BPSK jumps of +80° and +100° at offset 29 flagged across the
                                    pilot and at offset 6 with excursion flags from offset 7: one
                                    interval each on both outputs
=================================== ==============================================================

``make test-frame_pilot`` runs the reduced build and is part of CI. ``make test-frame_pilot-full``
runs the full build and is not part of CI. The reduced build ends with 73 passed and 1 known failure
(``test_jump_back_between_pilots``, listed in ``dv/known_failures.txt``). The four tests of the
moved bit, mixed pilots, jumps on a pilot and differential jumps fail on the marking without those
rules. ``test_quarter_turn_at_pilot`` and ``test_quarter_turns_consecutive_intervals`` fail without
the conditions on a quarter turn confirmed on both outputs and on the pilot's hard offset.
``test_split_pilot``, ``test_split_pilot_frame_end`` and ``test_quarter_turn_at_pilot`` fail on the
chain and marking without the split rule, ``test_split_pilot_one_output_turned`` without its lean
condition, ``test_centre_split_weak_early`` without the early output's read that is not strong,
``test_centre_flag_on_pilot`` without the exception for a flag on a turned pilot, and
``test_late_one_way_jump`` and ``test_differential_jump_late_flags`` fail without carried flags and
without the turn. ``test_late_jump_then_excursion``, ``test_returning_excursion_on_walk``,
``test_differential_jump_read_as_slip`` and ``test_differential_read_back`` fail without the
continuity of carried flags, the shape of the moved bit, the still bit with the guarded span, and the
erasure before a disagreeing pilot, in that order. ``test_late_edge_jumps`` fails on the marking
without the shifted bit, the common change of correction and the unfolded signs of the return test.
``test_excursion_returned_before_pilot`` fails when a smaller move made after the pilot counts as
moved, ``test_differential_jump_at_pilot_centre`` without the hard-offset condition on the common
change in differential frames, and ``test_late_edge_jumps_bpsk`` with a quarter-turn fold in BPSK.
Streams that must see interval 125 leave run for
2.4 frames, because the full build's delay line is longer.

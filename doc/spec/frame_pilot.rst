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
``cfg.diff_decode``              in        Reserved for the next release, see below
``frame_locked``                 out       Lock state at the chain stage
``frame_boundary``               out       One-cycle pulse, in lock, two cycles after the block holding
                                           frame symbol 0 is presented at the input
``lock_lost``                    out       One-cycle pulse when the lock-quality rule ends the lock
``slip_event``                   out       One-cycle pulse for a block in which a slip was confirmed
``pilot_event[p]``               out       Pilots of output polarization p were judged in this block
``pilot_error[p]``               out       At least one of those pilots disagreed
``quadrant_x``, ``quadrant_y``   out       Correction in force per output polarization, quarter turns
``pol_swap``                     out       Input X carries the transmitted Y polarization
================================ ========= ===============================================================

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
position, are not judged. They count as disagreeing for erasure but not for lock quality. This only
matters on a warm lock at a new position, where the first intervals of the first frame (up to about
11 blocks of pilots) leave erased. A cold lock has set the grid one frame earlier.

Pilot check
-----------

Pilots sit at frame index ``64 + 32 k`` for k = 0 to 125. For each pilot and output polarization we
measure, on the symbol of the input polarization that the swap selects:

* the angle of the data by an 8-step vectoring CORDIC in 1/4096 of a turn (atan constants 512, 302,
  160, 81, 41, 20, 10, 5, after folding the left half plane by half a turn), rounded to the 10-bit
  phase grid as ``(z + 2) >> 2``
* the angle error against correction 0,
  ``e = angle - phase - 256 * q - (QPSK ? 128 : 0)`` modulo 1024, where q is the pilot's expected
  quadrant
* the hard offset against correction 0, ``h0 = (decision - q) mod 4``

For a correction c in force, the pilot's hard offset is ``h0 - c`` and its wrapped error is
``e(c) = wrap(e - 256 c)`` in (-512, 512]. The gain of a slip to h0 is
``t(c) = |e(c)| - |e(h0)|``, which is the rule's ``|eps| - |wrap(eps - m pi/2)|`` with m = h0 - c. The
pilot checker precomputes, for all four values of c, the pair sum over this pilot and the previous
pilot on the grid and the triple sum over this pilot and the two before it, so the chain only selects
bits.

Slip chain
----------

Each output polarization keeps the correction c, a run of up to two pending pilots that disagree with
c by the same offset, the history of the last 16 finalized pilots and a suspect flag. Pilots are taken
in order, and for a pilot with hard offset m = h0 - c:

#. m = 0: the pilot agrees. Pending pilots are finalized as unexplained, this one as agreeing.
#. m matches the pending run and the triple sum exceeds 384 (3 pi/4) with two pilots pending: the slip
   is confirmed from the oldest pending pilot. All three pilots are explained.
#. otherwise m matches the pending run and the pair sum exceeds 256 (pi/2): the slip is confirmed from
   the pending pilot just before this one. An older pending pilot is finalized as unexplained.
#. m matches the pending run without a confirmation: this pilot joins the run, and with two already
   pending the oldest is finalized as unexplained.
#. m differs from the run: pending pilots are finalized as unexplained and this pilot starts a new run.

A confirmation sets c to h0, so the new correction applies from the first offset pilot on, and raises
``slip_event``. The training word of the next frame is handled as pilot 126 with an unbounded gain: if
it was hit with an offset that matches a pending run, it confirms the run, and in any case the next
frame starts with the training word's offsets. A missed training word finalizes the pending pilots as
unexplained.

Every pilot owns a slot of a 64-entry table per polarization, slot ``(k + 1) mod 64``. The training word
of a frame owns slot 0 and, as pilot 126 of the frame before, slot 63; both are written together. A
slot holds the correction of the interval that follows the pilot, whether the pilot disagrees with
it, and the suspect flag after the pilot's step. Pending pilots are written as disagreeing and
rewritten when a confirmation explains them.

Erasure and lock quality
------------------------

The interval after pilot k (31 payload symbols) is erased on an output polarization when any of these
hold:

* pilot k or pilot k + 1 disagrees (the training word counts as pilot 126, a missed one disagrees)
* the corrections of slots k and k + 1 differ, which is the interval in which a confirmed slip happened
* the suspect flag is set in slot k or slot k + 1
* the output frame is being completed after the lock was lost or moved

So a confirmed slip erases exactly the interval it happened in, an isolated wrong pilot erases the
two intervals around it, and a pending offset is never handed on rotated.

A finalized pilot that disagreed without being explained by a confirmation is unexplained. The suspect
flag of a polarization is set when at least 2 of its last 4 finalized pilots are unexplained and
cleared when its last 4 all agree. ``lock_lost`` is raised when 8 of the last 16 finalized pilots of
either polarization are unexplained. Pilots still pending are counted once finalized. Noise at a pilot
error rate of 1/12, with errors just past the decision boundary, did not reach that in the tests.

Delay line and output
---------------------

A pilot can decide the erasure of an interval that started up to 95 symbols earlier. With the chain
11 cycles behind the input and one cycle of table read at the output, the delay line holds
``DELAY = floor((LANES + 94) / LANES) + 11`` valid blocks:

=============== ======= ========== ==========
Build           LANES   Blocks     Symbols
=============== ======= ========== ==========
full            65      13         845
reduced         9       22         198
=============== ======= ========== ==========

The delay line is a ``scv_ram_1r1w`` of ``DELAY + 1`` words. Output block n is the input block
n - ``DELAY``; it leaves 4 cycles after the input block n is presented and carries that block's tag.
The first ``DELAY`` blocks after reset produce no output. The unit passes every symbol exactly once and
in order.

The output side keeps its own frame counter. A frame starts only where the lock (in lock at that
moment) places frame index 0, and only when no earlier frame is still running. A started frame always
runs to index 4095. If the lock drops or moves while it runs, every symbol of that frame from then on
is erased. Symbols outside a frame carry no role flag and no correction. The flags ``sat`` and
``low_power`` pass through with the swap. On the symbols of a frame, the decision leaves as
``decision - c`` and the phase as ``phase + 256 c`` modulo 1024, with c the correction of the
symbol's slot (of slot 0 for training symbols).

Differential decoding
---------------------

The configuration field ``cfg.diff_decode`` is read by nothing in this release. In the next release it
will switch the payload to differential decoding with the jump numbers of the phase estimator, as in
chapter 2 of "Hardwareeffiziente Echtzeit-Signalverarbeitung für synchronen QPSK-Empfang". A slip then
costs one symbol pair, no interval is erased for a pilot disagreement, and the pilot checks only feed
lock quality and the counters.

Numbers for verification
------------------------

========================================= ====================================
Item                                      Value
========================================= ====================================
Detection threshold, strong threshold     96, 120 of 128
Pair and triple limits                    sum > 256, sum > 384 (phase units)
Suspect, lost                             2 of 4, 8 of 16 unexplained
Chain stage after the input register      11 cycles
Unit latency, input valid to output valid 4 cycles
Delay line                                13 blocks (full), 22 blocks (reduced)
========================================= ====================================

Limits and known issues
-----------------------

* A slip that returns before the next pilot touches no pilot and is invisible to this unit. Its
  symbols leave rotated and unerased (test ``test_slip_back_between_pilots`` fails for this reason).
* In the full build a block holds two or three pilots, while ``pilot_event`` and ``pilot_error`` have
  one bit per polarization and cycle. They report whether any pilot was judged and whether any
  disagreed, so a per-pilot count needs a wider status field.

Verification
------------

The unit testbench drives decisions and phases directly and compares every output symbol against a
NumPy model written from this section, and against the transmitted symbols. It covers training
detection at every lane offset (nine chosen offsets in the full build) with swap and each quadrant
offset, slips in mid-interval, on a block
boundary with the confirming pilot in the first and in the last lane, in consecutive intervals, a half
turn with errors of both signs, a quarter turn that needs the third pilot, a phase jump, a slip and
slip back across one pilot, isolated pilot errors, noise-like pilot errors without loss of lock, a
burst that loses lock, warm lock, ``frame_run`` dropped in mid-frame, BPSK and a reset under traffic,
all with bubbles on the input. ``make test-frame_pilot`` runs the reduced build.
``make test-frame_pilot-full`` runs the full build and is not part of CI.

Link supervisor
===============

The supervisor (``scv_supervisor``) owns the active configuration and decides what every loop of
the datapath does. It walks the link through a cold or a warm acquisition, gives each state a
timeout in cycles, and restarts when a state fails. While the pilots are good it has every loop
unit save its state, and after a fade or a loss of lock it starts a warm attempt from that saved
copy. It also watches the input power for loss of signal, drives ``fade_detect``, holds every loop
during a fade, and raises the slip-rate interrupt. Every output is registered, so the supervisor
answers an input one cycle after the edge that samples it.

Ports and parameters
--------------------

=========== =========== =======================================================================
Port        Direction   Description
=========== =========== =======================================================================
clk         in          Core clock
rst_n       in          Synchronous datapath reset, active low
control     supervisor  ``scv_ctrl_if``: cfg, ctrl, link state, fade and events out, status in
registers   supervisor  ``scv_reg_if``: shadow, committed set and commit in, active and commit
                        pending out
fade_detect out         Loss of signal is declared
=========== =========== =======================================================================

The rate adapter drives ``control.power_sat`` beside ``power_valid`` when the block it measured holds
a saturated sample. Such a block does not move the reference in the rules below. From the frame unit
we read ``frame_locked``, ``frame_boundary``, ``lock_lost``, ``slip_event``, ``pilot_event`` and
``pilot_error``. A block is a pilot block when ``pilot_event`` is set on either polarization, and a
bad pilot block when ``pilot_error`` is set on either polarization.

================= ======= ================================================================
Parameter         Default Meaning
================= ======= ================================================================
``TIMEOUT_SHIFT`` 0       Every state timeout is scaled by 2^``TIMEOUT_SHIFT``
================= ======= ================================================================

``TIMEOUT_SHIFT`` is set by the top level to log2(128 / ``ADC_PAR``), so 0 in the full build and 3
in the reduced one. A 9-lane build moves about 7 times fewer symbols per cycle, and its loops need
that many more cycles to settle, so we scale every limit by 8 there. The mode-change drain and the
timing of the saved state below are not scaled, because they follow pipeline latencies, which are
the same in both builds.

Slip-rate interrupt
-------------------

Software watches the slip rate to decide whether both ends should change to differential decoding.
Two fields of the active configuration set the rule.

====================== ===== ======= ===========================================================
Field                  Bits  Default Meaning
====================== ===== ======= ===========================================================
``slip_rate_window``   4     4       Window length, 2^``slip_rate_window`` frames (1 to 32,768)
``slip_rate_limit``    8     8       Slips in one window that raise ``IRQ_SLIP_RATE``, 0 disables
====================== ===== ======= ===========================================================

Windows follow each other without overlap and are counted in ``frame_boundary`` pulses. The window
ends at the boundary that makes its frame count reach 2^``slip_rate_window``, and the next window
starts with that boundary. ``slip_event`` pulses are counted in the window, saturating at 255.
``IRQ_SLIP_RATE`` pulses in the cycle after the count is at or above a nonzero ``slip_rate_limit``
for the first time in the window, so at most once per window. A slip in the cycle of the boundary
that ends a window counts in the new window. Windows are counted in frames whatever the rate, so the
limit is a rate per symbol. With the defaults the interrupt comes when 8 slips fall within 16 frames
(65,536 symbols).

Both fields come from the active configuration, so a new value applies from the boundary at which
its commit is applied. A limit lowered to or below the count of the running window raises the
interrupt in the second cycle after that boundary, unless it was already raised in this window. The
new limit is active from the cycle after the boundary, and the pulse is registered like every other
cause. A limit of 0 raises nothing. A shorter window ends at the next boundary if its frame count is already at or
past the new length. Only ``rst_n`` clears the counts.

Cold and warm acquisition
-------------------------

An acquisition attempt is either cold or warm. A cold start pulses ``ctrl.cold_start`` and every unit
returns to its cold state. A warm start pulses ``ctrl.warm_start`` and every loop unit loads its live
state from its saved copy and clears its short-term state (accumulators, convergence counters, lock
flags). Both enter ``LINK_AGC``. Each later state keeps the loops of the earlier ones running and
adds its own. The warm attempt skips the FFT search, because its frequency comes from the saved
copy, and its frame search locks on one training word above the high threshold (``frame_warm``).

.. list-table::
   :header-rows: 1

   * - State
     - Loops running
     - Leaves when
     - Cold timeout
     - Warm timeout
     - On timeout
   * - ``LINK_AGC``
     - agc
     - ``agc_settled``
     - 192
     - 128
     - Cold start
   * - ``LINK_TIMING``
     - agc, timing
     - ``timing_locked``
     - 2,048
     - 384
     - Cold start
   * - ``LINK_CMA``
     - agc, timing, eq
     - ``cma_converged``
     - 1,024
     - 1,024
     - Next start matrix, or cold start
   * - ``LINK_FFT`` (cold only)
     - agc, timing, eq (``fft_start`` pulse on entry)
     - ``fft_done``
     - 2,048
     -
     - Cold start
   * - ``LINK_FREQ``
     - agc, timing, eq, freq
     - ``freq_locked``
     - 896
     - 256
     - Cold start
   * - ``LINK_DD``
     - agc, timing, eq, freq, eq_dd
     - after the dwell
     - 128 (dwell)
     - 128 (dwell)
     -
   * - ``LINK_FRAME``
     - all, frame_run (and ``frame_warm`` in a warm attempt)
     - ``frame_locked``
     - 544
     - 272
     - Next start matrix, or cold start
   * - ``LINK_LOCKED``
     - all, frame_run
     - ``lock_lost``, frame lock dropped or ``eq_false_lock``
     - none
     - none
     - Warm start, or cold start without a valid copy
   * - ``LINK_FADE``
     - those of the interrupted state, held
     - signal declared back
     - 4,000
     - 4,000
     - Cold start without a reference

Timeouts are in cycles of the full build. They are the budgets of the acquisition table in the
architecture, except the warm frame search. Fine frequency and the switch to DD share that table's
row, as 896 (cold) or 256 (warm) cycles of search and a 128-cycle DD dwell. The warm frame search
keeps 272 of its 288-cycle row, because one training word needs at most 263 cycles of
``LINK_FRAME`` at 7.68 GBd, where a frame is longest. ``frame_run`` reaches the frame unit's sync
two cycles after the state is entered. The word just missed then has its chain decision at about
the first cycle, and the next one comes 4,096 symbols later, which is 63 or 64 blocks of 65 symbols
at one block per 4.06 cycles, so at most 260 cycles, and its lock is read in the cycle it rises. The
9 cycles left cover a bubble more. The 16 cycles saved count twice in the warm budget below. The
cold search needs two words one frame apart, at most 2 + 2 × 260 = 522 cycles at 7.68 GBd against
its 544. In the reduced build a frame at 7.68 GBd is 2,048 cycles of 9-symbol blocks, so the two
searches need at most about 2,060 and 4,120 cycles against 2,176 and 4,352.

The units clear their status flags on ``cold_start``, ``warm_start`` and ``eq_reseed``, and their
registered flags are low only from the cycle after the pulse. In the cycle that shows one of these
pulses we therefore ignore ``agc_settled``, ``timing_locked``, ``cma_converged``, ``eq_singular``,
``eq_false_lock``, ``fft_done`` and ``freq_locked``, and in the cycle that shows ``fft_start`` we
ignore ``fft_done``. Without this, a re-seed made after CMA had converged would leave ``LINK_CMA``
at once on the old ``cma_converged``, and one detector fault would count as two failed matrices.

``eq_singular`` or ``eq_false_lock`` in ``LINK_CMA``, ``LINK_FFT``, ``LINK_FREQ``, ``LINK_DD`` or
``LINK_FRAME``, a CMA timeout and a frame-search timeout all count as a failed start matrix. A cold
attempt then re-seeds up to three times, so it tries at most four matrices, and starts cold after the
fourth. A warm attempt re-seeds once (its first matrix is the held taps) and starts cold on the
second failure. A re-seed pulses ``eq_reseed`` with the new ``eq_seed`` and returns to ``LINK_CMA``
with a fresh timeout. A cold attempt goes through ``LINK_FFT`` again after every re-seed. A warm
attempt never enters it. A state timer counts cycles in the state and restarts on every state
change, re-seed, cold start and warm start.

False lock in lock
~~~~~~~~~~~~~~~~~~

In frame lock the equalizer raises ``eq_false_lock`` through its pilot branch, when a window sees at
least 8 pilot events and more than a quarter of them are errors. The frame unit keeps such a lock,
because half of the pilots are still right, but its frames go out erased. We therefore leave
``LINK_LOCKED`` when the flag is seen there. With a valid copy that has not failed, we start a warm
attempt that re-seeds at once: ``warm_start`` and ``eq_reseed`` pulse in the same cycle with the
next ``eq_seed``, and the state becomes ``LINK_AGC``. The gain, timing and frequency loops load their
saved copies, and pol_demux loads the new start matrix, because a seeding pulse wins over
``warm_start`` there. The saved taps are skipped, since they may hold the false lock itself. The
re-seed counts like any other. It raises ``IRQ_RESEED`` and uses up the one re-seed of the warm
attempt, so the first failure of that attempt starts cold. Without such a copy we start cold, which
moves to the next entry anyway, and the cold attempt gets its four matrices.

For example, with entry 5 in force and a good copy, a false lock in lock shows ``warm_start``,
``eq_reseed`` and ``eq_seed`` = 6 in one cycle, together with ``IRQ_LOCK_LOST`` and ``IRQ_RESEED``.
If CMA then times out on entry 6, the cold start that follows uses entry 7.

When the flag meets ``lock_lost`` or a dropped frame lock in one cycle, the false lock decides,
because the held taps are known to be bad. A loss of signal or an applied mode change in that cycle
wins, as in every other state, and the start that ends the fade or the drain clears the flag.

Start matrices
~~~~~~~~~~~~~~

``eq_seed`` indexes a list of 16 start matrices. It moves to the next entry at every re-seed and at
every cold start, wrapping after 15, so that successive attempts start from different polarization
states. The first cold start after ``rst_n`` uses entry 0. A warm start keeps the entry. For example,
after ``rst_n`` a cold attempt that fails on all four matrices uses entries 0, 1, 2 and 3, and the
cold start after it uses entry 4. A later warm attempt that re-seeds once moves to the next entry
after the one in force.

Budgets
~~~~~~~

A warm attempt either locks or starts cold within 128 + 384 + 2 × (1,024 + 256 + 128 + 272) = 3,872
cycles of its ``warm_start``. A warm attempt that began with a re-seed has one matrix and ends
within 128 + 384 + 1,024 + 256 + 128 + 272 = 2,192 cycles. A cold attempt either locks or starts
again within 192 + 2,048 + 4 × (1,024 + 2,048 + 896 + 128 + 544) = 20,800 cycles, below 32,768. The
reduced build takes 8 times as long (30,976 and 166,400 cycles). These timeouts are the same in
cycles at every rate, because every loop is designed in cycles.

The requirement counts from the power step at the ADC to the first ``frame_start`` word at the
output, so fixed latencies come on top of the warm budget. They are longest at 7.68 GBd, where a
valid block comes every fourth cycle.

* Before ``warm_start``: the 4 return blocks, up to 20 cycles because the block that holds the
  step may read low, then ingest (6 cycles) and the rate adapter, whose power leaves 20 cycles
  after its input block at the /4 rate (13 at full rate and 17 at /2), and our own register (1).
  That is 47 cycles.
* After frame lock: the lock comes 11 cycles after the block that holds training symbol 63, and the
  block that holds symbol 0 is that block or the one before. It leaves the frame unit's delay line
  of 15 blocks about 61 + 4 cycles after it entered. The word that carries ``frame_start`` starts
  with symbol 65 from the next block, and the demapper adds 7 cycles. That is at most 65 cycles
  after the lock.

The worst case, a warm attempt at 7.68 GBd that uses its re-seed and locks in the last cycle of its
second frame search, is therefore 47 + 3,872 + 65 = 3,984 cycles, which leaves 112 cycles of margin
against 4,096. With a 288-cycle warm frame search it would be 4,016. Without the re-seed it is
about 2,300 cycles. The fixed latencies before the start and after the lock are about 34 and 33
cycles at 15.36 GBd, and 25 and 16 at 30.72 GBd.

Starting an attempt
~~~~~~~~~~~~~~~~~~~

================================================== ==============================================
Event                                              Start
================================================== ==============================================
release of ``rst_n`` (``LINK_RESET``)              cold
end of the mode-change drain                       cold
a new mode taken at an empty output                cold
a timeout or the last failed matrix of an attempt  cold
a fade that times out                              cold, reference dropped
``lock_lost`` or frame lock dropped in lock        warm with a valid copy that has not failed
``eq_false_lock`` in lock                          warm and re-seeded, with a valid copy that has
                                                   not failed
signal declared back after a fade                  warm with a valid copy that has not failed
power rise during an attempt (below)               warm with a valid copy
================================================== ==============================================

Every other case starts cold. A copy has failed when a warm attempt from it ended in a cold start,
and only the next promotion clears that mark. The rise may still use a failed copy, because the
warm attempt that failed ran on the faded signal, which is the case the rise is there for. For
example, copy C is saved in a lock, the lock is lost, the warm attempt from C times out and the cold
attempt after it locks. A fade that comes before the first promotion of that lock then returns
cold, not warm from C.

Power rise
~~~~~~~~~~

A fade that is too slow for the loss-of-signal detector can end the lock through the pilots and then
make the attempts that follow fail. When the power comes back, no return is declared, so we watch
for it. An episode begins at every attempt started from ``LINK_RESET``, ``LINK_LOCKED``,
``LINK_FADE`` or ``LINK_MODE``, and at every cold start in a new mode, and ends at the next lock.
Each episode allows one power rise. During the acquisition states of an episode with its rise still
allowed, we keep the lowest power of the valid blocks that lie below the loss-of-signal threshold
(``ctrl.los_threshold``). Such low blocks that do not last ``los_blocks`` in a row are the mark of a
slow fade at its deepest. Once a low block has been seen, a rise is 4 consecutive valid blocks whose
power is at least ``los_rise`` above that minimum and at least ``los_floor``. A rise starts a fresh
attempt and uses up the rise of that episode. A rise that meets any other transition in its cycle is
ignored for that cycle and the count goes on. Attempts that follow a timeout belong to the same
episode, so an episode sees at most one rise restart and locks within 2 × (3,872 + 20,800) = 49,344
cycles when its cold attempts lock.

Measuring from low blocks keeps the rule quiet on a steady signal. The power of a reduced-build block
scatters by about 4 steps, so a minimum over every block would fall with each low outlier and a rise
of ``los_rise`` (8 steps) would come in nearly every attempt. A return ramp after a fade and
scintillation above the threshold do not trigger it either.

Freeze-and-hold policy
----------------------

A fade and a mode change raise ``ctrl.hold`` and keep the run bits of the state they interrupted,
so every loop freezes where it was. What each loop then starts from is set by the pulse that ends
the hold.

.. list-table::
   :header-rows: 1

   * - Loop
     - During the hold
     - Warm start
     - Cold start
   * - Gain (rate adapter)
     - Gain held, power estimate keeps running
     - Saved gain
     - Cold gain
   * - DC and orthogonality (ingest)
     - Estimates held
     - Held estimates go on (not saved)
     - Cold state
   * - Timing (loop integrator)
     - Integrator held, the NCO steps at the held rate
     - Saved integrator
     - Cold state
   * - Equalizer (long taps)
     - Taps held, the filter keeps running
     - Saved long taps, CMA
     - Start matrix ``eq_seed``, CMA
   * - Frequency and Doppler rate
     - Both held, the derotator turns at the held frequency
     - Saved frequency, extrapolated over ``saved_age`` as the frequency estimator section states
       and clamped to ±2.5 GHz
     - FFT search, then fine frequency
   * - Phase unwrapping (cpe)
     - No loop state, runs on
     - Runs on
     - Runs on
   * - Frame (flywheel)
     - ``frame_run`` as before the hold. The flywheel counts the missed training words, frame lock
       drops after ``frame_miss_limit`` of them, and the frame in progress completes with erasures
     - Search, one word above the high threshold
     - Search, two words one frame apart

The phase estimator takes neither pulse. Its unwrap carry follows the symbols within a block, so it
needs no state from before the fade.

Saved loop state
----------------

Each loop unit (rate adapter, timing recovery, pol_demux, freq_est) keeps a snapshot register and a
saved copy of its loop state. The supervisor pulses ``ctrl.snapshot`` to fill the snapshot registers
and ``ctrl.promote`` to copy them into the saved copies. If both pulse in one cycle, the saved copy
takes the older snapshot and the snapshot register the new state. Neither pulse meets ``cold_start``
or ``warm_start``, because both are made only in ``LINK_LOCKED`` with the next state ``LINK_LOCKED``.

A loop change reaches the pilot outputs only after the pipeline between them. The longest such path
starts at the gain control: rate adapter 13 cycles, timing recovery 10, the elastic buffer up to one
valid block, equalizer 10, frequency estimator 8, phase estimator 16 and its 8-symbol lag of up to
one valid block, and the frame unit's 11-cycle chain and output register. That is 71 cycles at full
rate and up to 101 at 7.68 GBd, where a valid block arrives every fourth cycle. We wait
``JUDGE_LAG`` = 128 cycles.

Counts below are of pilot blocks, not pilots, and every count restarts outside ``LINK_LOCKED``.

* The good run counts pilot blocks since the last bad pilot block.
* A snapshot is taken when the good run reaches ``GOOD_BLOCKS`` = 4 and no snapshot is pending. The
  snapshot is then pending and its age counts cycles, 0 in the cycle of the ``snapshot`` pulse.
* A pending snapshot is promoted at the fourth (``COVER_BLOCKS``) good pilot block that arrives at
  an age of at least ``JUDGE_LAG``. Those pilots were judged on symbols that the snapshot's loop state
  produced.
* A bad pilot block, or any next state other than ``LINK_LOCKED``, drops the pending snapshot. So does
  a bad block in the cycle that would promote it.
* In the cycle of a promotion the good run is at least 4, so a new snapshot is taken at once.

The saved copy is valid from its first promotion until ``rst_n`` or an applied commit that changes
the rate or the modulation. ``cold_start`` leaves it valid. The failed mark of the start table is set
when a warm attempt ends in a cold start and cleared by a promotion and by ``rst_n``. ``ctrl.saved_age`` is the age of the
snapshot that the saved copy came from, so a promotion loads it with the pending age plus one. It
counts every cycle, including fades, and saturates at 2^24 - 1. From the ``warm_start`` pulse to the
end of that warm attempt (lock, cold start, fade or mode change) the output stays at the value shown
with the pulse, while the count itself runs on. A later warm start shows the true age again. The
frequency estimator extrapolates over that age.

For example, at full rate with a pilot block in every cycle, a snapshot shown in cycle 0 sees its
fourth late pilot block in cycle 131 (ages 128 to 131), so ``promote`` pulses in cycle 132 with
``saved_age`` 132, and a new ``snapshot`` pulses with it. In a clean lock the saved copy is then
refreshed every 132 cycles and is never younger than 132 cycles.
Active configuration and commits
--------------------------------

The active configuration (``control.cfg`` and ``registers.active``) lives here and is reset only by
``rst_n``. It holds ``CFG_DEFAULT`` during the reset. In the first cycle after the release, while
the link state is ``LINK_RESET``, it is loaded from the committed set, which is the shadow
configuration as it stood at the last accepted commit. The register block keeps that set and
``preset_n`` returns it to ``CFG_DEFAULT``. It arrives on the ``committed`` lines of ``scv_reg_if``.

A commit pulse copies the shadow registers into a pending set, which only ``rst_n`` resets, and
sets ``commit_pending``. The pending set is taken at an apply point. In frame lock that is the cycle
in which the frame unit reports a frame boundary. Without frame lock it is any cycle in which no
frame is left in progress at the output. We do not see the output, so we count it. Every boundary
starts a count of one frame at the active rate plus the drain below, and the output counts as empty
once it has run out.

.. list-table::
   :header-rows: 1

   * - Build
     - Frame at 30.72, 15.36, 7.68 GBd
     - Drain
     - Output empty after a boundary
   * - full (``TIMEOUT_SHIFT`` = 0)
     - 64, 128, 256 cycles
     - 77 cycles
     - 141, 205, 333 cycles
   * - reduced (``TIMEOUT_SHIFT`` = 3)
     - 512, 1,024, 2,048 cycles
     - 177 cycles
     - 689, 1,201, 2,225 cycles

What happens at an apply point depends on whether the pending set keeps the ``rate`` and
``modulation`` of the active configuration.

* Same mode: the set is applied there. ``commit_pending`` clears and ``IRQ_COMMIT_DONE`` pulses.
  Every field reaches the units at once, so loop parameters and ``cpe_n`` take effect from the
  boundary on. This is allowed in every state except ``LINK_RESET`` and ``LINK_MODE``.
* New mode at a frame boundary: the set stays pending and the state becomes ``LINK_MODE``, where the
  frame that the boundary ended drains in the old mode (below).
* New mode at an empty output: the set is applied and a cold start in the new mode follows in the
  same cycle, with ``IRQ_COMMIT_DONE`` and ``IRQ_COLD_START`` together.
* A new mode is never taken in ``LINK_FADE``. The set stays pending through the fade, and the first
  apply point after the attempt that ends the fade takes it.

For example, in the full build at 30.72 GBd, when frame lock is lost 40 cycles after a boundary
with a commit pending, the commit is taken 137 cycles after that boundary. Had the lock been lost
200 cycles after the last boundary, it would be taken in the next cycle.

Shadow writes after a commit and a ``preset_n`` pulse change nothing that the pending set applies.
A second commit while one is pending replaces the pending set, also during ``LINK_MODE``. If a
commit arrives in the cycle that applies the older set, the older set is applied and the new one
stays pending. ``rst_n`` drops the pending set, but the release loads the committed set, which
already holds that commit. A commit written while ``rst_n`` is low is refused by the register block
with ``pslverr``.

The phase estimator samples ``cpe_n`` with every input block, so a new window applies from the
first block that it takes in the cycle after the boundary pulse. The boundary is reported behind the
estimator (2 cycles in the frame unit and 16 in the estimator), so that block lies inside the next
frame: at 30.72 GBd it carries frame symbols of about 1,170 to 1,235, at 7.68 GBd about 260 to 300,
depending on the lane of symbol 0. Its trees share only the partial averages A1 to A4, which do not
depend on N, so every estimate is formed with one window and no symbol is decided across the
change. A frame cannot take a new window exactly at its symbol 0, because the estimator switches at
block edges and symbol 0 can lie anywhere in a block. ``diff_decode`` is latched by the
frame unit and the demapper at the first symbol of each frame, and the boundary comes at least 14
cycles before that symbol reaches the frame unit's output, so the frame after the boundary is the
first one decoded in the new way.

Mode change
~~~~~~~~~~~

A change of ``rate`` or ``modulation`` is a cold start in the new mode after the current frame has
been completed. The datapath keeps running in the old mode until then, because every unit from the
rate adapter to the demapper reads ``rate`` and ``modulation`` as levels, and the frame that a
boundary ends still has its last symbols in the frame unit's delay line and in the demapper. So
neither field changes before that frame has left. The whole pending set is applied in one cycle,
together with the cold start, so no symbol of a frame is decided in a mode other than its own.

Blocks that the rate adapter made before that cycle are still in flight towards the equalizer: its
own 13 cycles of power and gain pipeline and the 10 cycles of timing recovery, about 23 blocks at a
change from 30.72 to 7.68 GBd. The equalizer paces its gradient lanes by the rate, so it must not
take them for blocks of the new cadence, and the coarse frequency window that the cold start opens
would take them in. The rate adapter and timing recovery see the new rate first and drop these
blocks, as their sections state, so the equalizer sees at most the one block that leaves timing
recovery in the cycle of the change and then nothing until the first block of the new rate.

When the state becomes ``LINK_MODE`` the supervisor clears the saved-copy-valid bit and waits a
fixed drain, after which the frame that the boundary ended has left the demapper. At 7.68 GBd, the
slowest case, one ADC block of ``ADC_PAR``/2 symbols arrives every fourth cycle. The frame unit's
delay line holds 15 blocks of 65 symbols (975) in the full build and 36 blocks of 9 (324) in the
reduced one, as ``scv_pkg::frame_delay_blocks`` gives them, which take 16 and 41 ADC blocks to push
out. One block more covers a 50 ppm slow symbol clock. The frame unit's output follows its input
block by 4 cycles, the demapper adds 6 and one more for a word that waits, and the boundary pulse
comes 2 cycles after the input block. That gives 4 × 17 + 4 + 7 - 2 = 77 cycles in the full build
and 4 × 42 + 4 + 7 - 2 = 177 in the reduced one. The drain is the same at every rate, so at the
higher rates it is longer than it needs to be.

In the cycle after the drain's last cycle, the pending set becomes active, ``IRQ_COMMIT_DONE`` and
``IRQ_COLD_START`` pulse, ``commit_pending`` clears (unless a commit arrives in that cycle) and the
state is ``LINK_AGC`` of a cold attempt. A commit during the drain replaces the pending set and does
not restart the drain, because nothing more is in flight that needs it. The set applied at the end
is the newest one, and the cold start follows even if that set no longer changes the mode. No other
set is applied during ``LINK_MODE``, and frame boundaries in it only restart the output count.

During ``LINK_MODE`` ``ctrl.hold`` is high and the run bits stay those of the state that the change
interrupted, so ``frame_run`` stays high after a change in lock and the frame unit completes the
frame. ``fade_detect`` stays low and loss of signal is not watched. The frame after the boundary,
which the far end may already send in the new mode, must not be handed on in the old one, so the
frame unit starts no new frame at its output while ``ctrl.hold`` is high, as its section states.
Without that rule the next frame would start at the output during the drain and be erased only
from the cold start on. In a reduced-build run at 30.72 GBd without it, 822 of that frame's 3,906
payload symbols left unerased in the old mode before the cold start.

For example, in the full build at 7.68 GBd with a rate change committed in mid-frame: at the next
boundary (cycle 0) the state becomes ``LINK_MODE`` in cycle 1 with ``hold`` and ``frame_run`` high
and ``commit_pending`` still set. The frame's last payload word leaves the demapper by cycle 77, and
in cycle 78 the active ``rate`` changes, ``cold_start`` pulses with the next ``eq_seed`` and
``IRQ_COMMIT_DONE`` and ``IRQ_COLD_START`` are raised. If software commits a second set in cycle 40,
that set is the one applied in cycle 78.

Loss of signal
--------------

Loss of signal is watched in every state from ``LINK_AGC`` to ``LINK_LOCKED``. The threshold is
``los_floor`` while there is no reference, and otherwise the larger of ``los_floor`` and the
reference minus ``los_drop``. Loss of signal is declared when ``los_blocks`` consecutive valid power
blocks lie below the threshold, and the state becomes ``LINK_FADE``. A block exactly at the
threshold is not low. The threshold also goes out as ``ctrl.los_threshold``, which the rate adapter
uses for its low-power flag. Saturated samples count at full scale in the power, so a clipped burst
never looks like a fade.

In ``LINK_FADE`` we measure the noise floor of the fade. While blocks are low, we keep the level of
the low run, which starts at the power of its first low block and then adds 1/4 of the difference
between each low block and itself, rounded toward minus infinity. A filtered fade power is loaded
with that level, including the block that declares the fade, and then takes every clean block
through the same 1/16 filter as the reference below. The floor is loaded with the integer part of
the same level and follows the integer part of the filtered power down one cycle later, but never
up. The signal is declared back after 4 consecutive valid blocks whose power is at least
``los_return`` above the floor and at least ``los_floor``. The floor test is a level, so every one
of the 4 blocks must be at or above ``los_floor``, whether or not the fade went below it. The rule
is the same with or without a reference.

We judge the return against the noise that the fade itself shows, so the rule does not depend on
the power before the fade. With the default of 16 steps (3 dB), a return is any signal at least as
strong as the receiver noise. A link that locked 20 dB over the noise and comes back 7 or 10 dB
weaker reads about 70 or 55 steps over the noise and is seen. After a lock only 6 dB over the noise,
the noise of the fade lies 37 steps below the reference, and it still does not end the fade. Noise
blocks scatter by a few steps about their mean and the filter averages about 16 of them, so the
floor settles a few steps below the mean, and 4 noise blocks in a row do not come 16 steps above
it. The filter follows a slow return up, which is why only its lowest value serves as the floor.
It starts from the level of the low run and not from the block that declares the fade, because that
single block can lie 10 steps or more under the mean of the noise, and the floor would keep it. For
example, 15 low blocks at 130 and a declaring block at 112 give a level of 125.5 and a floor of 125,
so noise below 141 cannot end the fade, where a floor of 112 would let noise at 128 end it.

Two simpler rules fail. The lowest block of the fade lies in the lower tail of the noise. With blocks
that scatter by 8 steps, half of the noise blocks lie 8 steps above it, so a return of ``los_rise``
over the lowest block comes from noise within a few windows. A return level set below the reference
cannot serve every lock either, because the fade noise after a lock 6 dB over the noise lies 37 steps
down, while a usable return 10 dB weaker after a lock 20 dB over the noise lies 51 steps down.

The reference is kept with 4 more fraction bits than the power and is moved only by clean blocks,
which are valid blocks without ``power_sat``. The filter below adds 1/16 of the difference between
the block power and the reference, rounded toward minus infinity.

* On entry to ``LINK_LOCKED`` it is loaded with the current power, or with the last clean power if
  the current block is not clean.
* In lock it follows the filter, fed only by blocks at or above the threshold, because a slow fade
  would otherwise pull the reference down with it.
* When the signal is declared back, it is taken from the first clean block, starting with the block
  that completes the return. Until that block arrives there is no reference and the threshold is
  ``los_floor``. From then until lock it follows the filter both ways.
* After a lock ends without a fade (loss of lock, a mode change), it only moves up, to any higher
  clean block power, until the next lock.
* A fade that times out drops it, and the next lock or return takes a new one.

For example, with the defaults and a lock at power 160, the threshold is 144. A fade to 40 that
comes back at 123 (7 dB weaker) is declared back after 4 blocks, because the floor of the fade is
40. If those blocks are clipped and read 224 with ``power_sat``, the threshold drops to the floor
(64) and the first clean block at 123 sets the reference, so the threshold becomes 107. Without that
rule the reference would be 224, the threshold 208, and the weaker signal would be declared lost
again 16 blocks later.

During ``LINK_FADE``, ``ctrl.hold`` and ``fade_detect`` are high and the run bits stay those of the
state that the fade interrupted, so every loop freezes in place. A return starts a warm attempt when
the saved copy is valid and a cold start otherwise.

Fade timeout
~~~~~~~~~~~~

A fade that is not declared back within 4,000 cycles (32,000 in the reduced build) ends in a cold
start, and that cold start also drops the reference, so until the next lock or return the threshold
is ``los_floor``, as after reset. The timeout is there for a return that the rule misses. For
example, a slow fade that settles on a signal 20 steps below a lock at 160 is declared, because its
blocks are below the threshold of 144, but they never come ``los_return`` above their own floor.
With the reference kept, the cold attempt would declare the same signal lost again ``los_blocks``
blocks later.

We took the value from the acquisition budgets. A return missed at the start of the fade costs at
most 4,000 cycles of fade and a cold attempt of 20,800, plus the fixed latencies of about 110 cycles
given under Budgets, about 24,900 cycles in all, so such a link still locks within the 32,768 cycles
of a cold start. The budgets would allow up to about 11,800 cycles, and a longer timeout would turn
fewer long fades into cold starts, but 4,000 keeps the 12-bit state timer of the other states. In a
trial, the 14-bit timer that 8,192 cycles would need made the cover task of the lock proof take
about twice as long.

A fade that outlasts the timeout with the noise below ``los_floor`` is declared again against
``los_floor`` ``los_blocks`` blocks into the cold attempt. ``fade_detect`` drops for those blocks,
and ``IRQ_COLD_START`` and ``IRQ_FADE`` pulse once per timeout. The return then still starts warm,
because a cold start from ``LINK_FADE`` does not mark the saved copy as failed.

Fades without a reference
~~~~~~~~~~~~~~~~~~~~~~~~~

Without a reference the threshold is ``los_floor`` alone. That holds in the first cold start after
reset and after a fade timeout. If the receiver noise lies above ``los_floor`` (about 130 steps in
the reduced-build tests, against the default of 64), a fade in such a cold start is not declared. No
loop is held, ``fade_detect`` stays low, and the attempts run through their timeouts until the
signal returns. The link then locks in the attempt after the return at the latest, within
2 × 20,800 = 41,600 cycles, and a long fade with that floor returns cold. Software should therefore
set ``los_floor`` about 16 steps (3 dB) above the noise that ``POWER`` reads with no signal.

Resets and corner cases
-----------------------

``rst_n`` returns the supervisor to ``LINK_RESET``, clears the saved-copy-valid bit and the failed
mark, the pending
snapshot, the counts of the saved state and the slip-rate window, and sets ``saved_age`` to 0. The
first cycle after the release is ``LINK_RESET`` and the next one starts cold with entry 0, also when
the reset fell in the middle of a warm attempt. ``preset_n`` changes nothing here.

* A loss of signal during a warm attempt enters ``LINK_FADE`` like any other. The return starts a new
  warm attempt from the same saved copy, with the age it has reached by then.
* A new mode committed during a warm attempt is taken once the output is empty, which ends the
  attempt with a cold start in the new mode and clears the valid bit.
* A new mode and a loss of signal in one cycle: the mode wins, into ``LINK_MODE`` at a boundary or
  into the cold start at an empty output. A new mode pending when a fade is declared waits for the
  end of the fade, and the fade declared in its cycle is kept.
* ``rst_n`` during ``LINK_MODE`` drops the pending set, and the release loads the committed set,
  which holds the same values, so the link starts cold in the new mode. ``preset_n`` during the drain
  changes neither the pending set nor the drain.
* ``lock_lost`` in the cycle of a promotion cannot happen together with it, because the promotion
  needs the next state to be ``LINK_LOCKED``.
* A rise and a loss of signal in one cycle give the fade. A rise never acts in ``LINK_FADE`` or
  ``LINK_MODE``.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``ctrl.hold``
     - High in ``LINK_FADE`` and ``LINK_MODE``
   * - ``ctrl.cold_start``, ``ctrl.warm_start``
     - One-cycle pulses in the first cycle of each cold or warm attempt, never together
   * - ``ctrl.eq_reseed``, ``ctrl.eq_seed``
     - Re-seed pulse, and the start-matrix entry in force (0 to 15). The pulse never meets
       ``cold_start``, and meets ``warm_start`` only when a false lock ends a lock
   * - ``ctrl.fft_start``
     - Pulse on entry to ``LINK_FFT``
   * - ``ctrl.frame_warm``
     - High in ``LINK_FRAME`` of a warm attempt
   * - ``ctrl.snapshot``, ``ctrl.promote``
     - One-cycle pulses of the saved state
   * - ``ctrl.saved_age``
     - Age of the saved copy in cycles, saturating, steady during a warm attempt
   * - ``ctrl.*_run``, ``ctrl.eq_dd``
     - Levels as in the state table, those of the interrupted state in ``LINK_FADE`` and
       ``LINK_MODE``
   * - ``ctrl.los_threshold``
     - Current loss-of-signal threshold, power format
   * - ``link_state``, ``fade``
     - Current state, and loss of signal declared
   * - ``sup_event``
     - One-cycle pulses of ``IRQ_LOCK``, ``IRQ_LOCK_LOST``, ``IRQ_FADE``, ``IRQ_SIGNAL_BACK``,
       ``IRQ_RESEED``, ``IRQ_COLD_START``, ``IRQ_COMMIT_DONE`` and ``IRQ_SLIP_RATE``, in the cycle
       that the change shows

Tests
-----

``make test-supervisor`` runs ``dv/unit/supervisor/test_supervisor.py`` on the register block and
the supervisor together, so that commits are written over APB. A cycle model written from this
section (``supervisor_model.py``) runs beside the RTL, and every cycle the link state, fade, events,
every ``ctrl`` field, the active configuration and ``commit_pending`` must match it. The model keeps
its own committed set from the commit pulses and ``preset_n``. Each test also checks its own facts
directly, with values typed from this section. The testbench drives ``fft_done``, ``pilot_event`` and
``pilot_error`` itself.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``cold_start_to_lock``
     - The sequence to lock three times with random delays, a cold start on ``lock_lost`` without a
       saved copy
   * - ``timeouts_restart``
     - AGC, timing and frequency timeouts at exactly 192, 2,048 and 896 cycles, three re-seeds then
       a cold start in CMA, frame search timeout back to CMA, re-seed on a singular equalizer in DD
   * - ``commit_rules``
     - Commit at the frame boundary in lock, shadow writes after the commit not applied, a second
       commit replacing the first, ``preset_n`` during a pending commit, rate change through
       ``LINK_MODE`` to a cold start, commit at once without lock and with the output empty
   * - ``datapath_reset_alone``
     - ``rst_n`` alone: ``LINK_RESET`` in the first cycle after the release, active configuration
       from the committed set and not from a later shadow write, interrupt status and shadow kept,
       a commit during ``rst_n`` refused with ``pslverr``
   * - ``loss_of_signal``
     - Fade during a cold start against the floor, hold of the loops, a return one step below the
       floor plus ``los_return``, fade in lock against the reference, a 7 dB weaker return, the
       filter both ways before lock, a full-scale clipped burst
   * - ``random_stimulus``
     - 400 random steps of status inputs, pilots, slips, power and saturation, shadow writes, commits
       and both resets
   * - ``fft_state``
     - One ``fft_start`` per cold matrix, the 2,048-cycle timeout and the exit on ``fft_done``
   * - ``commit_meets_boundary``
     - A second commit before the boundary replaces the first. A commit seen in the cycle of the
       boundary stays pending while the older set loads, and applies at the next boundary, with one
       ``COMMIT_DONE`` each
   * - ``commit_and_resets``
     - ``rst_n`` while a commit is pending (the release loads it), a commit while ``rst_n`` is low
       (``pslverr``, never applied), a commit in the first cycle after ``rst_n`` and after
       ``preset_n``, and ``preset_n`` after a commit (the pending set applies, the next release
       loads the defaults)
   * - ``lock_lost_while_pending``
     - Lock lost 10 cycles after a boundary applies the commit 64 + 77 cycles after it, and lock
       lost with the output empty applies it in the next cycle
   * - ``rate_change_mid_frame``
     - A rate change committed mid-frame waits for the boundary, holds ``LINK_MODE`` for 77 cycles
       with ``hold`` and ``frame_run`` high and the old set active, then applies the whole set with
       the cold start, ``COMMIT_DONE`` and ``COLD_START`` in one cycle
   * - ``mode_change_inside_drain``
     - A commit and a boundary inside the drain replace the pending set without restarting the
       drain, and the newest set is applied at its end
   * - ``weaker_return_clipped``
     - A return 7 dB weaker whose first blocks are clipped: threshold at the floor until the first
       clean block, then 107, and no new fade
   * - ``clipped_burst_in_lock``
     - A 40-block clipped burst in lock leaves the threshold at 144. A burst inside the fade window
       restarts the count of low blocks
   * - ``block_at_threshold``
     - A block exactly at the loss threshold is not low and feeds the filter. A return exactly at
       the fade's floor plus ``los_return`` (60 + 16) counts and one step below does not, also
       after 100 blocks at that step have pulled the filtered power up
   * - ``noise_does_not_end_fade``
     - Noise scattering between 122 and 138 holds a fade for 10 windows of 16 blocks after locks
       106 and 37 steps above it, and returns 7 and 10 dB weaker than the 106-step lock (36 and 51
       steps down, scattering by 4 steps) and one at 160 after the 37-step lock end it. A fade
       declared on a block at 112 after 15 at 130 gets the floor 125 and holds on noise of 127 to
       133
   * - ``fade_timeout``
     - A fade to a signal 20 steps below the lock is held for its 4,000 cycles and ends in a cold
       start with the threshold at ``los_floor``, that signal then stays out of the fade, and a
       later fade below the floor is declared and returns warm from the copy saved before the first
   * - ``scaled_limits``
     - The cold and warm AGC timeouts and the mode drain of the build. It also runs in a build with
       ``TIMEOUT_SHIFT`` = 3 (1,536, 1,024 and 177 cycles)
   * - ``promotion_timing``
     - Snapshot after 4 good pilot blocks, promotion at the fourth good block from age 128 with
       ``saved_age`` 132, a new snapshot with it, a bad block dropping the pending snapshot
   * - ``warm_after_fade``
     - A fade in lock with a valid copy returns with ``warm_start``, ``frame_warm`` and no FFT, and
       ``saved_age`` stays steady through the attempt. After a rate change the return starts cold
   * - ``fade_before_first_promotion``
     - A fade while the first snapshot is still pending returns cold
   * - ``failed_copy_not_reused``
     - A warm attempt that times out, a cold lock and a fade before the next promotion: the return
       starts cold, and after a promotion a lost lock starts warm again
   * - ``lock_lost_to_warm``
     - ``lock_lost`` and a dropped frame lock each start a warm attempt that locks
   * - ``warm_timeout_to_cold``
     - Every warm timeout (128, 384, 256 and 272 after one re-seed) ends in a cold start
   * - ``rise_restart_once``
     - No rise without a low block. A rise after low blocks during a cold attempt starts a warm one
       4 blocks after the first high block, and a second rise in the same episode does not
   * - ``rise_quiet_on_scatter``
     - Block power scattering by 2.5 steps and a return ramp of about 10 dB over 1,000 cycles make
       no rise restart
   * - ``reseed_ignores_stale_flags``
     - With a stand-in equalizer that clears its flags a cycle after the pulse, a singular fault in
       DD and a frame-search timeout each give one re-seed and a CMA pass that waits for a fresh
       ``cma_converged``
   * - ``gradual_fade``
     - A slow fade in lock with bad pilots: no promotion on the fading signal, a failed warm and cold
       attempt, then the rise starts warm from the copy saved before the fade
   * - ``seed_walk``
     - Entries 0, 1, 2, 3 in the first cold attempt, 4 at the next cold start, wrap after 15, the
       warm attempt keeping its entry and re-seeding once
   * - ``slip_rate_interrupt``
     - ``IRQ_SLIP_RATE`` at the eighth slip in a 16-frame window, once, a new window after 16
       boundaries, and a slip on the ending boundary counted in the new window, with the default
       fields. Then, committed over APB, a limit of 0 that raises nothing at 20 slips in a fresh
       window, then in that window a limit of 200 that raises nothing at 25 slips, lowered to 12,
       which raises the interrupt in the second cycle after the boundary that applies it, and not
       again in that window
   * - ``reset_mid_warm``
     - ``rst_n`` in a warm attempt: cold start with entry 0, the copy invalid, a fade then returns cold
   * - ``modulation_change_mid_frame``
     - BPSK committed mid-frame: QPSK stays active through the drain and BPSK comes with the cold
       start
   * - ``window_change_mid_frame``
     - A new ``cpe_n`` applies at the boundary with no hold, no restart and one ``COMMIT_DONE``
   * - ``mode_commit_meets_boundary``
     - A mode commit in the cycle of the boundary that applies an older set stays pending and
       drains from the next boundary
   * - ``commit_at_drain_end``
     - A commit in the last cycle of the drain stays pending while the older set is applied with
       the cold start, and is taken with a second cold start once the output is empty, without a
       drain
   * - ``mode_change_without_lock``
     - A new mode during a warm attempt at an empty output starts cold at once with
       ``COMMIT_DONE``, never enters ``LINK_MODE`` and clears the saved copy
   * - ``mode_change_in_fade``
     - A new mode pending through a fade with flywheel boundaries keeps ``fade_detect`` high, the
       return starts warm in the old mode, and the set is taken with a cold start once the output
       is empty
   * - ``mode_change_and_resets``
     - ``preset_n`` in the drain changes neither the drain nor the set, and ``rst_n`` in the drain
       starts cold in the new mode from the committed set
   * - ``mode_change_beats_loss``
     - A new mode at a boundary and the block that completes a loss of signal in one cycle: the
       state becomes ``LINK_MODE`` and no fade is declared
   * - ``false_lock_in_lock``
     - ``eq_false_lock`` in lock with a good copy: ``warm_start``, ``eq_reseed`` and the next entry
       in one cycle, the attempt locks, a later false lock whose CMA times out starts cold. Without
       a copy a false lock starts cold, and a false lock beside ``lock_lost`` still re-seeds

Result of the last run: 38 passed and 0 failed in the full build, and ``scaled_limits`` passed in the
``TIMEOUT_SHIFT`` = 3 build.

The checker ``scv_supervisor_checker`` asserts a legal link state, one cycle of ``LINK_RESET``, that
the active configuration changes only in the cycle after ``LINK_RESET`` or an applied commit, that a
commit is applied only at a boundary, with frame lock lost and the output empty, or in the last
cycle of a drain, that ``rate`` and ``modulation`` change only with ``cold_start``, that
``LINK_MODE`` is entered only at a boundary, never from ``LINK_FADE``, and always left with a cold
start, that a commit always becomes pending and stays pending until applied, the hold and fade
levels, that
``frame_run`` stays high in a mode change from lock, that ``cold_start`` meets neither
``warm_start`` nor ``eq_reseed``, that ``warm_start`` meets ``eq_reseed`` only after lock, that no
re-seed follows a re-seed in the next cycle, that a warm start needs a valid copy, that
``eq_false_lock`` in lock always ends the lock with a cold start, a re-seeded warm start, a fade or
a mode change, that ``snapshot`` and ``promote`` come only in lock, the run bit order, the
scaled timeouts of every state in both kinds of attempt, and that a warm attempt ends within its
3,872-cycle budget.

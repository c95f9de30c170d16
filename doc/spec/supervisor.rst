Link supervisor
===============

The supervisor (``scv_supervisor``) owns the active configuration and decides what every loop of
the datapath does. It walks the cold-start acquisition through the link states, gives each state a
timeout in cycles, and restarts when a state fails. It also watches the input power for loss of
signal, drives ``fade_detect`` and holds every loop during a fade. Every output is registered, so
the supervisor answers an input one cycle after the edge that samples it.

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
a saturated sample. Such a block does not move the reference in the rules below.

================= ======= ================================================================
Parameter         Default Meaning
================= ======= ================================================================
``FFT_PRESENT``   0       The frequency estimator has its FFT search
``TIMEOUT_SHIFT`` 0       Every state timeout is scaled by 2^``TIMEOUT_SHIFT``
================= ======= ================================================================

``FFT_PRESENT`` is 0 in this release, and the sequence then goes from CMA straight to fine
frequency. ``TIMEOUT_SHIFT`` is set by the top level to log2(128 / ``ADC_PAR``), so 0 in the full
build and 3 in the reduced one. A 9-lane build moves about 7 times fewer symbols per cycle, and its
loops need that many more cycles to settle, so we scale every limit by 8 there. The mode-change
drain below is not scaled, because it is computed for each build from the frame unit and the
demapper.

Acquisition sequence
--------------------

A cold start pulses ``ctrl.cold_start``, sets ``eq_seed`` to 0 and enters ``LINK_AGC``. Each later
state keeps the loops of the earlier ones running and adds its own. The timeouts below are those of
the full build.

.. list-table::
   :header-rows: 1

   * - State
     - Loops running
     - Leaves when
     - Timeout (cycles)
     - On timeout
   * - ``LINK_AGC``
     - agc
     - ``agc_settled``
     - 192
     - Cold start
   * - ``LINK_TIMING``
     - agc, timing
     - ``timing_locked``
     - 2,048
     - Cold start
   * - ``LINK_CMA``
     - agc, timing, eq
     - ``cma_converged``
     - 1,024 per start matrix
     - Next start matrix, cold start after the fourth
   * - ``LINK_FFT``
     - agc, timing, eq (``fft_start`` pulse on entry)
     - ``fft_done``
     - 2,048
     - Cold start
   * - ``LINK_FREQ``
     - agc, timing, eq, freq
     - ``freq_locked``
     - 896
     - Cold start
   * - ``LINK_DD``
     - agc, timing, eq, freq, eq_dd
     - after 128 cycles
     - (dwell)
     -
   * - ``LINK_FRAME``
     - all, frame_run
     - ``frame_locked``
     - 544
     - Next start matrix, cold start after the fourth
   * - ``LINK_LOCKED``
     - all, frame_run
     - ``lock_lost`` or frame lock dropped
     - none
     - (cold start on loss of lock)

The timeouts are the cold budgets of the acquisition table in the architecture. Fine frequency and
the switch to DD share that table's 1,024 cycles, as 896 cycles of search and a 128-cycle DD dwell.
Without the FFT a cold attempt either locks or restarts within 192 + 2,048 + 4 × (1,024 + 896 +
128 + 544) = 12,608 cycles in the full build and 8 times that (100,864) in the reduced one, the worst
case being four start matrices that each reach frame search and time out there.

``eq_singular`` or ``eq_false_lock`` in ``LINK_CMA``, ``LINK_FREQ``, ``LINK_DD`` or ``LINK_FRAME``
moves to the next start matrix at once. ``eq_reseed`` pulses with the new ``eq_seed`` in the same
cycle, and the state returns to ``LINK_CMA`` with a fresh timeout. A frame search that times out is
taken as a symmetric false lock and is handled the same way. When the fourth matrix (seed 3) fails,
the supervisor starts cold. A state timer counts cycles in the state and restarts on every state
change, re-seed and cold start.

Active configuration and commits
--------------------------------

The active configuration (``control.cfg`` and ``registers.active``) lives here and is reset only by
``rst_n``. It holds ``CFG_DEFAULT`` during the reset. In the first cycle after the release, while
the link state is ``LINK_RESET``, it is loaded from the committed set, which is the shadow
configuration as it stood at the last accepted commit. The register block keeps that set and
``preset_n`` returns it to ``CFG_DEFAULT``. It arrives on the ``committed`` lines of ``scv_reg_if``.

A commit pulse copies the shadow registers into a pending set, which only ``rst_n`` resets, and
sets ``commit_pending``. In frame lock the pending set is applied in the cycle in which the frame
unit reports a frame boundary. Without frame lock it is applied as soon as no frame is left in
progress at the output. We do not see the output, so we count it. Every boundary starts a count of
one frame at the active rate plus the drain below, and the output counts as empty once it has run
out.

.. list-table::
   :header-rows: 1

   * - Build
     - Frame at 30.72, 15.36, 7.68 GBd
     - Drain
     - Output empty after a boundary
   * - full (``TIMEOUT_SHIFT`` = 0)
     - 64, 128, 256 cycles
     - 73 cycles
     - 137, 201, 329 cycles
   * - reduced (``TIMEOUT_SHIFT`` = 3)
     - 512, 1,024, 2,048 cycles
     - 145 cycles
     - 657, 1,169, 2,193 cycles

For example, in the full build at 30.72 GBd, when frame lock is lost 40 cycles after a boundary
with a commit pending, the commit is applied 137 cycles after that boundary. Had the lock been lost
200 cycles after the last boundary, it would apply in the next cycle.

Shadow writes after a commit and a ``preset_n`` pulse change nothing that the pending set applies.
A second commit while one is pending replaces the pending set. If a commit arrives in the cycle that
applies the older set, the older set is applied and the new one stays pending. ``rst_n`` drops the
pending set, but the release loads the committed set, which already holds that commit. A commit
written while ``rst_n`` is low is refused by the register block with ``pslverr``.

Every field of an applied set reaches the units at once, so loop parameters take effect at the
boundary. Fields that change how a symbol is decoded (``modulation`` and ``diff_decode``) are
switched by each unit that uses them at the symbol that carries ``frame_first``, so that no frame is
decoded half in one mode and half in the other. That switch belongs to the frame unit and the
demapper.

Mode change
~~~~~~~~~~~

When an applied set changes ``rate`` or ``modulation``, the supervisor enters ``LINK_MODE`` and
starts cold in the new mode once the frame that was running has left the demapper. We approximate
that moment by a fixed drain after the boundary. At 7.68 GBd, the slowest case, one ADC block of
``ADC_PAR``/2 symbols arrives every fourth cycle. The frame unit's delay line holds 14 blocks of 65
symbols (910) in the full build and 29 blocks of 9 (261) in the reduced one, which take 15 and 33
ADC blocks to push out. One block more covers a 50 ppm slow symbol clock. The frame unit's output
follows its input block by 4 cycles, the demapper adds 6 and one more for a word that waits, and
the boundary pulse comes 2 cycles after the input block. That gives 4 × 16 + 4 + 7 - 2 = 73 cycles
in the full build and 4 × 34 + 4 + 7 - 2 = 145 in the reduced one. A further mode change while
the supervisor waits in ``LINK_MODE`` starts the drain again.

During ``LINK_MODE`` ``ctrl.hold`` is high and the run bits stay those of the state that the change
interrupted, so ``frame_run`` stays high after a change in lock and the frame unit completes the
frame. ``fade_detect`` stays low. A change applied without frame lock waits the same drain. Note
that the frame unit may already have started the next frame at its output when the cold start drops
``frame_run``. That frame then completes with erasures, as every started frame does.

Loss of signal
--------------

Loss of signal is watched in every state from ``LINK_AGC`` to ``LINK_LOCKED``. The threshold is
``los_floor`` while there is no reference, and otherwise the larger of ``los_floor`` and the
reference minus ``los_drop``. Loss of signal is declared when ``los_blocks`` consecutive valid power
blocks lie below the threshold, and the state becomes ``LINK_FADE``. A block exactly at the
threshold is not low. The threshold also goes out as ``ctrl.los_threshold``, which the rate adapter
uses for its low-power flag. Saturated samples count at full scale in the power, so a clipped burst
never looks like a fade.

In ``LINK_FADE`` we keep the lowest power of the fade. The signal is declared back after 4
consecutive valid blocks whose power is at least ``los_rise`` above that minimum and at least
``los_floor``. The floor test is a level, so every one of the 4 blocks must be at or above the
floor, whether or not the fade went below it. A signal that comes back weaker than before is
therefore still seen.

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

For example, with the defaults and a lock at power 160, the threshold is 144. A fade to 40 that
comes back at 123 (7 dB weaker) is declared back after 4 blocks. If those blocks are clipped and
read 224 with ``power_sat``, the threshold drops to the floor (64) and the first clean block at 123
sets the reference, so the threshold becomes 107. Without that rule the reference would be 224, the
threshold 208, and the weaker signal would be declared lost again 16 blocks later.

During ``LINK_FADE``, ``ctrl.hold`` and ``fade_detect`` are high and the run bits stay those of the
state that the fade interrupted, so every loop freezes in place. In this release a return starts a
cold start.

Warm reacquisition (next release)
---------------------------------

Warm reacquisition comes in the next release. Its rules are fixed now, and they are these.

* Loss of lock from the frame unit (8 of the last 16 pilots of a polarization unexplained) starts a
  warm reacquisition, as does the return of the signal after a fade.
* The loop state (taps, frequency, Doppler rate, timing and gain) is saved while the pilots are good,
  meaning no unexplained pilot over a stated span. A snapshot is promoted to the saved copy only once
  the pilots that cover it have been judged good, so the copy is at least one judgement span old.
* A saved-copy-valid bit is cleared by ``rst_n`` and by a change of rate or modulation.
* Every warm attempt starts from the saved copy, with the frequency extrapolated by the saved
  Doppler rate over the cycles since the copy was taken. The elapsed-cycle counter saturates, and
  the extrapolated frequency is clamped to ±2.5 GHz.
* A rise in power during a failed warm or cold attempt starts a warm attempt. A rise is the power
  reaching the fade minimum plus ``los_rise``. At most one rise restart is made per acquisition
  attempt, and a rise with no valid saved copy starts a cold start instead.
* A warm attempt that times out becomes a cold start.

Not built in this release:

* the warm sequence, with ``ctrl.warm_start`` and ``ctrl.frame_warm`` held low
* the saved loop state, its valid bit, its promotion and its extrapolation
* the warm or cold restart on a rise in power
* warm reacquisition on loss of lock or signal return (a cold start is made instead)
* the FFT state (skipped while ``FFT_PRESENT`` is 0)
* the slip-rate interrupt

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``ctrl.hold``
     - High in ``LINK_FADE`` and ``LINK_MODE``
   * - ``ctrl.cold_start``
     - One-cycle pulse in the first cycle of each cold start, with ``eq_seed`` = 0
   * - ``ctrl.eq_reseed``, ``ctrl.eq_seed``
     - Pulse and new start matrix (0 to 3)
   * - ``ctrl.fft_start``
     - Pulse on entry to ``LINK_FFT``
   * - ``ctrl.*_run``, ``ctrl.eq_dd``
     - Levels as in the state table, those of the interrupted state in ``LINK_FADE`` and
       ``LINK_MODE``
   * - ``ctrl.los_threshold``
     - Current loss-of-signal threshold, power format
   * - ``link_state``, ``fade``
     - Current state, and loss of signal declared
   * - ``sup_event``
     - One-cycle pulses of ``IRQ_LOCK``, ``IRQ_LOCK_LOST``, ``IRQ_FADE``, ``IRQ_SIGNAL_BACK``,
       ``IRQ_RESEED``, ``IRQ_COLD_START`` and ``IRQ_COMMIT_DONE``, in the cycle that the state
       change shows

Tests
-----

``make test-supervisor`` runs ``dv/unit/supervisor/test_supervisor.py`` on the register block and
the supervisor together, so that commits are written over APB. A cycle model written from this
section (``supervisor_model.py``) runs beside the RTL, and every cycle the link state, fade, events,
every ``ctrl`` field, the active configuration and ``commit_pending`` must match it. The model keeps
its own committed set from the commit pulses and ``preset_n``. Each test also checks its own facts
directly, with values typed from this section.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``cold_start_to_lock``
     - The sequence to lock three times with random delays, cold start on ``lock_lost``
   * - ``timeouts_restart``
     - AGC, timing and frequency timeouts at exactly 192, 2,048 and 896 cycles, seeds 1, 2, 3 then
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
     - Fade during a cold start against the floor, hold of the loops, return below the rise, fade in
       lock against the reference, a 7 dB weaker return, the filter both ways before lock, a
       full-scale clipped burst
   * - ``random_stimulus``
     - 400 random steps of status inputs, power and saturation, shadow writes, commits and both
       resets
   * - ``fft_state``
     - Without the FFT, CMA goes straight to fine frequency with no ``fft_start``. In a second build
       with ``FFT_PRESENT`` = 1, one ``fft_start``, the 2,048-cycle timeout and the exit on ``fft_done``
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
     - Lock lost 10 cycles after a boundary applies the commit 64 + 73 cycles after it, and lock
       lost with the output empty applies it in the next cycle
   * - ``rate_change_mid_frame``
     - A rate change committed mid-frame waits for the boundary, loads the loop fields there, holds
       ``LINK_MODE`` for 73 cycles with ``hold`` and ``frame_run`` high, then starts cold
   * - ``weaker_return_clipped``
     - A return 7 dB weaker whose first blocks are clipped: threshold at the floor until the first
       clean block, then 107, and no new fade
   * - ``clipped_burst_in_lock``
     - A 40-block clipped burst in lock leaves the threshold at 144. A burst inside the fade window
       restarts the count of low blocks
   * - ``block_at_threshold``
     - A block exactly at the loss threshold is not low and feeds the filter. A return exactly at
       the fade minimum plus ``los_rise`` counts and one step below does not
   * - ``scaled_limits``
     - The AGC timeout and the mode drain of the build. It also runs in a build with
       ``TIMEOUT_SHIFT`` = 3 (1,536 and 145 cycles)

Result of the last run: 15 passed, 0 failed, 1 passed in the ``FFT_PRESENT`` = 1 build and 1 passed
in the ``TIMEOUT_SHIFT`` = 3 build. The checker ``scv_supervisor_checker`` asserts a legal link
state, one cycle of ``LINK_RESET``, that the active configuration changes only in the cycle after
``LINK_RESET`` or an applied commit, that a commit is applied only at a boundary or with frame lock
lost and the output empty, that a commit always becomes pending and stays pending until applied,
the hold and fade levels, that ``frame_run`` stays high in a mode change from lock, that
``cold_start`` and ``eq_reseed`` never meet, the run bit order, and the scaled timeout bounds of
AGC, timing, CMA, frame search and the mode drain. Not run here: the formal proof of the return to
lock, and the other sequence timeouts in the ``TIMEOUT_SHIFT`` = 3 build.

Link supervisor
===============

The supervisor (``scv_supervisor``) owns the active configuration and decides what every loop of
the datapath does. It walks the cold-start acquisition through the link states, gives each state a
timeout in cycles, and restarts when a state fails. It also watches the input power for loss of
signal, drives ``fade_detect`` and holds every loop during a fade. Every output is registered, so
the supervisor answers an input one cycle after the edge that samples it.

Ports
-----

=========== =========== =======================================================================
Port        Direction   Description
=========== =========== =======================================================================
clk         in          Core clock
rst_n       in          Synchronous datapath reset, active low
control     supervisor  ``scv_ctrl_if``: cfg, ctrl, link state, fade and events out, status in
registers   supervisor  ``scv_reg_if``: shadow and commit in, active and commit pending out
fade_detect out         Loss of signal is declared
=========== =========== =======================================================================

The parameter ``FFT_PRESENT`` (0 by default) says whether the frequency estimator has its FFT
search. It is 0 in this release, and the sequence then goes from CMA straight to fine frequency.

Active configuration
--------------------

The active configuration (``control.cfg`` and ``registers.active``) is reset only by ``rst_n``. It
holds ``CFG_DEFAULT`` during the reset and is loaded from the shadow registers in the first cycle
after the release, while the link state is ``LINK_RESET``.

A commit pulse copies the shadow registers into a pending set, which only ``rst_n`` resets, and
sets ``commit_pending``. The pending set is applied when the frame unit reports a frame boundary,
or in any cycle without frame lock. So shadow writes after the commit, and a ``preset_n`` pulse,
change nothing that the commit applies. A second commit while one is pending replaces the pending
set. If a commit arrives in the cycle that applies the older set, the older set is applied and the
new one stays pending. A commit while ``rst_n`` is low is lost, which is harmless because the release
loads the shadow registers anyway.

When the applied set changes ``rate`` or ``modulation``, the supervisor enters ``LINK_MODE`` for 16
cycles with every loop stopped and then starts cold in the new mode. Because a commit in lock waits
for the frame boundary, the frame that was running completes in the old mode. Other fields take
effect without a restart.

Acquisition sequence
--------------------

A cold start pulses ``ctrl.cold_start``, sets ``eq_seed`` to 0 and enters ``LINK_AGC``. Each later
state keeps the loops of the earlier ones running and adds its own.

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
128 + 544) = 12,608 cycles, the worst case being four start matrices that each reach frame search
and time out there.

``eq_singular`` or ``eq_false_lock`` in ``LINK_CMA``, ``LINK_FREQ``, ``LINK_DD`` or ``LINK_FRAME``
moves to the next start matrix at once: ``eq_reseed`` pulses with the new ``eq_seed`` in the same
cycle and the state returns to ``LINK_CMA`` with a fresh timeout. A frame search that times out is
taken as a symmetric false lock and is handled the same way. When the fourth matrix (seed 3) fails,
the supervisor starts cold. A state timer counts cycles in the state and restarts on every state
change, re-seed and cold start.

Loss of signal
--------------

Loss of signal is watched in every state from ``LINK_AGC`` to ``LINK_LOCKED``. The threshold is
``los_floor`` until the first lock or signal return after ``rst_n``, and after that the larger of
``los_floor`` and the reference minus ``los_drop``. Loss of signal is declared when ``los_blocks``
consecutive valid power blocks lie below the threshold, and the state becomes ``LINK_FADE``. The
threshold also goes out as ``ctrl.los_threshold``, which the rate adapter uses for its low-power
flag. Saturated samples count at full scale in the power, so a clipped burst never looks like a
fade.

The reference is kept with 4 more fraction bits than the power.

* On entry to ``LINK_LOCKED`` it is loaded with the current power.
* In lock it follows the power with a first-order filter of gain 1/16, fed only by blocks at or
  above the threshold, because a slow fade would otherwise pull the reference down with it.
* When the signal is declared back, it is loaded with the returned power, and from then until lock
  it only moves up, to any higher block power.

In ``LINK_FADE`` we keep the lowest power of the fade. The signal is declared back after 4
consecutive valid blocks whose power is at least ``los_rise`` above that minimum and at least
``los_floor``. A signal that comes back weaker than before is therefore still seen. For example,
with the defaults and a lock at power 160, the threshold is 144. A fade to 40 that comes back at 123
(7 dB weaker) is declared back, the reference becomes 123 and the threshold 107.

During ``LINK_FADE``, ``ctrl.hold`` and ``fade_detect`` are high and the run bits stay those of the
state that the fade interrupted, so every loop freezes in place. In this release a return starts a
cold start.

Rules for the next release
--------------------------

Warm reacquisition is planned for the next release. These rules came from a second review and
change the plan, so they are fixed now.

* When the signal is declared back, the loss-of-signal reference is replaced by the returned power
  and tracked upward until lock. It serves both loss of signal and the low-power flag through
  ``ctrl.los_threshold``. This part is built.
* The loop state is saved while the pilots are good, which means no unexplained pilot error for a
  stated span. Every warm attempt starts from that saved copy, extrapolated over the elapsed time
  (frequency by the saved Doppler rate). A rise in power during a failed warm or cold attempt starts
  a warm attempt.
* Loss of lock from the frame unit (8 of 16 unexplained pilots) starts a warm reacquisition.

Not built in this release: the warm sequence and ``ctrl.warm_start`` and ``ctrl.frame_warm`` (both
held low), the saved loop state and its extrapolation, the warm attempt on a power rise, warm
reacquisition on loss of lock (a cold start is made instead), the FFT state (skipped while
``FFT_PRESENT`` is 0) and the slip-rate interrupt.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``ctrl.hold``
     - High in ``LINK_FADE``
   * - ``ctrl.cold_start``
     - One-cycle pulse in the first cycle of each cold start, with ``eq_seed`` = 0
   * - ``ctrl.eq_reseed``, ``ctrl.eq_seed``
     - Pulse and new start matrix (0 to 3)
   * - ``ctrl.fft_start``
     - Pulse on entry to ``LINK_FFT``
   * - ``ctrl.*_run``, ``ctrl.eq_dd``
     - Levels as in the state table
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
every ``ctrl`` field, the active configuration and ``commit_pending`` must match it. Each test also
checks its own facts directly.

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
       ``LINK_MODE`` to a cold start, commit at once without lock
   * - ``datapath_reset_alone``
     - ``rst_n`` alone: ``LINK_RESET`` in the first cycle after the release, active configuration
       from the shadow, interrupt status and shadow kept, a commit during ``rst_n`` dropped
   * - ``loss_of_signal``
     - Fade during a cold start against the floor, hold of the loops, return below the rise, fade in
       lock against the reference, a 7 dB weaker return, upward tracking, a full-scale burst
   * - ``random_stimulus``
     - 400 random steps of status inputs, power, shadow writes, commits and both resets
   * - ``fft_state``
     - Without the FFT, CMA goes straight to fine frequency with no ``fft_start``. In a second build
       with ``FFT_PRESENT`` = 1, one ``fft_start``, the 2,048-cycle timeout and the exit on ``fft_done``

Result of the last run: 7 passed, 0 failed, and 1 passed in the ``FFT_PRESENT`` = 1 build. The checker ``scv_supervisor_checker`` asserts a legal
link state, one cycle of ``LINK_RESET``, that the active configuration changes only in the cycle
after ``LINK_RESET`` or an applied commit, that a commit always becomes pending and stays pending
until applied, the hold and fade levels, that ``cold_start`` and ``eq_reseed`` never meet, the run
bit order and the timeout bound of AGC, timing, CMA and frame search. Not run: the formal proof of
the return to lock.

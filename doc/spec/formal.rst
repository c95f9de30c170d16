Formal proofs
=============

Three parts of the design get proofs of their own, because random simulation is weakest exactly
where they matter: the averaging cell of the phase estimator, symbol order through the elastic
buffer and the frame unit, and the supervisor's return to lock. Every proof runs at small sizes
under SymbiYosys, and ``make formal`` runs all of them and then the same properties in the
simulator. A proof that fails, times out or ends undecided fails the target.

How the properties are written
------------------------------

Each property is one boolean expression inside a checker module in ``dv/formal``. The macros of
``scv_formal_assert.svh`` turn it into an immediate assertion for the proof (``FORMAL`` defined)
and into a concurrent assertion, disabled in reset, for the simulator. Both flows therefore read
the same text. We use the immediate form in the proofs because Yosys samples a concurrent
assertion one step late, which costs one step of every induction. The cell checker needs no reset
and is written as clocked concurrent assertions directly.

The checkers are bound to the units (``scv_*_bind.sv``) and see internal state through their
ports. A harness module per unit instantiates the unit, numbers the data it feeds in and leaves
every other input free. The proof treats the free inputs as any value in any cycle, and the
simulation drives them at random from ``scv_formal_sim_tb``. Every run starts in reset and
``rst_n`` stays free afterwards, so resets under traffic are included.

Each proof script maps ROMs to logic after elaboration (``memory_map -rom-only``). The front end
turns case statements of constants into ROMs, and k-induction leaves the contents of a memory free
in its first step, so a ROM would take any value there and induction would fail on states that
cannot occur.

Results
-------

Results of the last run, at the sizes named in each row. Times are wall clock on a shared machine
with two cores, where ``make -j2 formal`` took 4 min 22 s in all before the warm path was added. The
supervisor rows come from single task runs made since, on a machine loaded by other jobs.

.. list-table::
   :header-rows: 1

   * - Job and task
     - Unit and size
     - Engine
     - Kind and depth
     - Result
   * - ``cpe_cell`` w8 to w12
     - ``scv_cpe_cell``, WIDTH 8, 9, 10, 11, 12
     - abc pdr
     - Unbounded (combinational, so exhaustive)
     - Pass, about 2 s each
   * - ``elastic_buffer`` lanes3, lanes5, lanes9
     - ``scv_timing_elastic_buffer``, LANES 3, 5, 9
     - smtbmc bitwuzla
     - Unbounded, k-induction, depth 2
     - Pass, 4 s, 9 s, 21 s
   * - ``frame_pilot`` lanes9
     - ``scv_frame_pilot``, LANES 9 (delay line of 36 blocks)
     - smtbmc bitwuzla
     - Unbounded, k-induction, depth 2
     - Pass, about 3 min
   * - ``supervisor`` dwell, dwell_reduced
     - ``scv_supervisor``, TIMEOUT_SHIFT 0 and 3
     - smtbmc bitwuzla
     - Unbounded, k-induction, depth 3
     - Pass, under 5 s each
   * - ``supervisor`` mode_dwell
     - as above, TIMEOUT_SHIFT 0
     - smtbmc bitwuzla
     - Unbounded, k-induction, depth 3
     - Pass, under 5 s
   * - ``supervisor`` lock, lock_reduced
     - as above, TIMEOUT_SHIFT 0 and 3, fair status inputs
     - smtbmc bitwuzla
     - Unbounded, k-induction, depth 3
     - Pass, under 10 s each
   * - ``supervisor`` lock_cover
     - as above, TIMEOUT_SHIFT 0, fair status inputs, quiet pilots and registers
     - smtbmc yices
     - Cover, BMC, steps 138 to 140
     - Reached ``LINK_LOCKED`` in step 138, 26 s

Averaging cell
--------------

The harness feeds two copies of ``scv_cpe_cell`` with the same free inputs, the second with a and b
swapped. The cell has no mode input, because QPSK and BPSK angles both reach it as fractions of one
period (π/2 or π). A proof over every input of the normalized cell therefore covers both modes. We
prove it at every width that the tree uses, from the 8-bit leaves to the 12-bit inputs of the final
cell.

Distances are taken on the output grid, where a period is 2^(WIDTH+1) and an input a stands at 2a.
The arc from x to y is the shorter way round, so it is at most half a period.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``short_arc``
     - When the cell averages, arc(μ, a) + arc(μ, b) = arc(a, b), so μ lies on the shorter arc
       (on either arc in the tie at exactly half a period)
   * - ``midpoint``
     - When the cell averages, arc(μ, a) = arc(μ, b)
   * - ``quarter_period``
     - When the cell averages, μ lies within a quarter period of both inputs
   * - ``equal_inputs``
     - Two valid equal inputs return themselves with R = 1, whatever their R bits
   * - ``reliability``
     - With both inputs valid and equal R, the output R is 0 exactly when the input distance lies
       between 3/8 and 5/8 of a period
   * - ``reliable_passed``, ``single_passed``, ``valid_out``
     - The selection table of the cell section: the reliable input, or the only valid one, is
       passed with a zero LSB, and V is the OR of the input V bits
   * - ``commutative``
     - Both copies give the same μ, R and V

The cell averages when both inputs are valid with equal R, and when neither is valid. In trials on
copies of the cell these proofs caught a wrap at a quarter period instead of half a period (the
averaging-cell fault of the design review) and a wrap rule that depends on the sign of δ. They do
not fix which of the two midpoints the tie takes, only that the choice is commutative.

Symbol order through the elastic buffer
---------------------------------------

The harness writes a running symbol number into the first sample word of every arriving symbol, and
``block_count`` is free from 0 to LANES. That includes the 63, 64 or 65 (7, 8 or 9) symbols that
the NCO gives, and more.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``output_in_order``
     - Lane i of every output block carries the next symbol number plus i
   * - ``symbols_conserved``
     - Symbols in = symbols out + the block on the output + ``fill``
   * - ``fill_bound``
     - ``fill`` never exceeds LANES - 1
   * - ``tag_counts_blocks``
     - ``out_tag`` counts valid output blocks from zero
   * - ``carry_in_order``, ``next_tag_counts_blocks``
     - Carried symbols are the newest ones not yet out, oldest first, and the next tag is one ahead.
       These make the other properties inductive

Order and conservation together mean that every symbol leaves exactly once and in order.

Symbol order through the frame unit
-----------------------------------

The harness writes the valid-block number into the real part of every symbol and the polarization
and lane into the imaginary part. Decisions, phases, flags, ``frame_run``, ``frame_warm`` and the
modulation are free. The proof cuts the correlator, the pilot check and the slip chain out of the
unit and lets their outputs (frame position, lock, swap, slip tables) take any value in every
cycle. The result therefore holds for every behavior of those blocks, including the swap changing
within a block.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``output_in_order``
     - Both polarizations of every lane of output block k carry input block k
   * - ``polarization_once``
     - Each lane carries the symbol of that lane of each input polarization exactly once, swapped or
       not
   * - ``input_stage_held``, ``line_bounds``, ``line_filling``, ``blocks_conserved``,
       ``line_ends``, ``line_held``, ``line_consecutive``, ``read_held``, ``mark_held``
     - The input register, delay-line words, read data and marking stage hold the blocks they
       should. These make the order properties inductive

The delay length is taken from the unit, so the proof follows the unit when the length changes.
Together with the elastic buffer proof this covers every timed symbol from the buffer to the
demapper input, except the units between them, which keep symbol order by construction and have
their own tests.

Return to lock
--------------

The checker keeps its own count of the cycles spent in the current state (reset on a state change,
a re-seed, a cold or warm start), of the cycles since the start of the current attempt, and of the
cycles of the episode since reset or the last loss of lock. The timeouts of both kinds of attempt,
the mode-change drain (77 cycles in the full build, 177 in the reduced one) and the budgets are the
numbers of the supervisor section, written into the checker independently of the RTL. We prove the
full build's timeouts (``TIMEOUT_SHIFT`` = 0) and the reduced build's, which are 8 times longer
(``TIMEOUT_SHIFT`` = 3). Nothing is scaled down, because k-induction does not depend on the length
of a timeout.

Without fairness (task dwell) the status inputs, pilots, power, commits and resets are all free.
These properties hold there, and in every other task:

* ``dwell_bound``: no state other than ``LINK_LOCKED`` and ``LINK_MODE`` outstays its timeout, which
  in ``LINK_AGC``, ``LINK_TIMING``, ``LINK_FREQ`` and ``LINK_FRAME`` depends on the kind of attempt
  (1 cycle for ``LINK_RESET``, 4,000 for ``LINK_FADE``). The ``mode_dwell_*`` properties cover ``LINK_MODE`` in a
  task of their own, with ``timer_tracks_dwell`` kept there to make them inductive:
  ``mode_dwell_bound`` (the drain never outstays its 77 cycles, whatever commits and boundaries
  come), ``mode_dwell_entry`` (entered only in the cycle after a frame boundary),
  ``mode_dwell_not_in_fade`` (never entered from ``LINK_FADE``), ``mode_dwell_steady`` (the active
  configuration does not move during the drain), ``mode_dwell_exit`` (left only with a cold start)
  and ``mode_dwell_with_start`` (outside the load after ``rst_n``, the active rate and modulation
  change only in the cycle of a cold start).
* ``warm_in_budget``: every cycle of a warm attempt lies within 3,872 cycles of its ``warm_start``
  (30,976 in the reduced build), so a warm attempt locks, starts cold, or is ended by a fade or a
  mode change within its budget, whatever the units report.
* ``cold_in_budget``: likewise within 20,800 cycles (166,400) of a ``cold_start``.
* ``no_return_on_noise`` (rise checker, bound to the loss-of-signal detector): a fade never ends on
  a block less than ``los_return`` above the lowest block power since the low run that declared it
  began, so noise whose blocks spread by less than ``los_return`` cannot end a fade.
  ``run_level_above_lowest``, ``level_above_lowest`` and ``floor_above_lowest`` (the level of the low
  run, the fade's filtered power and its floor never lie below that block) make it inductive. On a copy whose return compared with ``los_rise`` instead, ``no_return_on_noise``
  failed its induction step, so the dwell task did not pass.
* ``attempt_on_schedule``, ``timer_tracks_dwell``, ``seed_shown``, ``warm_tries``, ``no_fft_in_warm``
  and the three ``*_at_entry`` properties (start, re-seed and ``fft_start`` pulses only in the first
  cycle of their state) make these inductive. A re-seed shows in the first cycle of ``LINK_CMA``, or
  in the first cycle of ``LINK_AGC`` together with the warm start that a false lock in lock makes.

With fairness (task lock) the inputs stay free except for these assumptions:

* Every power block is at or above the loss-of-signal threshold, so there is no fade and no power
  rise. No commit changes the rate or the modulation, and the committed set that ``rst_n`` loads has
  the rate and modulation that stay active.
* In a cold attempt, ``agc_settled``, ``timing_locked``, ``fft_done`` and ``freq_locked`` arrive at
  the latest in the last cycle before their state's timeout. In ``LINK_FFT`` and ``LINK_FREQ`` a
  polarization failure on the first three matrices also counts.
* On the fourth matrix of a cold attempt there is no singularity or false lock, and
  ``cma_converged`` and ``frame_locked`` arrive at the latest in the last cycle before their
  timeouts.
* A warm attempt gets no help, so it may fail anywhere, and the saved copy, its failed mark and the
  pilots are free.

``lock_in_budget`` then states that the link is in ``LINK_LOCKED`` within 3,872 + 20,800 = 24,672
cycles (197,376 in the reduced build) of reset or of the loss of lock: a warm attempt that fails,
followed by a cold attempt that locks. ``warm_start_from_lock`` and ``cold_start_on_schedule`` state
that a warm attempt starts only at the loss of lock and a cold one only after reset, at the loss of
lock or when a warm attempt fails, and ``episode_tracks_attempt`` ties the episode count to the
attempt count. A false lock in lock (``eq_false_lock`` is free there) counts as a loss of lock. Its
warm attempt starts with the re-seed and so has one matrix (2,192 cycles), which the checker's
schedule covers with its ``tries`` term, so the bound is unchanged. The rise checker bound to the
loss-of-signal detector states that no low block arms the rise under these assumptions. The cover task shows that the assumptions leave a path to
``LINK_LOCKED``, so the proof is not vacuous. It holds the pilots, slips, ``lock_lost``, saturation
and the register side quiet (``SCV_QUIET_COVER`` in the harness), and it checks only steps 138 to
140, because a cold attempt cannot lock sooner: 1 step of reset, 1 of ``LINK_RESET``, 2 in
``LINK_AGC`` and in ``LINK_FFT`` (the flags are ignored in the pulse cycle), 1 each in the timing, CMA
and frequency states, the 128-cycle DD dwell and 1 in ``LINK_FRAME``. With every step checked and
free inputs, bitwuzla took minutes per step past step 130.

In trials on copies of the supervisor, a warm frame timeout one cycle longer than the section's (``dwell_bound`` and
``warm_in_budget``) and a warm attempt allowed a second re-seed (``warm_tries``) both failed the dwell
task. So did a fade timeout of 4,001 cycles (``dwell_bound``, in its induction step).

A fade, a mode change and a power rise start a new episode, with its own warm or cold attempt, and
are outside this budget. An episode with its one power rise locks within 2 × (3,872 + 20,800) =
49,344 cycles, which follows from the two attempt budgets but is not proved as one property.

Simulation of the same properties
---------------------------------

``make formal-sim`` runs ``scv_formal_sim_tb`` for 80,000 cycles with a reset at the start and one
at cycle 40,000. It sweeps every pair of 8-bit angles through the cell with random R and V bits and
takes random pairs at widths 9 to 12. It runs the elastic buffer at LANES 3 and 9, the frame unit at
LANES 9 with its real correlator and slip chain, and the supervisor with fair random status inputs
(full-build timeouts), random pilots, and a frame lock that holds for about 4,096 cycles once found.
It fails if the link locks fewer than 2 times or never from a warm attempt. The assumptions are
checked as assertions there, so the stimulus is held to them. The stimulus also brings the warm
states to their exits in time, which the proof does not assume. In the last run every assertion held
and the link locked 25 times, 13 of them from warm attempts, with 22 warm starts and 120 promotions.
A copy of the elastic buffer with a wrong carry index, a copy of the supervisor with a 545-cycle
frame timeout and a copy of the frame unit that ignores the swap on one polarization each failed an
earlier version of it. The random decisions rarely form a training word, so the swap itself is
left to the proof.

What is not covered
-------------------

* The full build (65 lanes) is not proved. The elastic buffer proof at 3, 5 and 9 lanes and the
  frame proof at 9 lanes are the small sizes.
* The frame unit's correlator, pilot check and slip chain are not proved. The order proof holds
  whatever they do.
* The lock proof leaves out fades, mode changes and power rises. The warm path is proved to end
  within its budget, but not to lock, because nothing assumed about the units makes it lock.
* No cover shows a warm lock, which needs a promotion and so over 400 steps. The simulation below
  counts warm locks instead.
* The cell is proved alone, not inside the tree.

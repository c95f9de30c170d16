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
with two cores, where ``make -j2 formal`` took 4 min 22 s in all.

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
     - ``scv_frame_pilot``, LANES 9 (delay line of 29 blocks)
     - smtbmc bitwuzla
     - Unbounded, k-induction, depth 2
     - Pass, about 3 min
   * - ``supervisor`` dwell, dwell_reduced
     - ``scv_supervisor``, FFT_PRESENT 0, TIMEOUT_SHIFT 0 and 3
     - smtbmc bitwuzla
     - Unbounded, k-induction, depth 3
     - Pass, 2 s each
   * - ``supervisor`` mode_dwell
     - as above, TIMEOUT_SHIFT 0
     - smtbmc bitwuzla
     - Bounded, BMC, depth 80
     - **Fail**, counterexample in 72 steps (known issue below)
   * - ``supervisor`` lock, lock_reduced
     - as above, TIMEOUT_SHIFT 0 and 3, fair status inputs
     - smtbmc bitwuzla
     - Unbounded, k-induction, depth 3
     - Pass, 2 s each
   * - ``supervisor`` lock_cover
     - as above, TIMEOUT_SHIFT 0, fair status inputs
     - smtbmc bitwuzla
     - Cover, BMC, depth 140
     - Reached ``LINK_LOCKED`` in step 135, about 4 min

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
a re-seed or a cold start) and of the cycles since reset or the last loss of lock. The timeouts,
the mode-change drain (69 cycles in the full build, 113 in the reduced one) and the budget are the
numbers of the supervisor section, written into the checker independently of the RTL. We prove
the full build's timeouts (``TIMEOUT_SHIFT`` = 0) and the reduced build's, which are 8 times
longer (``TIMEOUT_SHIFT`` = 3). Nothing is scaled down, because k-induction does not depend on the
length of a timeout.

Without fairness (task dwell) the status inputs, power, commits and resets are all free.
``dwell_bound`` then states that no state other than ``LINK_LOCKED``, ``LINK_FADE`` and
``LINK_MODE`` outstays its timeout (1 cycle for ``LINK_RESET``). ``mode_dwell_bound`` states the
same for ``LINK_MODE`` and its drain, and fails.

With fairness (task lock) the inputs stay free except for these assumptions:

* Every power block is at or above the loss-of-signal threshold. No commit changes the rate or
  the modulation, and the committed set that ``rst_n`` loads has the rate and modulation that stay
  active. A fade or a mode change starts a new cold start and is outside this budget.
* ``agc_settled``, ``timing_locked`` and ``freq_locked`` arrive at the latest in the last cycle
  before their state's timeout. In ``LINK_FREQ`` a polarization failure on start matrices 0 to 2
  also counts.
* On start matrix 3 there is no singularity or false lock, and ``cma_converged`` and
  ``frame_locked`` arrive at the latest in the last cycle before their timeouts.

On matrices 0 to 2 the equalizer, frame search and failure inputs are free, so each of them can time
out or fail at any point. ``lock_in_budget`` then states that the link is in ``LINK_LOCKED`` within
192 + 2,048 + 4 × (1,024 + 896 + 128 + 544) = 12,608 cycles (100,864 in the reduced build) of the
first ``LINK_AGC`` cycle after reset or after lock was lost. ``cold_start_only_from_lock`` states
that no cold start happens during an attempt. ``attempt_on_schedule``, ``timer_tracks_dwell``,
``seed_shown``, ``pending_same_mode`` and ``no_fade_or_mode`` make the proof inductive. The cover
task shows that the assumptions leave a path to ``LINK_LOCKED``, so the proof is not vacuous.

In trials on copies of the supervisor, a frame timeout of 545 cycles and a cold start after the
third start matrix were both caught. We did not prove that 12,608 is reached, only that it is not
exceeded, and the build with the FFT state is not proved.

Simulation of the same properties
---------------------------------

``make formal-sim`` runs ``scv_formal_sim_tb`` for 80,000 cycles with a reset at the start and one
at cycle 40,000. It sweeps every pair of 8-bit angles through the cell with random R and V bits and
takes random pairs at widths 9 to 12. It runs the elastic buffer at LANES 3 and 9, the frame unit at
LANES 9 with its real correlator and slip chain, and the supervisor with fair random status inputs
(full-build timeouts), and fails if the link locks fewer than 2 times. The assumptions are checked
as assertions there, so the stimulus is held to them. In the last run every assertion held and the
link locked 37 times. A copy of the elastic buffer with a wrong carry index, a copy of the
supervisor with a 545-cycle frame timeout and a copy of the frame unit that ignores the swap on one
polarization each failed it. The random decisions rarely form a training word, so the swap itself is
left to the proof.

What is not covered
-------------------

* The full build (65 lanes) is not proved. The elastic buffer proof at 3, 5 and 9 lanes and the
  frame proof at 9 lanes are the small sizes.
* The frame unit's correlator, pilot check and slip chain are not proved. The order proof holds
  whatever they do.
* The lock proof leaves out fades, mode changes and the FFT state, and says nothing about warm
  reacquisition, which is not built.
* The cell is proved alone, not inside the tree.

Known issues
------------

``supervisor`` mode_dwell fails. A commit that changes the rate or modulation and is applied while
the state is ``LINK_MODE`` keeps the state in ``LINK_MODE`` without restarting the timer. If it is
applied in the last cycle of the drain (timer 68 in the full build), the timeout test never holds
again, because the timer only counts up, and the link stays in ``LINK_MODE`` with every loop held
until ``rst_n``. The counterexample commits a rate change in the first cycle after reset, which
applies at once without frame lock and enters ``LINK_MODE`` in step 3. With frame lock and boundary
pulses from the free inputs, further mode-changing commits apply inside ``LINK_MODE``, the last one
at timer 68 in step 71, and the timer passes 68 in step 72. Software reaches this with two
mode-changing commits written one drain apart, since frame_run stays up during the drain and the
frame unit keeps sending boundaries. A second, milder effect of the same rule is that a mode change
applied during the drain does not restart it.

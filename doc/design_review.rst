Design review
=============

The plan of the block was reviewed before any design work by reviewers who had no part in it and got
only the requirements and the plan. They worked concrete cases through it, recomputed its budgets
and reported the faults they could show. A second review of the fixed plan found six more cases, and
the changes made for them were reviewed again in the same way before they were built. The
acquisition, fade and slip work that followed was reviewed once more before its RTL (the last
table). This page keeps
every finding with its failing case, the fix, and the test or run that covers it. The state column
says what has been run on the design as it stands.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - DR-01
     - QPSK averaging cell with inputs 0.30 and 0 of a period added half a period when the
       difference
       passed a quarter period and returned 0.65 instead of 0.15. About 16% of first-level cells came
       out π/4 wrong with R = 1.
     - high
     - Add half a period only when the difference exceeds half a period, with a commutative tie
       rule, and keep the output within a quarter period of both inputs.
     - ``test-cpe`` (``test_cell_exhaustive``, ``test_cell_tie_and_band``, ``test_windows_qpsk``);
       the formal proof of the cell in ``make formal``
     - cell tests pass; formal in ``doc/spec/formal.rst``
   * - DR-02
     - Two consecutive wrong pilots at BER 1e-3 confirmed false slips thousands of times a
       second and
       left 31 rotated symbols unerased. A slip and slip back across one pilot left rotated symbols.
       The delay line was too short for a confirming pilot in lane 0.
     - high
     - Soft confirmation of slips, erasure of every interval bounded by a disagreeing pilot, and a
       delay line that covers every deciding pilot for a pilot in any lane. The confirmation rule
       was changed again after the second review (C5-1 below).
     - ``test-frame_pilot`` (``test_slip_mid_interval``, ``test_slip_and_back``,
       ``test_isolated_pilot_errors``, ``test_slip_on_block_boundary``, ``test_consecutive_slips``,
       ``test_phase_jump``)
     - passes in the unit testbench and in ``test-top-pilots`` on the locked chain. An estimator
       slip that returns between two pilots is erased through the phase estimator's doubt flags
       (``test_slip_back_between_pilots``); a carrier excursion that returns between pilots is not
       (R4-9, ``test-top-slips``)
   * - DR-03
     - The DD error paired with the equalizer window by a fixed cycle delay was paired with
       the wrong
       window after every bubble, because the phase estimator sends its last 8 lanes with the next
       valid block.
     - medium
     - A valid-block tag on every symbol block; the equalizer pairs by tag and lane.
     - ``test-pol_demux`` (``test_dd_cadence_full``, ``_half``, ``_quarter``) with the pairing
       assertion in the checker
     - passes
   * - DR-04
     - The 9-lane build could not form the first estimates of a block at N = 2, because one previous
       block of 9 symbols does not hold the 10 symbols needed.
     - medium
     - History sized in symbols (16 in the phase estimator) and kept across valid blocks in every
       unit with a look-back.
     - ``test-cpe`` (``test_windows_qpsk`` and ``test_windows_bpsk`` for N = 2 to 8 on the 9-lane
       build)
     - passes
   * - DR-05
     - Two 32-bit adds in one stage (2.2 ns) do not fit the 2.083 ns period.
     - medium
     - One multiply, or two adds up to about 20 bits, or one wider add per stage; wide recursions
       fed a stage ahead.
     - Synthesis of every unit at the slow corner (``make synth-unit``) and of the whole block
       (``make synth``)
     - every unit meets by the synthesis estimate except the frame unit (114 ps short), see the
       README
   * - DR-06
     - A register reset mid-frame at 7.68 GBd returned the running mode to its defaults, and a
       histogram read right after ``rst_n`` returned old counts.
     - high
     - The active configuration lives in the datapath and is reset only by ``rst_n``; the histogram
       window answers with an error until its clear sweep is done.
     - ``test-regs`` (``register_reset_in_traffic``, ``first_access_after_reset``),
       ``test-supervisor`` (``commit_rules``), ``test-top`` (``register_reset_in_traffic``)
     - passes
   * - DR-07
     - A clipped burst read as zero power and raised loss of signal. A fade that returned 7
       dB weaker
       never cleared. A fade during a cold start was not seen.
     - high
     - Saturated samples count as full scale; return is measured from the fade minimum or an
       absolute floor; a new reference after each lock. Refined by C2-1 below.
     - ``test-rate_adapter`` (``test_clipped_burst_after_fade``), ``test-supervisor``
       (``loss_of_signal``)
     - passes
   * - DR-08
     - A fade shorter than the loss-of-signal window that returned with a 45° polarization rotation
       froze nothing and sent wrong frames with normal LLRs.
     - high
     - Lock quality from unexplained pilots, low-power flags erased before loss of signal, and the
       interval erasure rule. Refined by C1 and C1-1 below.
     - ``test-frame_pilot`` (``test_burst_loses_lock``, ``test_suspect_exit``,
       ``test_fade_new_polarization``); ``test-top-reduced`` (``short_fade_new_polarization``)
     - passes on both builds
   * - DR-09
     - Loops that update per valid block take 2 or 4 times longer at the lower rates, so warm
       acquisition missed 4,096 cycles; a 45° real rotation put CMA at a saddle.
     - high
     - Loops designed in cycles, warm frame lock on one training word, CMA with the orthogonality
       constraint on the Y filter, room for one re-seed.
     - ``test-pol_demux`` (cadence tests), ``test-freq_est`` (``cadences_and_bubbles``),
       ``test-rate_adapter`` and ``test-timing_recovery`` (the /2 and /4 cadences);
       ``make test-top-acquisition-full`` (cold starts of 2,533 to 2,725 cycles against 32,768,
       valid frames 665 cycles after a fade against 4,096)
     - measured in every mode on the full build (``make test-top-modes-full``): cold starts of
       2,520 to 6,546 cycles against 32,768 and fade returns of 408 to 658 cycles against 4,096,
       all warm; the re-seeded warm worst case at 7.68 GBd is counted (3,979 cycles), not measured
   * - DR-10
     - The phase estimator alone costs 0.48 dB at N = 4, and PDL ahead of the noise costs an ideal
       receiver up to 1.15 dB, leaving no room within 0.8 dB.
     - high
     - Penalty measured at N = 8; noise added at the receiver input ahead of the PDL element.
     - ``test-top-penalty``
     - 0.39 dB above theory and 0.09 dB below the model
   * - DR-11
     - Saturation flags ORed over every tap erased 0.4% of symbols at full rate for harmless clips.
     - medium
     - Flags travel through the main taps only.
     - ``test-ingest`` (``test_clip``), ``test-timing_recovery`` (``controls``)
     - passes
   * - DR-12
     - A 64-lane datapath overflows the elastic buffer at +50 ppm once every 312 cycles.
     - high
     - 65 lanes with explicit bubbles, output kept at 64 lanes; the carried fill is bounded.
     - ``test-timing_recovery`` (``ppm_plus``, ``ppm_minus``), ``test-timing_recovery-long``
       (1.09e5 cycles), the formal ordering proof
     - unit tests pass
   * - DR-13
     - The fourth-power FFT range on equalized symbols is ±Rs/8, short of ±2.5 GHz at 15.36 and
       7.68 GBd.
     - high
     - The alias is chosen by a coarse T/2-lag estimate unambiguous to ±Rs.
     - ``test-freq_est`` (``coarse_t2_offsets``, ``fft_offsets_full_rate``, ``fft_lower_rates``:
       ±2.5 GHz at each symbol rate); ``test-top-reduced`` (``cold_start_lower_edge``,
       ``cold_start_upper_edge`` at full rate)
     - passes; cold starts at -2.5 and +2.5 GHz in every mode on the full build
       (``make test-top-modes-full``)
   * - DR-14
     - The fourth-power tone vanishes before polarization demultiplexing for some states.
     - medium
     - The FFT search runs on equalized symbols after CMA.
     - ``test-freq_est`` (``fft_offsets_full_rate``, ``fft_noise_and_bpsk``); the cold starts of
       ``test-top-reduced`` from arbitrary polarization states
     - passes; the tone-free state itself is not driven at the top level

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R2-1
     - At BER 1e-3 the two-of-four lock-quality rule fired about every 21,000 cycles on a healthy
       link, and each warm reacquisition cost about 2,200 cycles of traffic.
     - high
     - Two of four only erases (suspect state); loss of lock at 8 of the last 16 unexplained pilots.
     - ``test-frame_pilot`` (``test_noise_keeps_lock``, ``test_lock_loss_count``)
     - fixed
   * - R2-2
     - A signal returning weaker than the old threshold was declared back and then lost again, so
       the receiver never relocked.
     - high
     - The reference is replaced by the returned power when the signal is declared back and
       tracked until lock; it serves loss of signal and the low-power flag.
     - ``test-supervisor`` (``loss_of_signal``)
     - fixed in the supervisor
   * - R2-3
     - A gradual fade let failed warm and cold attempts overwrite the loop state before loss of
       signal froze it.
     - high
     - Save the loop state while pilots are good and start warm attempts from that copy.
     - ``test-supervisor`` (``gradual_fade``); ``make test-top-gradual``
     - passes in the unit and on both builds (``make test-top-gradual-full``, valid frames 2,713
       cycles after the return)
   * - R2-4
     - In DP-BPSK, CMA cannot separate the polarizations, because both outputs keep unit modulus
       under quadrature mixing.
     - high
     - An acquisition term on the squared outputs with a normalized minimum before leaving CMA.
     - ``test-pol_demux`` (``test_bpsk_quadrature``, ``test_bpsk_random``,
       ``test_bpsk_real_rotation``, ``test_bpsk_cadences``); ``test-top-modes``
     - built: a square-law term and a gate on ``BPSK_GATE``; passes, with the limit of R5-5
   * - R2-5
     - The signed sum of two pilot errors rejected half of all π slips and about 1% of π/2 slips.
     - high
     - Residual-based slip metric (changed again to four pilots by C5-1).
     - ``test-frame_pilot`` (``test_pi_slip_both_signs``, ``test_third_pilot``,
       ``test_window_threshold``)
     - fixed
   * - R2-6
     - Shadow writes or a register reset after a commit changed what the commit applied.
     - medium
     - The commit copies the shadow registers into a pending set in the datapath.
     - ``test-supervisor`` (``commit_rules``), ``test-top`` (``commit_pending_rules``)
     - fixed; passes in the unit and at the top level

Review of the changes
---------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - C1-1
     - After a short fade with a 45° rotation, four agreeing pilots (probability 0.1 at any point)
       ended the suspect state and let about 3 wrong intervals per event leave unerased.
     - medium
     - The suspect state ends only when at most 1 of the last 16 pilots is unexplained. About 1.2
       wrong intervals per such event can still leave before a second unexplained pilot exists.
     - ``test-frame_pilot`` (``test_suspect_exit``, ``test_fade_new_polarization``,
       ``test_fade_hold_ends``); ``test-top-reduced`` (``short_fade_new_polarization``)
     - fixed: a low-power block in lock now erases every interval until 16 pilots in a row agree;
       passes
   * - C2-1
     - A return whose first blocks clip set the new reference to full scale, so every later block
       was flagged low power and acquisition could not converge.
     - high
     - Take the returned reference from the first block without saturated samples and track it
       both ways until lock; the floor test is a level.
     - ``test-supervisor`` (``weaker_return_clipped``, ``clipped_burst_in_lock``)
     - fixed
   * - C3-1
     - A power rise after ``rst_n`` started a warm attempt from a saved copy that was never written.
     - medium
     - A saved-copy-valid bit; a rise without a valid copy starts cold; one rise restart per
       attempt.
     - ``test-supervisor`` (``warm_after_fade``, ``reset_mid_warm``, ``rise_restart_once``)
     - passes
   * - C3-2
     - The save ran about 40 cycles ahead of the pilot judgement, so the copy held updates made on
       the fading signal.
     - low
     - Promote a snapshot only once the pilots covering it are judged good.
     - ``test-supervisor`` (``promotion_timing``, ``fade_before_first_promotion``)
     - passes
   * - C3-3
     - The extrapolation over a long fade wrapped its counter and passed 2.5 GHz.
     - low
     - Saturate the counter and clamp the frequency.
     - ``test-freq_est`` (``warm_start_extrapolation``)
     - passes
   * - C4-1
     - The stated BPSK degenerate family was wrong; at the quadrature 45° state both gradients
       vanish and no detector fires.
     - medium
     - Restate the family, re-seed there within the budget, normalize the gate.
     - ``test-pol_demux`` (``test_bpsk_quadrature``, ``test_bpsk_cadence_quarter``)
     - built: the quadrature state is left to the CMA timeout and a re-seed; passes (R5-5)
   * - C5-1
     - The two-pilot soft rule let noise confirm about 20 false quarter-turn slips a second per
       polarization (500 in BPSK), each sending 31 rotated symbols unerased.
     - high
     - Decide on four pilots with an argmax over the offset and a threshold of twice the largest
       residual difference.
     - ``test-frame_pilot`` (``test_window_threshold``, ``test_noise_on_second_pilot``),
       ``test-top-pilots``
     - fixed
   * - C5-2
     - No outcome was defined when neither rule decided.
     - medium
     - The window slides to the next disagreeing pilot.
     - ``test-frame_pilot`` (``test_window_slides``), ``test-top-pilots``
     - fixed
   * - C5-3
     - A slip late in a frame needed pilots beyond the frame end.
     - medium
     - The next training word decides a pending offset.
     - ``test-frame_pilot`` (``test_slip_at_frame_end``), ``test-top-pilots``
     - fixed
   * - C6-1
     - A commit in the same cycle as the boundary load could be lost.
     - medium
     - The old set loads and the new commit stays pending.
     - ``test-supervisor`` (``commit_rules``)
     - fixed
   * - C6-2
     - ``rst_n`` alone loaded never-committed shadow values; a commit during ``rst_n`` completed
       into a set held in reset.
     - medium
     - Load from the last committed set at ``rst_n`` release; PSLVERR for a commit while ``rst_n``
       is low.
     - ``test-regs`` (``committed_set``), ``test-supervisor`` (``commit_and_resets``),
       ``test-top`` (``datapath_reset_alone``)
     - fixed
   * - C6-3
     - Lock lost while a commit was pending either never applied it or cut a frame short.
     - medium
     - Apply at the end of the frame in progress, or at once if none is in progress.
     - ``test-supervisor`` (``lock_lost_while_pending``)
     - fixed
   * - C6-4
     - A single-cycle load at the frame unit's input switched units ahead of and behind it at
       different symbols, so a decoding change could decode a frame tail in the wrong mode.
     - medium
     - Decoding fields switch with the frame's first symbol in each unit; a mode change cold start
       waits for the frame's last word to leave.
     - ``test-supervisor`` (``rate_change_mid_frame``, ``mode_change_inside_drain``), formal
       ``supervisor/mode_dwell``
     - fixed in the supervisor; the switch of decoding fields with the frame's first symbol waits
       for differential decoding and BPSK
   * - C7
     - Two figures given for the new channel could not be reproduced.
     - low
     - Figures restated in the channel section from the review's computation.
     - ``make model-ber``
     - fixed

Review of the demapper packing
------------------------------

The demapper's payload packing was rebuilt for timing (a pipelined rank count and a ring of word
slots in place of a shifting buffer) and reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - P-1
     - Reduced build, back-to-back frames, a block that completes a full word and the padded last
       word while another full word waits: the padded word left 8 cycles after its block, where the
       specification promised at most 7.
     - low
     - The specification now states one extra cycle for every complete word waiting ahead, so at
       most two in the reduced build and one in the full build.
     - Reviewed against the unit model, which agrees with the RTL; not in the unit tests, whose
       model sends one word a cycle
     - fixed in the specification
   * - P-2
     - With ``llr_scale`` = 0 every kept bit leaves as LLR +1 and loses its hard decision.
     - low
     - An LLR that rounds to 0 takes its sign from the rotated value, so every kept bit keeps its
       hard decision.
     - ``test-demapper`` (``test_zero_scale``)
     - fixed

Review of the acquisition, fade and slip changes
------------------------------------------------

The FFT search, the equalizer's detectors and saved taps, the supervisor's warm path and saved loop
state, and the frame unit's doubt flags, fade hold and differential decoding changed the plan. Each
changed plan was reviewed before its RTL by a reviewer who had no part in it, in the same way as
before.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R4-1
     - The power-rise restart compares with the lowest block power since the episode began and
       needs only 8 steps (1.5 dB). On a steady signal in the reduced build (block scatter about
       4 steps) it fired in every simulated attempt after a median of 155 to 557 blocks. It
       restarted attempts and used up the one rise. In the full build a return ramp or 1.5 dB of
       scintillation does the same.
     - medium
     - Arm the rise only after a block of the episode lay below the loss-of-signal threshold, and
       measure it from the minimum taken while low.
     - ``test-supervisor`` (``rise_quiet_on_scatter``, ``rise_restart_once``)
     - fixed in the supervisor; passes
   * - R4-2
     - The warm budget of 3,904 cycles starts at ``warm_start``. It leaves out the return
       detection, the power latency and the delay from frame lock to the first output word, about
       100 cycles at 7.68 GBd. About 4,010 of 4,096 cycles remain, with no margin, and the first
       complete frame comes after 4,096.
     - low
     - State the interval as power back at the ADC to the first ``frame_start`` word, and fit the
       fixed latencies into the warm timeouts.
     - Top-level warm reacquisition at 7.68 GBd with one forced re-seed, timed from the ADC power
       step
     - interval and latencies stated in the supervisor section (3,979 of 4,096 cycles at
       7.68 GBd after the warm frame timeout was cut to 272); the full-build test meant to force
       the re-seed returned warm without one (``warm_reseed_quarter_rate``, a known failure), so
       the worst case is counted, not measured
   * - R4-3
     - The supervisor's hold table holds the frame flywheel count during a fade and clears the
       unwrap carry on warm and cold start. Neither unit has such an input, so frame lock drops
       after 3 missed words and the carry is kept.
     - low
     - Describe the units' real behaviour, or add the inputs to the frame unit and the phase
       estimator.
     - ``test-supervisor`` and a top-level fade of 5 frames in lock, against the stated rule
     - fixed in the specification, which now states what the frame unit and the phase
       estimator do; the top-level long fade is not run
   * - R4-4
     - A commit that lowers ``slip_rate_limit`` below the current count in mid-window leaves it
       undefined whether ``IRQ_SLIP_RATE`` comes.
     - low
     - Fire once per window in the cycle after the count is first at or above a nonzero limit,
       with the new limit in force from its boundary.
     - ``test-supervisor`` (``slip_rate_interrupt``)
     - level rule built; limit 0 and a limit lowered in mid-window pass
   * - R4-5
     - The equalizer clears ``cma_converged`` and its detector flags at the end of the
       ``eq_reseed`` cycle. In that cycle the supervisor, already in ``LINK_CMA``, still reads
       them. So every re-seed after CMA had converged skips CMA. A detector fault counts twice, so
       a warm attempt starts cold instead of re-seeding once.
     - high
     - Drive ``cma_converged``, ``eq_singular`` and ``eq_false_lock`` low in any cycle with a
       seeding or start pulse (or ignore them in that cycle), and assert one re-seed per fault.
     - ``test-supervisor`` (``reseed_ignores_stale_flags``), ``test-pol_demux`` (checker
       assertions on the status in a restart cycle), ``test-top-reduced``
       (``singular_start``)
     - fixed in both units; passes
   * - R4-6
     - The warm start adds the saved Doppler rate times ``saved_age``. The loop's rate register is
       noise. The loop modelled at Es/N0 12 dB gave 36 kHz per cycle rms, against 0.21 Hz per
       cycle for 100 MHz/s. The load is then 360 MHz off after a 21 µs fade and on the 2.5 GHz
       clamp after about 0.1 ms. Pull-in then misses the 256-cycle warm timeout, and at 7.68 GBd
       the loop locks one alias off.
     - high
     - Drop the extrapolation, or clamp the rate to the required ±100 MHz/s so that it adds at
       most 3.5 MHz. A 2^16-cycle average of the loop's rate is still noise (about 1,660 LSB).
       The fix must say that the extrapolation is bounded, not measured.
     - ``test-freq_est`` (``warm_start_static_offset``)
     - fixed: a rate average over 2^16 cycles, clamped to 93.9 MHz/s, moves the frequency by
       at most 3.3 MHz; passes
   * - R4-7
     - A re-seed in ``LINK_FFT`` does not stop the search. If the return to ``LINK_FFT`` falls in
       the cycle of the old search's ``fft_done``, the supervisor leaves with the old result. The
       restarted search then loads the frequency about 1,850 cycles later, during DD, frame search
       or lock.
     - low
     - ``eq_reseed`` abandons the search, and ``fft_done`` and the load are suppressed in a cycle
       with ``fft_start``.
     - ``test-freq_est`` (``fft_start_rules``)
     - fixed; passes
   * - R4-8
     - In BPSK, CMA accepts the quadrature mix (s1 + j·s2)/√2, whose square is ±j·s1·s2 on both
       outputs. The square-law spectrum is then flat, so the FFT search returns noise and the
       matrix is lost.
     - low
     - State that the BPSK search waits for the equalizer's BPSK acquisition term, and list cold
       BPSK acquisition as not built until then.
     - Cold BPSK acquisition from the quadrature-mixed state (``test_top_modes``,
       ``bpsk_quadrature_start``)
     - built: the equalizer's BPSK term; the top-level quadrature start is in CI
   * - R4-9
     - Injected phase jumps of ±90° or ±100° within one pilot interval move the fourth-power
       estimate by 0 or 57 of 512 units. So no doubt flag is set, both pilots agree, and about 20
       symbols leave rotated with full LLRs. The plan claims that this gap is closed.
     - high
     - Restrict the doubt claim to slips made by the unwrapping. Keep a top-level jump-pair test
       in the known failures, because only differential decoding or denser pilots can cover it,
       and state it as a limit of pilot-based slip containment.
     - ``test-frame_pilot`` (``test_jump_back_between_pilots``, listed as a known failure)
     - open as a limit of pilot-based containment: an excursion rule now flags those that the
       estimate follows (261 of 1,000 events still leave wrong symbols unerased in
       ``make test-top-slips-long``, against 307), and a 90° or 180° excursion that returns inside
       one interval leaves no trace on the estimate
   * - R4-10
     - The pilot-ratio branch of the false-lock test needs frame lock. The supervisor ignores
       ``eq_false_lock`` in ``LINK_LOCKED``, so the branch never leads to a re-seed, and a lock
       with 25% to 50% pilot errors stays erased with no recovery.
     - low
     - Start a warm attempt with an immediate re-seed when ``eq_false_lock`` rises in lock, or drop
       the branch and its test.
     - ``test-supervisor`` (``false_lock_in_lock``); a top-level lock held at 30% pilot errors is
       not run
     - fixed: a false lock in lock starts a warm attempt that re-seeds at once; passes

Review of the rate, BPSK and slip changes
-----------------------------------------

Four plans changed the design in this round: mode changes that drain in the old mode and apply with
the cold start, the equalizer's DP-BPSK acquisition term and gate, the phase estimator's excursion
rule and support bit, and timing gains that return to the full-rate value once the loop is locked.
Each was reviewed before its RTL by a reviewer who had no part in it. Several of the reviewer's
figures come from small floating-point models written from the plans, not from the bit-exact
models.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R5-1
     - A rate change from 30.72 to 7.68 GBd applies the new set with the cold start, but about 22
       blocks made at full rate are still in the rate adapter's power and gain stages and in
       timing recovery. They reach the equalizer one per cycle while it reads F = 4, so its
       cadence assertion fires in every change to a lower rate. The claim that no unit sees a new
       mode beside an old one does not hold for blocks in flight.
     - medium
     - State a flush after a mode cold start, or carry the rate code with each block and check the
       cadence per code, and correct the claim. The rates plan drops the blocks inside timing
       recovery. It relies on a 13-cycle drop in the rate adapter that neither the rate adapter's
       section nor any plan specifies, and without it about 12 full-rate blocks still arrive back
       to back.
     - ``test-rate_adapter`` (``test_mode_change``, no block in the stated cycles); top-level mode
       change from 30.72 to 7.68 GBd and back in lock, with every checker bound, on both builds
     - fixed: the rate adapter holds its outputs low for 13 cycles and timing recovery drops 10
       cycles of blocks on any change of ``cfg.rate``; ``test-rate_adapter``, ``test-
       timing_recovery`` (``rate_change``) pass; one block made in the change cycle itself still
       leaves, as the timing section states
   * - R5-2
     - Under the new rule a mode change is applied at the end of the drain, which is not a frame
       boundary, usually with frame lock still held. The kept checker assertion (applied only at a
       boundary or with lock lost and the output empty) fails there. ``rate_change_mid_frame`` and
       ``mode_change_inside_drain`` still expect the old behaviour. The register description still
       loads the active set and raises ``COMMIT_DONE`` at the boundary.
     - low
     - Allow three apply points in the assertion (a boundary for a set that keeps the mode, the end
       of the drain, an empty output without lock), and update both tests and the register
       description.
     - ``test-supervisor`` (``rate_change_mid_frame``, ``mode_change_inside_drain``) with the checker
     - fixed: three apply points in the checker, both tests and the register description updated;
       passes
   * - R5-3
     - A committed ``cpe_n`` reaches the phase estimator about 18 input blocks after the block that
       holds frame symbol 0 has passed it. So at full rate it changes about 1,200 symbols into the
       next frame (about 300 at 7.68 GBd), where the plan says the first blocks and the register
       description says the next frame.
     - low
     - State the block at which the new ``cpe_n`` applies, and correct the register description's
       example. Or switch it at frame symbol 0 if the frame must be whole.
     - Top-level commit of N = 4 to 8 in lock, with the model switching at the stated block
     - stated: the block at which a new window takes effect is given in the supervisor section and
       doc/interface.rst
   * - R5-4
     - The addendum cuts the warm frame-search timeout from 288 to 272 cycles. The recount holds,
       at 3,979 of 4,096 cycles at 7.68 GBd, with one word needing at most 262 cycles. But the state
       table, ``warm_timeout_to_cold`` and the checker's scaled timeouts still use 288.
     - low
     - Give 272 (2,176 scaled) in the state table, the test and the checker, and keep 288 only as
       the budget allowance.
     - ``test-supervisor`` (``warm_timeout_to_cold``, ``scaled_limits``); warm reacquisition at
       7.68 GBd timed from the ADC power step
     - fixed: 272 in the state table, the tests and both checkers; passes
   * - R5-5
     - The BPSK square-law term is weighted by conj(m), and \|m\| = cos²2θ on the family. So the pull
       along the family is proportional to cos²2θ·sin 4θ, cubic near the quadrature state, not to
       sin 4θ. In a one-tap model a start at θ = 40° is still at 38.5° after 1,024 cycles. From
       entry 0 over random channels, 13% of starts miss the 1,024-cycle CMA timeout noise-free
       (QPSK 2%), and 71% at 6.8 dB with 3 dB PDL (QPSK at 9.8 dB: 43%). A warm attempt after an
       arbitrary rotation then fails both of its starts about half the time at 6.8 dB with PDL.
     - high
     - Normalize the pull: e_B = conj(m/\|m\|)·y(k+1)²·conj(y(k)) - \|m\|·y(k), with the phasor and
       magnitude of m from small tables once a period. The pull is then ½·sin 4θ with no radial
       part (2% and 46% in the same model). State the escape time and the share of starts missing
       the budget at the BPSK BER-1e-3 SNR with PDL. The response uses a power-of-two scale (g up
       to 5), which leaves about ±5° around the quadrature state slow. It reports 9 of 20 starts
       missing at 6.8 dB with PDL, so about 20% of rotating BPSK fades miss 4,096 cycles, and it
       states this as a limit.
     - ``test-pol_demux`` BPSK starts on the family at 35°, 40° and 42° with bounded cycles to
       ``cma_converged``; top-level BPSK warm reacquisition after an arbitrary rotation at 6.8 dB
       and 3 dB PDL
     - mitigated, open at low SNR: a power-of-two gain and a leaky average of m; 9 of 20 modelled
       starts at 6.8 dB still wait for the CMA timeout and a re-seed, stated as a limit in the
       equalizer section
   * - R5-6
     - In BPSK the DD error keeps the quadrature noise, so a good lock has E/T = σ², as in QPSK.
       The false-lock test (4·E > T) then fires below Es/N0 = 6.0 dB, which is BER 2.4e-3 in BPSK.
       At 5.5 dB (BER 3.9e-3) every window flags, and the link re-seeds from lock and never holds
       it. The fallback loses the range it exists for.
     - high
     - In BPSK sum only the in-phase error into E, so that a good lock fires only below about
       3.9 dB (BER 1.3e-2) and the real 45° lock stays at 0.83. Or use 2·E > T. State the SNR
       down to which a BPSK lock holds. The response adopts 2·E > T (a lock then holds to about
       2.8 dB).
     - ``test-pol_demux`` (``test_quiet_noise`` in BPSK at 5.0 dB, ``test_false_lock_identity``
       with the real 45° BPSK lock)
     - fixed: 2·E > T in BPSK; ``test_bpsk_false_lock`` passes (no flag on a good lock at 5 dB, the
       real 45-degree lock flagged)
   * - R5-7
     - m is scaled for 8·G terms, so a period with fewer terms scales m by c and h = \|m\|² by c²,
       and e_B pulls the gain up by about c·(1 - c). The reduced build at full rate has c of about
       0.89 in every period, and the output power settles 6% high (1.42 for a period with c = 0.5
       at /4). That eats into the dispersion test's margin at the BPSK SNR.
     - low
     - Scale M by the term count through a reciprocal table, or take \|m\| and its phasor from the
       count-normalized sum. The response uses h = \|m\|²/q through a reciprocal table, which
       cancels the count if the radius term carries the same 2^g as the first term.
     - ``test-pol_demux`` BPSK on the reduced build with bubbles, output radius against the model
     - fixed: h = \|m\|²/q from averages of both sums through a reciprocal table; the radius is not
       asserted on its own
   * - R5-8
     - The excursion rule uses a span of 8 and a threshold of 160 for every N. At N = 8 (the
       penalty setting) it erases 21 of 31 harmful 40° excursions, 78 of 161 at 50°, 123 of 232 at
       135° and 2 to 3% at 70°, 110° and 160° (N = 4: 81 to 100% and about 19%). At N = 2 and 3
       the clean-link cost is 11% and 9% of intervals at 10.5 dB, and 22% and 18% at 9.8 dB.
     - medium
     - Take span and threshold from a table by N (span about 2N, threshold set for a stated cost).
       State catch rates and cost for every N, and the limits per N. The revised plan applies the
       rule at N = 4 and above only and states the weaker N = 8 coverage as a limit. That limit
       quotes 63 to 92% on 12 to 30 events, where the model gives 48 to 68%.
     - ``make measure-cpe-doubt`` for N = 2 to 8; ``test-top-slips`` at N = 8 as well as N = 4
     - partly fixed: the excursion rule acts only at N of 4 and above, and its catch rate and cost
       are stated per N; no table by N, so fewer excursions are caught at N = 8
   * - R5-9
     - The clean-link cost is given at 10.5 dB. At the BER-1e-3 SNR of 9.8 dB both rules flag 2.85%
       of intervals at N = 4 (1.6% at 10.2 dB, and 2.8% with the 7.68 GBd linewidth). For an FEC
       working at 0.8 to 0.9 bit per bit, 2.85% erased costs 0.35 to 0.6 dB, more than the 0.25 dB
       margin of the penalty budget. The penalty test scores only unerased bits, and the overhead
       has no bound.
     - medium
     - State the cost at the BER-1e-3 SNR for every N and at the /2 and /4 linewidths, bound
       ``erasure_overhead``, and carry its SNR equivalent in the penalty budget or count erased bits
       in the penalty test. The revised plan states the costs, and leaves the bound and the SNR
       equivalent to the verification plan.
     - ``erasure_overhead`` at 9.8 dB, N = 4 and 8, full rate and 7.68 GBd, against the bound
     - partly fixed: the frame unit erases only the flagged span of an interval, which costs 0.15%
       of the payload at 9.8 dB and N = 4 in the model (2.55% of intervals before); the erased share
       of every penalty point is stated, and counted as half errors the N = 4 penalty still misses
       its target (about 1.0 dB above theory); ``erasure_overhead`` has no bound
   * - R5-10
     - Clipped symbols show a carrier phase shifted by the ADC-frame phase modulo 90°, and two
       agreeing saturated leaves formed a cell with R = 1. So with the excursion rule, bursts of 8
       and 16 symbols erased their whole interval in 83 and 91 of 200 cases (89 and 132 with mixed
       polarizations), against 34 (56 and 73) with the step rule alone, and about 9% left a lasting
       slip. The revised plan adds a support bit S, which fixes bursts up to 2N. At N = 4, bursts
       of 12 and 16 symbols still flag their interval in 70 to 91% of cases and slip in 16 to 28%.
       Each slip raises ``slip_event`` towards ``IRQ_SLIP_RATE``, and ``clipped_bursts_and_signs``
       (1 to 16 symbols, LLRs kept beyond three symbols) still fails. At the top level it erased
       7 of 16 burst intervals at N = 8, because the unflagged neighbours that the outer taps reach
       enter the trees as reliable.
     - medium
     - Bridge the burst. Take n_j against the last estimate whose window is free of saturated
       symbols, give no flag on estimates whose window holds one, and erase those N symbols on each
       side, widening the window test by two symbols for the outer-tap neighbours. In the model
       this leaves no lasting slip and no extra flagged interval. Otherwise, state the rule for
       bursts longer than 2N in the test, keep burst slips out of the slip-rate count, and list the
       failing test among the known issues.
     - ``test-top-llr`` (``clipped_bursts_and_signs``) with bursts of 4, 8, 12 and 16 symbols at
       random carrier phase, N = 4 and 8, with the erasures and ``slip_event`` count stated
     - partly fixed: a support bit keeps averages of saturated symbols unreliable (10 of 391
       modelled bursts flagged instead of 82), and the frame unit now erases only the flagged span
       of an interval; at the top no burst interval is erased whole, but 2 of 16 outputs still erase
       symbols beyond the taps' reach (``test_top_llr.clipped_bursts_and_signs``, a known failure)
   * - R5-11
     - Pilot k owns slot k + 1, so the interval after pilot k is bounded by slots k + 1 and k + 2,
       but the erasure rule says slot k or slot k + 1. Read literally, an isolated wrong pilot j
       erases the intervals after pilots j and j + 1 instead of j - 1 and j, and the new bullet
       that adds slot 0 to interval 0 would be redundant. A model written from the text disagrees
       with the RTL.
     - low
     - Write slot k + 1 or slot k + 2 (mod 64), or index intervals by their opening pilot's slot
       throughout, and restate the interval-0 bullet in the same terms.
     - ``test-frame_pilot`` (``test_isolated_pilot_errors``,
       ``test_missed_word_erases_first_interval``) against a model written from the corrected text
     - fixed: the frame unit's section bounds the interval after pilot k by slots k + 1 and k + 2
       in every rule, and the interval-0 rule names slot 0; both tests pass
   * - R5-12
     - With 7.68 GBd committed, ``cfg.rate`` goes from the reset default to 2 in the second cycle
       after ``rst_n`` is released. Timing recovery's rate register was loaded with the default by
       reset, so it discards the block taken in the first cycle after the release. This contradicts
       "a reset alone never drops a block" and the reset rule that such a block is taken like any
       other.
     - low
     - State the exception for a committed rate other than full rate, or let the rate register
       follow ``cfg.rate`` while the link state is ``LINK_RESET``.
     - Top-level ``rst_n`` in mid-traffic with 7.68 GBd committed and a block in the first cycle
       after the release
     - stated: the reset sections of the rate adapter and timing recovery give the exception; the
       reset tests of ``test-top-mode-change-long`` drive such a block but do not check it
   * - R5-13
     - The timing plan now keeps the integral gain unscaled, so at /4 its corner moves from 128 to
       2,048 cycles during acquisition. But the test results and the lock-time table are the same,
       figure for figure, as in the version that scaled it, and the only run quoted for the new gain
       has no clock offset.
     - low
     - Rerun the unit tests and lock times with the new gains and the tracking flag, including /2
       and /4 at ±50 ppm, and say which figures come from which version.
     - ``test-timing_recovery`` (``lock_time_half``, ``lock_time_quarter`` at ±50 ppm, both
       builds)
     - partly done: lock times rerun with the new gains on the full build (``test-timing_recovery-lock-full``,
       also at /4 with a 2.5 GHz carrier); /2 and /4 at ±50 ppm not run

Review of the erasure-rule changes
----------------------------------

The pilot classes, the stricter doubt limits and the flagged-span erasure were reviewed before their
RTL by a reviewer who had no part in them, with the bit-exact model of the phase estimator. The
first three findings below concern rotated symbols that leave unerased, the fifth the erasure
budget.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R6-1
     - A +50° carrier excursion on offsets 1 to 12 of an interval at N = 4 and 10.2 dB first
       raises a flag at offset 14, so the span rule erases offsets 12 to 21 and offsets 1 to 11
       leave a quarter turn off, where erasing the flagged interval whole had covered them. The
       reviewer counted 27 of 39 harmful 45° excursions left rotated (6 before), 41 of 55 at 50°
       and 53 of 72 at 135°.
     - high
     - Use the span only around step flags and flags next to a saturated symbol, and erase the
       whole interval around a flag of the excursion rule alone.
     - ``make measure-cpe-doubt`` (clean-link cost of that rule); ``make test-top-slips-long``
     - fixed: the doubt interface carries step and excursion flags apart, and an excursion flag
       erases its interval whole (R7-3 below)
   * - R6-2
     - A 90° carrier jump at offset 20 of interval k that returns at offset 10 of interval k + 1
       turns pilot k + 1 only. When noise leaves it within 67.5° it is weak, no estimator flag
       is raised, and 22 rotated symbols leave with normal LLRs (2.5 to 3.8% of such events in
       the reviewer's model). An estimator slip that crosses a pilot and returns exactly on the
       next one leaves its flags outside the intervals that the weak pilot bounds.
     - high
     - Make a weak pilot disagree when the same pilot on the other polarization shows the same
       nonzero offset, and let a weak pilot also look at the doubt flag of the interval on its
       other side.
     - ``test-frame_pilot`` (``test_weak_pilot_both_polarizations``,
       ``test_weak_pilot_doubt_before``, ``test_weak_pilot_errors``)
     - fixed: both rules built in the frame unit and its unit model; the tests pass. ``make
       test-top-slips-long`` left wrong symbols in 35 of 39 returning 90° and 180° jumps (37
       before) and 358 of 1,000 events in all (361 before), with the clean-link overhead unchanged
       (0.13% and 0.11%)
   * - R6-3
     - A one-way quarter-turn slip at offset 8 of interval k whose pilot k + 1 noise moves back
       below 45° (about 1 to 2 slips in 10^3) has that pilot agree at once. The window opens at
       pilot k + 2 and confirms, so interval k keeps the old correction in both of its slots and
       loses only its flagged span. Offsets 18 to 31 leave rotated, and the slip corrupts two
       intervals.
     - medium
     - When a window confirms slip m from pilot j, mark pilot j - 1 as disagreeing if its error
       leans toward m by more than 64. Interval j - 2 then waits for pilot j + 3, which needs one
       more block of delay line on the full build and four on the reduced one at the frame end.
     - none
     - fixed: built with R7-2 and R7-10 below; ``test_top_slips.slip_next_pilot_reads_back``
       passes
   * - R6-4
     - Pilot 123 reads a weak offset from noise. Its window is decided only by the next training
       word, 190 symbols after interval 122 starts, while the delay line covers 158. The first
       blocks of interval 122 leave while the pilot is pending, written as disagreeing, and are
       erased though its final class is weak. A model written from the class table disagrees with
       the RTL at the frame end.
     - low
     - State that a block uses the classes in force when it leaves, or lengthen the delay line.
     - ``test-frame_pilot`` (``test_slip_at_frame_end``, ``test_weak_pilot_errors``, pilot 124)
     - stated: the frame unit's section says that every block reads the slots as they stand when
       it leaves the delay line
   * - R6-5
     - The budget left out noise-made suspect episodes. Two unexplained pilots among four happen
       about 3p² a pilot (p = 2.2·10^-3 at 10.2 dB), and each erases about 17 intervals, 2.5·10^-4
       of payload at 10.2 dB and 7·10^-4 at 9.8 dB, which takes the counted penalty at N = 4
       beyond its target.
     - high
     - Keep weak pilots out of the 2-of-4 suspect test (they still count toward loss of lock), or
       state the N = 4 target as unmet.
     - ``test-frame_pilot`` (``test_weak_pilots_not_suspect``, ``test_weak_pilot_repeated``);
       ``make test-top-penalty-n4``
     - fixed: weak pilots no longer start the suspect state; the unit tests pass. ``make
       test-top-penalty-n4`` erased 1.04% at 9.5 dB (2.45% before) and the same as before at 10
       to 11.5 dB, so the counted BER still reaches 1e-3 at about 10.82 dB and the N = 4 target
       stays unmet
   * - R6-6
     - Excursions of 70°, 110° and 160° that return between two pilots move the estimate by
       about 20°, below the excursion limit, and are almost never erased (118 of 118, 118 of 120
       and 119 of 120 left rotated at N = 4 and 10.2 dB in the reviewer's model).
     - medium
     - State every excursion within about 25° of a multiple of 90° as a limit of the frame format,
       or rely on differential decoding or denser pilots.
     - ``make measure-cpe-doubt``; ``make test-top-slips-long``
     - stated: the frame unit's limits give the flagged share per angle from ``make
       measure-cpe-doubt`` (1 of 60 at 70°, 1 of 61 at 110° and 160°, none at 90° and 180°)

Review of the equalizer's burst flag, the Doppler-rate readout and the monitor's histogram words
------------------------------------------------------------------------------------------------

The same reviewer worked cases through three more plans before their RTL: the saturation flag that
crosses the equalizer's whole reach for symbols clipped on both polarizations, the Doppler-rate
readout from the slope of the NCO frequency, and the histograms that pack two bins into each RAM
word. A fourth plan, registering every output of the rate adapter and the ingest skew, was reviewed
too and found sound, and it is built.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R6-7
     - The burst flag also clears R in the phase estimator, so a burst of L symbols leaves every
       window unreliable once L + 4 ≥ 2N + 1. In the reviewer's model at 10.2 dB, full-scale
       bursts of 5 to 8 symbols at N = 4 went from 0 to 15 lasting slips of 112, and bursts of 13
       to 16 at N = 8 from 3 to 22 of 127. Each such slip raises a slip event and is erased as one.
     - medium
     - Carry the reach-only flag as a bit of its own, which the demapper erases on and the
       gradients skip, while the estimator keeps R = 1; or bridge the burst in the estimator
       (R5-10).
     - ``test_top_llr.clipped_bursts_and_signs``; ``test_top_acquisition.clipped_burst_before_dip``
     - fixed: a burst bit of its own, with R cleared and the clean-bit hold (R7-5 below)
   * - R6-8
     - A DP-BPSK warm re-seed that turns the held taps by a fixed 22.5° along the real-rotation
       family lands on the quadrature state when the held taps already face 22.5°, and the cold
       fallback that follows misses 4,096 cycles at 7.68 GBd.
     - low
     - Turn by 45°, or take the sign from the square-law correlation at the timeout.
     - ``make test-top-modes-quadrature-full``
     - not needed: the turn was not built, because the quadrature returns re-seed from the start
       list and come back warm in 1,817 to 2,157 cycles at the three rates
   * - R6-9
     - The warm-start rate average of the frequency loop was fed from the register that the
       readout replaces. The slope readout is 256 times finer and changes once a window, so a true
       1 MHz/s would clamp the average and extrapolate 93.9 MHz/s after a fade.
     - medium
     - Keep the loop's rate register inside the unit as the source of the average and give the
       readout a register of its own.
     - ``test-freq_est``
     - fixed: the loop's rate register stays internal and feeds the average; the readout has its
       own register
   * - R6-10
     - A commit of a new window size in the cycle after a window ends made the finished window's
       shift use the new size, so a 2^22 window read with the 2^13 shift and saturated.
     - low
     - Carry the shift amount down the pipeline with the window's last sample.
     - ``test-freq_est`` (``doppler_readout_restarts``)
     - fixed: the shift travels with the window
   * - R6-11
     - With two bins in one RAM word, samples in consecutive cycles in bins 2j and 2j + 1 read the
       old word while it is being written. Forwarding matched on the bin would write back a stale
       copy of bin 2j and lose a count.
     - medium
     - Forward the whole word on a word match, or add a write mask; test the pairs directly.
     - ``test-monitor`` (``histogram_word_pairs``)
     - fixed: forwarding matches on the word; the directed test passes and fails on a copy with
       forwarding matched on the bin

Review of the burst bit, the phase hold, the split doubt flags and the fade return
----------------------------------------------------------------------------------

A reviewer with no part in them worked cases through nine changes before their RTL: a burst bit of
its own in the symbol flags, the hold of the last reliable phase, the doubt interface split into
step and excursion flags, the erasure of excursion flags, the pilot before a confirmed slip, the
slip on a block boundary, the lock-quality count during holds and low power, the fade return
against the power held before the fade, and registered unit outputs. The counts below come from the
phase estimator's model (9 lanes, QPSK, linewidth times symbol period 5e-5). The split doubt
interface and the count during holds showed no fault.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R7-1
     - A one-way 90° jump at offset 8 of interval j-1 leaves no doubt flag, because the
       fourth-power estimate does not move. Pilot j confirms the slip, and erasing interval j-1
       only over its last N symbols and a margin, as proposed for a jump on a block boundary,
       lets offsets 8 to about 25 leave a quarter turn off. An estimator slip without a flag (about
       a quarter of them at N = 2) does the same.
     - high
     - Keep erasing interval j-1 whole. The frame unit cannot tell a jump on the pilot from an
       unflagged one earlier in the interval, so a jump on a pilot costs a second erased interval.
     - ``test_frame_pilot`` (``test_unflagged_jump``, the jump at offset 8 and no flags);
       ``test_top_slips.slips_one_interval``
     - fixed as proposed: interval j-1 stays erased whole (``test_unflagged_jump`` passes); a jump
       on a block boundary therefore erases two intervals, listed as a limit of the frame format
       (``test_top_slips.slips_one_interval``)
   * - R7-2
     - Marking pilot j-1 when its error leans toward a slip confirmed from pilot j makes interval
       j-2 wait for pilot j+3. A window opened at pilot 123 is decided by the training word, 222
       symbols after the first symbol of interval 121, against 158 today. The reduced build then
       needs 36 blocks, not 33, and with 33 a slip at offset 8 of interval 121 whose pilot 122
       reads back leaves offsets 8 to 23 rotated and unerased.
     - medium
     - Size the delay line for 222 symbols, ``floor((LANES + 221) / LANES) + 11`` (15 full, 36
       reduced), and update the supervisor's drain and the models. Or leave windows decided by the
       training word out of the rule and list the gap.
     - ``test_frame_pilot`` (slip at offset 8 of intervals 121 and 122 with the next pilot read
       back, reduced build)
     - fixed: the delay line covers 222 symbols, 15 blocks full and 36 reduced, and the
       supervisor's drain follows it (``test_slip_read_back``, ``test_read_back_frame_end`` pass;
       the frame formal proof passes by k-induction at depth 2)
   * - R7-3
     - At N ≥ 4 the entry of a 40° to 50° excursion often raises no flag, since the estimate moves
       over 2N + 1 symbols, and the first flag comes 2 to 4 symbols after the return. Erasing from
       8 + N symbols before the first excursion flag left the first symbols rotated in 18 of 50
       harmful 50° excursions of 14 symbols at N = 4 and 10.2 dB, and in 20 of 56 of 18 symbols at
       N = 8. The whole interval plus 8 + N symbols before it still missed excursions whose return
       flag falls after the next pilot.
     - high
     - Erase the whole interval of an excursion flag, and the whole interval before when the
       flag lies at an offset below 8 + N. On the same runs (lengths 10 to 28, two seeds) this left
       no rotated symbol at N = 4 or 8. Step flags keep the span.
     - ``test_frame_pilot`` (excursion flags only after an unflagged head, and at offset 2 after
       an excursion that ended in the interval before); ``make test-top-slips-long``
     - fixed in the frame unit (``test_excursion_reach`` passes);
       ``test_top_slips.returning_excursions`` still leaves 25 wrong symbols for a -60° excursion
       below the doubt limits and 10 for a +130° one near the frame end, listed
   * - R7-4
     - The clean-link erasure of the R7-3 rule is 0.436% of symbols at 10.2 dB and N = 4 against
       0.103% for the span, about 1.7e-3 more counted BER, and 0.023% against 0.008% at N = 8
       (0.046% against 0.008% at 9.8 dB). The N = 8 counted penalty should move by about 0.1 dB,
       and the known N = 4 miss grows by about 0.3 dB.
     - medium
     - Give both figures in the units' sections and the known issues, and rerun the penalty at
       both windows once the rule is built.
     - ``make test-top-penalty``; ``make test-top-penalty-n4``
     - measured: counted penalty at N = 8 is 10.37 dB, 0.57 dB above theory and 0.06 dB below the
       model (``make test-top-penalty``); N = 4 in the README's results table
   * - R7-5
     - With the burst bit keeping R = 1, a 5-symbol burst at N = 4 has the window of its middle
       symbol reliable only on the three neighbours whose outer taps took clipped samples, so the
       estimate comes from them and the phase hold never starts. For bursts that fill a window the
       hold keeps the estimate of a window whose only reliable leaf is such a neighbour. With the
       neighbours given 0.3 of the clipped value, 23 of 120 bursts of 5 to 7 symbols at N = 4
       slipped, as many as with R cleared (20), and 11 of 120 at N = 8 with 0.15.
     - medium
     - Take the held phase only from a window with a leaf that carries neither ``sat`` nor
       ``burst``, and hold every window without one. Measure with the equalizer's converged taps
       before choosing.
     - ``test-cpe`` (bursts of 2N - 3 to 2N + 4 symbols with burst-flagged neighbours at random
       angles); ``test_top_llr.clipped_bursts_and_signs``
     - fixed with the fallback: burst symbols clear R like saturated ones, and windows without a
       clean leaf hold the last clean estimate (``test_burst_neighbours``; 0 slips in 120 bursts at
       N = 4 and 8 on the model); the CI burst set counts no slip, one wrong symbol near two bursts
       is listed
   * - R7-6
     - Power steps are 0.19 dB. Seeing a return 7 dB weaker after a lock at 20 dB block SNR needs
       a return margin of about 41 steps below the reference. After a lock at 6 dB block SNR the
       noise alone reads 37 steps below the reference and ends a 30 dB fade. With a smaller margin,
       a return 10 dB weaker after a 20 dB lock (51 steps down, still lockable) is never declared,
       and the link stays in ``LINK_FADE`` with every loop frozen, since that state has no timeout.
     - high
     - Judge the return against the fade's own filtered noise floor (for example 4 blocks at
       least 16 steps above it and at or above ``los_floor``), and give ``LINK_FADE`` a timeout
       into a cold start.
     - ``test-supervisor`` (noise after a lock 37 steps above it stays in the fade; returns 36 and
       51 steps down end it); top-level fade 30 dB down, and returns 7 and 10 dB weaker
     - fixed: return at ``los_return`` above the fade's filtered floor, fade timeout 4,000 cycles
       (32,000 reduced) into a cold start (``test-supervisor``;
       ``test_top_acquisition.deep_fade_noise_only`` passes)
   * - R7-7
     - Holding 0 with V = 1 after reset makes the absent output lanes 0 to 7 of the first block
       valid. The QPSK estimate includes the π/4 of the constellation, so the first real symbol
       counts a jump against it for half of all start phases and raises a step flag for a quarter.
     - low
     - Hold only windows with V = 1 and S = 0, and keep V = 0 before the first reliable estimate.
     - ``test-cpe`` (reset under traffic at every start phase)
     - fixed: only valid windows hold, and the held value has V = 0 until the first clean estimate
       (``test_reset_under_traffic`` at 24 depths and 24 phases)
   * - R7-8
     - A register added behind an output that today is masked in the cycle of a restart pulse
       keeps ``eq_singular`` or ``eq_false_lock`` high in the cycle after ``eq_reseed``, so one
       detector fault uses two start matrices. Registering ``pilot_event`` and ``pilot_error``
       behind their counts makes them lag ``pilot_count`` and ``slip_event`` by one cycle.
     - low
     - Register the masked value, and form the pilot flags from the same next-state values as the
       counts.
     - ``test-pol_demux`` checker (flags low in the cycle after a restart); ``test-frame_pilot``
       checker (``pilot_event`` equals a nonzero ``pilot_count``)
     - fixed: masked flags registered, pilot flags from the counts' next state (checker properties
       pass in the unit and top-level builds)
   * - R7-9
     - Without a reference the loss-of-signal threshold is ``los_floor`` (64), below receiver
       noise near 130, so a 30 dB fade during a cold start is never declared and its return is not
       a power rise either. Keeping the old return rule there changes nothing.
     - low
     - State it as a limit with its cold-start time, or have software set ``los_floor`` about 3
       dB above the measured noise.
     - Top-level fade during the cold start, time to the first ``frame_start``
     - stated as a limit in the supervisor section and the README's known issues
   * - R7-10
     - The lean limit of 64 "of 512 a period" is 11.25°, while 64 pilot-error units are 22.5°. At
       11.25° a clean pilot j-1 leans that far in about 19% of confirmed slips and erases interval
       j-2 for nothing, against about 4% at 22.5°.
     - low
     - Give the limit as 64 of 1,024 a turn, taken against the correction finally applied to
       pilot j-1.
     - ``test-frame_pilot`` (errors of 63, 64 and 65 units on each side)
     - fixed: the limit is 64 of 1,024 a turn against the correction finally applied to pilot j-1
       (``test_lean_limit``)

Review of the noise-scaled excursion limit and the frame unit's erasure rules on both outputs
---------------------------------------------------------------------------------------------

A reviewer with no part in them worked cases through the phase estimator's excursion limit scaled to
the measured movement (with the rule extended to N = 2 and 3 and a whole-window condition), the
frame unit's burst pass-through, the suspect state and excursion flags of either polarization
erasing both outputs, the whole interval before an early excursion flag, and the first pilot of a
confirmed window. The counts come from the phase estimator's bit-exact model (65 lanes, QPSK,
linewidth times symbol period 5e-5 unless stated) with the frame unit's erasure rules applied to its
flags. Rule B's match with the old reach condition, the suspect state's cost on a clean link and the
level register's range showed no fault.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R8-1
     - A +50° excursion over offsets 8 to 30 of an interval with a full-scale burst clipped at 14
       to 26, N = 8, 14 dB. A condition that every leaf of both windows be clean removes every
       comparison near the burst, so no flag is raised and offsets 8 to 11 and 29 to 30 leave a
       quarter turn off in 8 of 8 events. No pilot turns, so the pilots cannot help.
     - high
     - Compare every estimate that was not held, as before, and accept the erasures that step
       flags beside a burst cost.
     - ``test-cpe`` (``burst_neighbours``: no flag from a held estimate)
     - fixed; an excursion across a burst has no test of its own yet
   * - R8-2
     - Faded symbols fed the level, so after a 30 dB fade the limit stayed at the ceiling for
       about 540 valid blocks (8 frames on the full build). The leak counted blocks, so the reduced
       build settled seven times faster in symbols.
     - medium
     - Hold the level in blocks with a low-power symbol, and set the leak per build for about
       1,000 symbols.
     - ``test-cpe`` (``test_excursion_limit``, a 256-block fade)
     - fixed
   * - R8-3
     - Copying a suspect start to the other polarization sets its flag after that polarization
       has written the slots of intervals 63 and 64 in the seed-2 false lock, so both still leave
       unerased.
     - high
     - An interval is erased on either output when a bounding slot of either polarization
       carries the suspect flag.
     - ``test-frame_pilot``; ``test_top_acquisition.symmetric_false_lock_mid_frame`` with seed 2
     - fixed (slot-read form built)
   * - R8-4
     - After a polarization step at offset 16 of interval 60, output 1 shows strong wrong pilots
       at 61 and 62 and turns suspect only when pilot 65 decides, while output 0 reads pilots 61 and
       62 right by chance. No slot that bounds interval 60 carries the suspect flag, so its last 16
       symbols leave on output 0 as a 45° mixture.
     - high
     - Also erase an interval on one output when a bounding slot of the other output disagrees
       and is not weak (about 0.04 dB of counted penalty).
     - ``test-frame_pilot`` (``test_polarization_step_other_output``)
     - fixed (a disagreeing slot of either polarization erases both outputs); the seed-2 top-level
       run was not repeated on it
   * - R8-5
     - At 7.68 GBd (linewidth times symbol period 2e-4) and 14 dB the laser's own movement keeps
       the limit near 31°, so the -60° case of the slip test is still missed there.
     - medium
     - State the limit per rate.
     - ``make measure-cpe-doubt``
     - stated in the phase estimator section
   * - R8-6
     - At N = 2 and 3 the rule runs on the N = 4 estimate, whose first flag can lie 12 symbols
       after an excursion's end, while the frame unit's reach used 8 + N.
     - low
     - Reach of 8 + max(N, 4).
     - ``test-frame_pilot``
     - fixed
   * - R8-7
     - The level update and the scaled limit held five or more dependent adds in one stage, and
       the level closed a one-cycle recursion.
     - medium
     - Update the level a cycle after the compare and take the limit from the level two valid
       blocks back.
     - ``make pnr UNIT=cpe``; ``make synth-unit UNIT=cpe BUILD=full``
     - fixed; the unit meets by 546.6 ps in its layout at the reduced size and was not synthesized
       at full size
   * - R8-8
     - With the burst bit carried to the output, the monitor's noise estimate still took burst
       symbols, whose outer taps hold clipped samples.
     - low
     - Add the burst bit to the monitor's skip term.
     - ``test-monitor`` (burst among the skipping flags)
     - fixed
   * - R8-9
     - Events 616 and 978 of the long slip run at N = 4: a slip late in an interval, whose pilot
       before it read toward the slip by noise on Y, was confirmed from that pilot, so Y's interval
       took the new correction before the turn (23 and 27 wrong symbols).
     - high
     - The first pilot of a confirmed quarter-turn window disagrees unless it lies more than
       67.5° from the old correction, which erases both of its intervals.
     - ``test-frame_pilot`` (``test_slip_after_noisy_pilot``); ``make test-top-slips-replay
       SLIP_REPLAY=616`` and ``978``; ``make test-top-slips`` (``slip_confirmed_a_pilot_apart``,
       ``slip_undone_on_one_output``)
     - fixed: event 978 is clean in the long run, and event 616 is erased since an interval is
       erased on both outputs when either output's correction changes at the pilot after it (R9-1)
   * - R8-10
     - Erasing both outputs for an excursion flag of either polarization, with the scaled limit,
       put the model's counted N = 8 figure 0.91 dB above theory by the fit and quadrupled the
       erased share at N = 4.
     - medium
     - Each output reads only its own polarization's excursion flags. A flag on one output could
       erase the other where that output's own movement corroborates it.
     - ``make test-top-penalty``; ``make model-ber``; ``make model-ber-n4``
     - taken in part: flags stay with their own polarization; the corroborated form is not built
   * - R8-11
     - A change of window from N = 8 to 4 started the limit at the floor, so 0.74% of intervals
       were flagged for 200 blocks.
     - low
     - Restart the level at its reset value when the window or modulation changes.
     - ``test-cpe``
     - fixed
   * - R8-12
     - An excursion from late in interval 125 into the training word turns no pilot, and its
       return can be flagged as late as word offset 19, so interval 125 left rotated.
     - high
     - Any excursion flag in the first 32 training symbols erases interval 125.
     - ``test-frame_pilot`` (``test_excursion_into_training_word``)
     - fixed
   * - R8-13
     - At N = 8 the floor of 160, not the multiplier, sets the limit on a clean link, so raising
       the multiplier leaves the N = 8 cost where it was.
     - low
     - Keep the floor; the cost stays within the penalty target with flags on their own output.
     - ``make test-top-penalty``
     - stated
   * - R8-14
     - After rule A was withdrawn, the plan still read the whole-interval-before rule from either
       polarization.
     - low
     - Each output reads its own input polarization for that rule and for the training-word rule.
     - ``test-frame_pilot`` (``test_excursion_both_polarizations``)
     - fixed in the frame section
   * - R9-1
     - Erasing an interval on both outputs when either output's correction changes there costs the
       other output an interval for every estimator slip on one output, so a clean link pays for
       it. Erasing only where both outputs change within a pilot would be free.
     - low
     - Keep the rule for either output. A slot dump of event 616 shows that Y's correction never
       changes there (Y's estimate slipped a quarter turn alone two intervals before and the jump
       turned it back, leaving 23 symbols a quarter turn off), so a rule that needs both outputs to
       change leaves it rotated. The cost is given in the frame section.
     - ``make test-top-slips-replay SLIP_REPLAY=616``; ``make test-top-slips``
       (``erasure_overhead``)
     - stated
   * - R9-2
     - Two outputs that confirm a jump two pilots apart leave the jump's interval rotated on both.
     - low
     - Changes at pilots k and k + 2 on the two outputs also erase interval k on both (for interval
       125, pilot 125 and the next frame's pilot 0). Three pilots apart is a listed limit.
     - ``test-frame_pilot`` (``test_early_change_other_output``,
       ``test_late_change_other_output``)
     - fixed
   * - R9-3
     - Two limits of the frame section no longer said which slips they leave.
     - low
     - Both name a slip on one polarization alone and the cases that stay open.
     - none (text)
     - fixed in the frame section
   * - R9-4
     - Erasing the other output only where both outputs change within a pilot (the cheaper form of
       R9-1) leaves event 616 rotated: 23 wrong symbols on Y, because Y's correction never changes.
     - high
     - Keep the rule for either output.
     - ``make test-top-slips-replay SLIP_REPLAY=616``; ``make test-top-slips``
       (``slip_undone_on_one_output``)
     - fixed
   * - R9-5
     - The frame section, the README and R9-1 described event 616 as a case where Y's pilots agree,
       while Y's estimate had slipped alone and its pilot 83 read weak.
     - low
     - The three texts give the probe's reading.
     - none (text)
     - fixed
   * - R9-6
     - The slot index wraps, so interval 64 reads slot 1 as interval 0 does. It dropped the doubt
       flag of the interval before a weak pilot 64 and took pilot 63's disagreement, so a weak pilot
       64 after an estimator slip in interval 63 left interval 64 unerased.
     - medium
     - The rules for the first interval test the frame index, not the slot (RTL and unit model).
     - ``test-frame_pilot`` (``test_weak_pilot_doubt_before_mid_frame``)
     - fixed

Review of the lean rule and the frame unit's jump and polarization-step rules
-----------------------------------------------------------------------------

A reviewer with no part in them worked cases through the phase estimator's lean rule for short returning
excursions and four changes of the frame unit's erasure rules: an unexplained change of correction in a
differential frame, the other output's flags where this output's pilots look mixed, the reach-back kept
only when the estimate has not moved, and the joint read of a quarter turn on a pilot. The counts come
from the phase estimator's bit-exact model (65 lanes, QPSK, linewidth times symbol period 5e-5 unless stated) with
the lean rule and the frame unit's rules applied to its output as the plans state them. The lean rule's cost
on a clean link showed no fault: it adds 0.003 % to 0.005 % of the payload to the erased share at N = 4
and 0.002 % to 0.004 % at N = 8 between 9.8 and 10.5 dB (1.04 million symbols a point, limit about 730
to 800), against the plan's aim of 0.05 %. The reference estimate of lanes 0 to N after a bubble, the
level's restart and reset values, the timing of the new slot bits and the joint rule's exposure to noise
on both outputs were worked through on the plans' text without a run and showed no fault. The
polarization-step figures of R10-4 come from 60 steps at random offsets at 20 dB without laser noise,
so they carry a few percent of spread.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R10-1
     - A ±50° excursion over offsets 24 to 27 of interval k at N = 4 on a clean link. After the
       return the reference f(i-N-1) lies inside the excursion, so the clean symbols read 100 to 140
       units the other way, fire a run of their own and pass the own-lean test. Pilot k+1 and offset 1
       of interval k+1 are flagged, and interval k+1 loses offsets 1 to 3 (19 of 20 events). At N = 8
       the echo runs up to 15 symbols past the last wrong one.
     - medium
     - Runs of the other sign within 20 runs of a decided run are dropped, so the echo of a returning
       excursion raises no flag (phase estimator section, Short excursions).
     - ``test_short_excursions`` (excursions ending 4 and 8 symbols before the interval end, N = 4
       and 8)
     - fixed; ``test-cpe`` passes
   * - R10-2
     - The reach-back's "moved" test compares estimates 64 symbols apart. Laser walk and estimate
       noise give that difference 10.1° rms at 10.5 dB and N = 4, so a returning excursion reads as
       moved in 2.6 % of events (3.6 % at 9.8 dB, 1.2 % at N = 8) and loses its reach-back. Its
       rotated symbols in interval k-1 leave unerased. One-way jumps folded 30° read "not moved" in 16
       to 24 % and still erase two intervals.
     - high
     - The moved limit is 72 units (25.3°) rather than 64. At 104 units every 30° jump would keep two
       intervals on a clean link, so the rest is listed as a limit.
     - ``test-frame_pilot`` (``test_one_way_jump_near_edge``)
     - partly fixed; listed in the known issues
   * - R10-3
     - In a differential frame, any step flag in interval j-1 explains a change at pilot j. A one-way
       50° or 140° jump whose lean runs start after the jump's symbol is explained, and its one wrong
       difference leaves unerased (3 of 116 at 30 dB, 30 of 84 at 14 dB and N = 8). A quarter-turn
       jump in an interval that also holds a noise step flag (0.07 % to 0.58 % of intervals at 10.5 to
       9.8 dB and N = 4) leaves symbol J wrong.
     - high
     - Not taken. A change in a differential frame is still explained by any step flag of that output
       in the interval before the pilot or on the pilot.
     - none; neither case is in a test
     - open; listed in the known issues
   * - R10-4
     - After a 45° polarization step the estimate wanders toward the axis points, so agreeing pilots
       read on the grid. On the model at 20 dB, a pilot after the step agrees in 44 % of cases and
       reads mixed in 15 % of those. Given that both pilots agree (the failing case), one of them is
       mixed in 26 %, not about 80 %. The mixed-pilot support leaves most failing steps unerased. Its clean-link
       cost is about 0.035 % of the intervals at 9.8 dB and N = 4 (3.9 % per flagged interval), not
       0.01 %.
     - high
     - Support stays the mixed read of pilot k+1 or k+2, or a flag of the output's own next interval,
       in both modes. The share of failing steps it covers on the full build was not measured.
     - ``test-frame_pilot`` (``test_polarization_step_mixed_pilot``), ``test-top-containment``
       (``polarization_step_mid_interval``), ``make test-top-step-sweep``
     - partly fixed; listed in the known issues
   * - R10-5
     - A -90° jump at pilot P read at -70° on X (strong, agrees) and -60° on Y (disagrees), or at -15°
       on X (no lean) and -30° on Y (leans). Both outputs change together, but the slot disagrees on
       one output only, so the joint rule does not apply and intervals P-1 and P are erased on both.
     - medium
     - Taken: a pilot jump is joint when both outputs change by the same m at that pilot and the slot
       disagrees on at least one output.
     - ``test-frame_pilot`` (``test_jump_on_pilot``)
     - fixed; ``test-frame_pilot`` passes
   * - R10-6
     - One-way ±150° jumps at offset 1 of interval k, clean link. Symbols before the jump read 24 to 58
       units toward it against f(i-N-1), pass the 32-unit own-lean test and are flagged with the jump's
       run. Interval k-1 gets a span in 2 of 60 events at N = 4 and 8 of 60 at N = 8, which is the
       second interval that the moved test removes.
     - medium
     - The own-lean limit is 96 units (16.9°).
     - ``test-cpe`` (``test_short_excursions``, ``test_excursion_limit``)
     - fixed; ``test-cpe`` passes
   * - R10-7
     - Excursions folded near 45° give residuals on both sides of ±256, and the run sum cancels.
       -140° for 3 symbols at N = 4 gives rho = -256, 234, 234 and S = 212, no flag, three wrong
       symbols on both outputs. On a clean link 48° x4 is missed in 5 of 41 events at N = 8, 135° x3 in
       5 of 48, 140° x4 in 1 or 2 of 47 at each N.
     - high
     - Each run is summed twice, with residuals of 232 units or more taken one period on, so a run that
       straddles the fold still fires. The magnitude sum changed no count on the model.
     - ``test-cpe`` (``test_short_excursions``), ``make measure-cpe-lean``
     - fixed; ``test-cpe`` passes
   * - R10-8
     - The mixed-output rule reads the doubt table and the mixed bits, which erase nothing in a
       differential frame. A 45° polarization step in mid-interval 91 of a differential frame leaves Y's interval 91 mixed and
       unerased as before, and X's mixed symbols between its flags as well.
     - high
     - Taken: the rule applies in differential frames too.
     - ``test_polarization_step_mixed_pilot`` (differential frame)
     - fixed; ``test-frame_pilot`` passes
   * - R10-9
     - Late one-way jumps (+40° at offset 29 of interval 45, +60° at offset 30 of 102, -150° at
       offset 25 of 79) put excursion flags on both sides of the next pilot. The plan keeps them as a
       limit, so three of six such jumps still erase two intervals on both outputs.
     - medium
     - The flags of the next interval that continue a late jump's run across the pilot are carried
       with it (and, later, on the shifted bit of R11-5).
     - ``test-frame_pilot`` (``test_late_one_way_jump``, ``test_late_edge_jumps``),
       ``test-top-containment`` (``jumps_near_interval_edges``)
     - fixed

Review of the containment mends, the lean rule over both polarizations and the equalizer's DD gain
--------------------------------------------------------------------------------------------------

One reviewer with no part in them worked cases through the mends of the frame unit's differential
explanation, the carried flags of a late jump, the leaning pilot at a pilot's centre and the jump on a
pilot, and the phase estimator's lean rule over runs of 1 to 4 symbols. A second reviewer worked the
normalization of the equalizer's DD step by the gain target. The first used a floating-point model of
its own with an RRC channel, the angle-domain tree and the lean residual (no equalizer, no fixed-point
rounding), and the second arithmetic on the specified formats and small NumPy models. Rates marked as
from a model come from those, not from the design.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R11-1
     - Differential frame at 7.68 GBd and 14 dB, a +50° jump at offset 12 of interval j-1. The walk and
       the estimate's noise bring the phase field's turn across the interval within 72 units of the
       quarter turn that explains a change, and the jump's own flags, which start late, are the step
       flag that the rule asks for. The jump's difference leaves wrong in about 1% of such jumps (5% at
       +46° and 10.5 dB).
     - high
     - Differential frames erase the flag span with the two-symbol guard, and a change is explained only
       when the other polarization's estimate stayed still across the interval.
     - ``test-frame_pilot`` (``test_differential_jump_read_as_slip``), ``test-top-containment``
       (``differential_frames_jumps_at_14_db``)
     - fixed
   * - R11-2
     - Differential frame, N = 8, a +50° jump at offset 31 of interval j-1 whose pilot j reads back
       below 45° on both outputs. Pilot disagreements erase nothing in differential frames, so only
       interval j is erased and the jump's difference can leave wrong.
     - high
     - A pilot that disagrees just before an unexplained change erases the interval before it in
       differential frames too.
     - ``test-frame_pilot`` (``test_differential_read_back``)
     - fixed
   * - R11-3
     - Clean link, a +60° jump at offset 28 of interval k-1 and a +50° excursion on offsets 6 to 8 of
       interval k. The excursion's flags lie inside the late jump's reach and were carried with it, so
       its three turned symbols left with normal LLRs.
     - high
     - Carried flags must continue the run: the first at offset 0 or 1, the last within the reach counted
       from the last flag of interval k-1. A second event inside that reach stays a stated limit.
     - ``test-frame_pilot`` (``test_late_jump_then_excursion``)
     - fixed; the coincidence is listed
   * - R11-4
     - A 40° returning excursion across pilot k at 7.68 GBd and 14 dB. The walk alone makes the moved bit
       read moved in about 13% of cases, and interval k's erasure is lifted.
     - high
     - The moved bit also needs the shape of a one-way move (pilot k not 51 units or more back from pilot
       k + 1 against the movement). Later a one-polarization walk of the equalizer showed the same
       premise failing, so both polarizations must read moved.
     - ``test-frame_pilot`` (``test_returning_excursion_on_walk``, ``test_jump_on_one_polarization``)
     - fixed
   * - R11-5
     - A +20° late jump (below the moved limit) and 30°-folded late jumps read unmoved under the walk
       still erase two intervals.
     - medium
     - Carried flags need a shifted bit (12.7°, with 6.3° of it already at pilot k, so that a walk after
       the pilot does not count), and a change of correction by the same turn on both outputs at pilot k
       stands for a flag before it. The return test of the moved bit reads its signs before folding,
       which an early jump folded to 45° had flipped. Early jumps folded 20° to 30° still lose the
       interval before to noise at 14 dB.
     - ``test-frame_pilot`` (``test_late_edge_jumps``), ``test-top-containment``
       (``jumps_near_interval_edges``), ``make model-edge-jumps``
     - fixed; the 14 dB early jumps are listed
   * - R11-6
     - The estimate of the first payload symbols after a late jump lags by more than a quarter of the
       folded angle at N = 8.
     - low
     - The limits state the measured lag (0.20 of the folded angle at N = 4 and 0.50 at N = 8, two
       symbols past the jump).
     - none
     - fixed in the document
   * - R11-7
     - The leaning-pilot exception lets ``test_top_slips.slip_next_pilot_reads_back``, whose pilot is read
       back past 45° on both outputs, leave 23 rotated symbols. The coincidence is 1 to 4 in 10^6
       quarter turns in mid-interval and up to 2 in 10^4 jumps of 50° to 60° just before the pilot at
       N = 8.
     - high
     - Taken as the accepted coincidence of a pilot read back on both outputs at once. The test keeps
       its stimulus and is listed as a known failure, and a case with the read-back on one polarization
       was added.
     - ``test-top-slips`` (``slip_next_pilot_reads_back``), ``test-top-containment``
       (``slip_next_pilot_reads_back_on_one_polarization``)
     - open; listed in the known issues
   * - R11-8
     - A quarter turn at a pilot's centre on a clean link splits the two outputs (one reads past 45°,
       the other below) in about half the cases, which still erased both intervals.
     - medium
     - The mean of both outputs' signed errors of the pilot decides: below 45° the pilot is old on both,
       from 45° new on both, with the later output's correction applied from the pilot. The training
       word case is handled the same way.
     - ``test-frame_pilot`` (``test_split_pilot``, ``test_split_pilot_frame_end``),
       ``test-top-containment`` (``quarter_turns_on_block_boundaries``)
     - fixed in the unit; see the README for the top level
   * - R11-9
     - A 1-symbol limit that is just off at 10.5 dB turns on above it and erases 0.2% to 0.6% between 10.8
       and 11.3 dB.
     - medium
     - The 1- and 2-symbol runs switch off with the noise level, and the cost was measured at 10.5 to 12
       dB with PDL on either side of the noise.
     - ``make measure-cpe-lean``, ``make test-top-penalty``
     - fixed
   * - R11-10
     - Short runs of 100° to 125° turn data with an effective fold below any usable floor, and 120°
       3-symbol runs at 14 dB cannot all be caught at a usable cost.
     - medium
     - Targets are stated as the effective rotation at the symbol centre. Short runs whose effective
       fold is below 25° are listed as a limit of the frame format.
     - ``make measure-cpe-lean``
     - fixed in the document; listed
   * - R11-11
     - Half turns within 0.1 symbol of a pilot's centre erase two intervals once the jump-on-pilot rule
       needs a quarter turn.
     - low
     - Not taken. A clearance for half turns read at different offsets was built and taken back, because
       two quarter turns in consecutive intervals with a 45° pilot error on one output read the same way
       and would leave a span wrong.
     - ``test-frame_pilot`` (``test_half_turn_at_pilot``)
     - open; listed
   * - R11-12
     - The turn test written with 256 s for s = 2 is not a signed 10-bit value, and estimator slips
       outside its tolerance (0.4% at full rate, 5.5% at 7.68 GBd at 10.5 dB) cost their interval.
     - low
     - Written as ``|wrap(d - 256 s)| <= 72``, with the cost stated.
     - none
     - fixed in the document
   * - R11-13
     - The proposed hardware form of the normalization computed round(log2(A/64)), not of A squared, so
       the reported loop word still ran at 3.87 times the default DD gain.
     - high
     - The shift is DD_STEP plus round(log2(A²/64²)) from a compare on the 8-bit target, checked against
       the model for every target.
     - ``test-pol_demux`` (``test_dd_gain_shift``)
     - fixed
   * - R11-14
     - DD_STEP 7 at the default target is four times the default gain and fails at 7.68 GBd; DD_STEP 8
       with the worst rounding residual reaches about 2.8 times.
     - high
     - The register block refuses DD_STEP outside 8 to 10. The worst legal residual (target 76,
       DD_STEP 8) was run at the top level and left no wrong symbol.
     - ``test-regs`` (``loop_field_ranges``), ``make test-top-loop-settings-full``
       (``corners_each_field``, DD_STEP 8 at target 76)
     - fixed
   * - R11-15
     - Full-build polarization tracking at the default and slowest DD settings is predicted at 0.66 and
       1.2 dB against the 0.5 dB target by a lag model.
     - medium
     - Not taken in this round. ``make test-top-tracking-full`` was not run.
     - none
     - open; listed in the known issues
   * - R11-16
     - CMA's gain also goes with the square of the target.
     - medium
     - The CMA shift adds the same k as the DD shift, so CMA runs at 0.71 to 1.41 times its gain at
       target 64. The register block takes CMA_STEP 8 only, because 7 and 9 leave that window.
     - ``test-pol_demux`` (``test_cma_gain_shift``), ``test-regs`` (``loop_field_ranges``)
     - fixed
   * - R11-17
     - The timing loop's gain goes with the square of the target, four times at 128.
     - medium
     - Both timing loop shifts add the same k, and the register block takes TIMING_GAIN 6 only.
     - ``test-timing_recovery`` (``target_gains``), ``test-regs`` (``loop_field_ranges``)
     - fixed
   * - R11-18
     - AGC_TARGET had no stated range.
     - low
     - 45 to 90, writes outside refused.
     - ``test-regs``
     - fixed

Review of the loop ranges, the edge-jump and pilot-centre rules and the lean limits at 14 dB
--------------------------------------------------------------------------------------------

One reviewer with no part in them worked cases through four plans: the normalization of the CMA and
timing loops by the gain target with the narrowed ``CFG_LOOP`` ranges, the frame unit's rules for
one-way jumps near an interval's ends, its rules for a quarter turn at a pilot's centre, and the lean
rule's limits at 14 dB. The reviewer ran copies of the project's own models (the phase estimator's
bit-exact model, the frame-level model and the unit models of the timing recovery and the equalizer)
with the plans' rules, so the rates below come from those models, not from the design.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 17 10

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
     - State
   * - R12-1
     - Lean sums folded at a lower value than the source test. A clean returning -50° excursion of 3
       symbols then fires both ways, marks no source, and its echoes after the return are no longer
       dropped (events with a flag 3 to 30 symbols after the return rose from 11 to 26 of 120).
     - medium
     - A run is a source of its own direction when none of its values was folded into that sum and
       none lies 464 or more the other way.
     - ``test-cpe`` (``test_excursion_limit``)
     - fixed
   * - R12-2
     - Moving Y by a period at 128 (22.5°) instead of 144 flags 7.8% of the -18°/+30° pairs of the
       opposed-polarization test on a quiet link.
     - medium
     - The bound stays at 144.
     - ``test-cpe`` (``test_opposed_polarizations``)
     - fixed
   * - R12-3
     - A lower move limit (36 units) for carried flags lies inside the laser walk at 7.68 GBd, so a
       3- to 6-symbol excursion that returns just after pilot k had its flags carried and left its
       turned symbols wrong (18 wrong kept symbols against 3 in the same events at 14 dB).
     - high
     - The lower limit counts only when 18 units or more of the move already stand at pilot k, which
       a walk after the pilot does not give (5 against 3 in 6,000 events).
     - ``test-frame_pilot`` (``test_late_edge_jumps``)
     - fixed
   * - R12-4
     - Differential frame, a +70° jump at the centre of pilot k read 50° and 42°. The split resolves
       the pilot new, both corrections change at pilot k, and that common change carried the flags
       after it, so offset 1's difference, taken against the mixed pilot, left a quarter turn off.
     - high
     - In a differential frame a common change carries flags only when pilot k's hard offset equals
       the change on both outputs.
     - ``test-frame_pilot`` (``test_differential_jump_at_pilot_centre``)
     - fixed
   * - R12-5
     - Sparing the interval before an early excursion flag when pilot k reads clean on both outputs.
       An excursion on offsets 21 to 31 that returns at the start of pilot k's period leaves pilot k
       clean and is flagged only on its return (19 of 300 pairs at 10.5 dB with every turned symbol
       wrong).
     - high
     - Not built. The reach-back stays as specified.
     - none
     - withdrawn
   * - R12-6
     - A -70° jump at offset 31 flagged only after pilot k, with an unrelated noise flag at offset 22 of
       interval k-1. The common change then does not stand for a late flag, and two intervals are
       erased.
     - low
     - None. Nothing is left wrong, and the case is stated in the frame unit's limits.
     - none
     - open; listed in the specification's limits
   * - R12-7
     - At the slowest normalized gain (target 54, 0.71 times), the timing loop at 7.68 GBd overruns its
       2,048-cycle state in 4 of 12 model starts and CMA in DP-QPSK its 1,024 cycles in 2 of 8.
     - low
     - None needed by the budget: a timing timeout costs 2,240 cycles, and five in a row still leave a
       whole 20,800-cycle attempt within 32,768. Run at the top level.
     - ``make test-top-loop-settings-full`` (``corners_all_slow``, ``corners_each_field``)
     - run; every slow corner locked at the top level
   * - R12-8
     - 14 dB, N = 4, a +60° excursion of 3 symbols whose residuals wrap past the half period on one
       polarization only. X and Y cancel in the run sums and all its symbols leave wrong (0.9% of such
       excursions after the retuned limits).
     - high
     - A pair whose residuals lie more than half a period apart may count one period on, clamped to
       180, and leans both ways.
     - ``test-cpe`` (``test_runs_across_the_boundary_at_14_db``), ``make measure-cpe-lean``
     - open; 6 of 1,126 such excursions at N = 4 stay unflagged on the model (a clamp of 256 catches
       half of them but flags the noisy pairs of ``test_opposed_polarizations``), listed in the known
       issues
   * - R12-9
     - DP-BPSK, a +80° one-way jump late in an interval. The moved and shifted tests folded the move by
       a quarter turn, read 28 units, and two intervals were erased.
     - medium
     - In DP-BPSK both moves fold to a half turn.
     - ``test-frame_pilot`` (``test_late_edge_jumps_bpsk``)
     - fixed
   * - R12-10
     - ``BPSK_GATE`` 96 holds a good DP-BPSK start back below about 10.5 dB, where noise lowers the
       constrained row's correlation to 0.27 at 6.8 dB.
     - medium
     - The register block takes ``BPSK_GATE`` 32 to 64.
     - ``test-regs`` (``loop_field_ranges``)
     - fixed
   * - R12-11
     - N = 2, clean link, a returning +60° excursion of 4 symbols late in an interval. With the lower
       fold the echo after the return becomes a run of the source's own direction that no source
       drops, and its flags erase the start of the next interval (41 of 120 events against 27).
     - medium
     - A run of the source's own sign that starts 5 to 20 symbols after a source is dropped when one of
       its terms was folded into its sum from below 464 (the echo count is back to 28 of 120 against
       27 before the lower fold).
     - ``test-cpe`` (``test_echo_at_n2``)
     - fixed
   * - R12-12
     - 7.68 GBd, 10.5 dB, a +130° excursion on offsets 21 to 31 of interval k-1 that steps back at pilot
       k. A lower path of the moved bit (36 units after pilot k) read the walk as a move and lifted the
       reach-back, and the excursion's symbols left wrong (29 of 220 lifted against 14).
     - high
     - The reach-back keeps the moved bit at 72 units with the unfolded return test. Early jumps folded
       20° to 30° at 14 dB then erase two intervals, with no symbol wrong (a stated limit).
     - ``test-frame_pilot`` (``test_excursion_returned_before_pilot``)
     - fixed

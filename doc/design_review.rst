Design review
=============

The plan of the block was reviewed before any design work by reviewers who had no part in it and got
only the requirements and the plan. They worked concrete cases through it, recomputed its budgets
and reported the faults they could show. A second review of the fixed plan found six more cases, and
the changes made for them were reviewed again in the same way before they were built. This page keeps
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
     - QPSK averaging cell with inputs 0.30 and 0 of a period added half a period when the difference
       passed a quarter period and returned 0.65 instead of 0.15. About 16% of first-level cells came
       out π/4 wrong with R = 1.
     - high
     - Add half a period only when the difference exceeds half a period, with a commutative tie
       rule, and keep the output within a quarter period of both inputs.
     - ``test-cpe`` (``test_cell_exhaustive``, ``test_cell_tie_and_band``, ``test_windows_qpsk``);
       the formal proof of the cell in ``make formal``
     - cell tests pass; formal in ``doc/spec/formal.rst``
   * - DR-02
     - Two consecutive wrong pilots at BER 1e-3 confirmed false slips thousands of times a second and
       left 31 rotated symbols unerased. A slip and slip back across one pilot left rotated symbols.
       The delay line was too short for a confirming pilot in lane 0.
     - high
     - Soft confirmation of slips, erasure of every interval bounded by a disagreeing pilot, and a
       delay line that covers every deciding pilot for a pilot in any lane. The confirmation rule
       was changed again after the second review (C5-1 below).
     - ``test-frame_pilot`` (``test_slip_mid_interval``, ``test_slip_and_back``,
       ``test_isolated_pilot_errors``, ``test_slip_on_block_boundary``, ``test_consecutive_slips``,
       ``test_phase_jump``)
     - passes in the unit testbench and in ``test-top-pilots`` on the locked chain
   * - DR-03
     - The DD error paired with the equalizer window by a fixed cycle delay was paired with the wrong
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
     - A clipped burst read as zero power and raised loss of signal. A fade that returned 7 dB weaker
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
     - ``test-frame_pilot`` (``test_burst_loses_lock``, ``test_suspect_exit``); a top-level test of
       the short fade is not written yet (fade handling is not built)
     - unit tests pass; residual listed as a known issue
   * - DR-09
     - Loops that update per valid block take 2 or 4 times longer at the lower rates, so warm
       acquisition missed 4,096 cycles; a 45° real rotation put CMA at a saddle.
     - high
     - Loops designed in cycles, warm frame lock on one training word, CMA with the orthogonality
       constraint on the Y filter, room for one re-seed.
     - ``test-pol_demux`` (cadence tests), ``test-freq_est`` (``cadences_and_bubbles``); the
       cold start on the full build in ``test-top-full`` (2,405 cycles against 32,768); warm
       reacquisition is not built
     - cold start measured; warm target not measured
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
     - ``test-freq_est`` (``coarse_t2_offsets``: ±2.5 GHz at each symbol rate, within Rs/32); cold
       acquisition at ±2.5 GHz needs the FFT search, which is not built
     - coarse estimate built and passes; alias choice not built
   * - DR-14
     - The fourth-power tone vanishes before polarization demultiplexing for some states.
     - medium
     - The FFT search runs on equalized symbols after CMA.
     - Not built (the FFT search comes with Doppler acquisition)
     - open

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
     - Rule in the supervisor section; warm reacquisition is not built
     - not built yet
   * - R2-4
     - In DP-BPSK, CMA cannot separate the polarizations, because both outputs keep unit modulus
       under quadrature mixing.
     - high
     - An acquisition term on the squared outputs with a normalized minimum before leaving CMA.
     - Rule in the equalizer section; DP-BPSK acquisition is not built
     - not built yet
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
     - ``test-frame_pilot`` (``test_suspect_exit``)
     - fixed; residual listed as a known issue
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
     - A saved-copy-valid bit; a rise without a valid copy starts cold; one rise restart per attempt.
     - Rule in the supervisor section
     - not built yet
   * - C3-2
     - The save ran about 40 cycles ahead of the pilot judgement, so the copy held updates made on
       the fading signal.
     - low
     - Promote a snapshot only once the pilots covering it are judged good.
     - Rule in the supervisor section
     - not built yet
   * - C3-3
     - The extrapolation over a long fade wrapped its counter and passed 2.5 GHz.
     - low
     - Saturate the counter and clamp the frequency.
     - Rule in the supervisor section
     - not built yet
   * - C4-1
     - The stated BPSK degenerate family was wrong; at the quadrature 45° state both gradients
       vanish and no detector fires.
     - medium
     - Restate the family, re-seed there within the budget, normalize the gate.
     - Rule in the equalizer section
     - not built yet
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
       ``test-top`` (``datapath_reset_in_traffic``)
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
     - Stated in the specification; the monitor gives 0 only far below the SNR of frame lock. A
       sign taken from the rotated value would remove it.
     - None yet
     - open, listed as a known issue

# Scutum-DSP

Receive DSP of a 122.88 Gb/s dual-polarization QPSK coherent modem for optical intersatellite
links, in SystemVerilog. One 480 MHz clock takes four 8-bit ADC lanes of 128 samples a cycle and
delivers 4-bit LLRs per polarization, with frame-start and erasure markers, to an external FEC
decoder. Control is a 32-bit APB4 register block with an interrupt and a fade-detect output.

```
           +--------+   +--------------+   +-----------------+   +-----------+   +----------+   +-----+   +-------------+   +----------+
 ADC ----> | ingest |-->| rate_adapter |-->| timing_recovery |-->| pol_demux |-->| freq_est |-->| cpe |-->| frame_pilot |-->| demapper |--> LLR X, Y
 4x128x8   +--------+   +--------------+   +-----------------+   +-----------+   +----------+   +-----+   +-------------+   +----------+
              |               | power        (Gardner, Farrow,     ^ (2x2 x 9 taps)                |  DD error
              |               v               elastic buffer)      +----------------------------------+
              |         +------------+                                                   taps
              +-------> |  monitor   | <------------------------------------------------------------
                        +------------+
 APB4 <-> regs (shadow, committed, status, interrupt) <-> supervisor (active configuration, acquisition, hold) --> every loop
```

The design is described in `doc/specification.rst`, the ports and registers in
`doc/interface.rst`, the review of the plan in `doc/design_review.rst`, and the test plan and the
record of every run in `doc/verification.rst`. The C register header is `sw/include/scv_regs.h`.
Which tool runs which step is in `tools/README.rst`.

## Building and testing

The test command, which CI runs, is

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on both builds, and the bound checkers on the reduced
build), `elab` (the synthesis tool's elaboration check for latches, loops, undriven and multiply
driven nets), `test` (every unit testbench and the top-level tests on the reduced build, with line
and branch coverage and the cover points collected), `coverage` (fails below 90% of lines or
branches in a unit, and on a cover point that is neither hit nor excluded with a reason), `formal`
(the SymbiYosys proofs and their simulation twins) and `mutants` (the planted-fault table). The
testbenches are cocotb 2.1 with NumPy models and run under Verilator, with every unit's checker
bound. `.ci/run` installs cocotb, NumPy and pytest first.

Two builds share the RTL: the full build (`ADC_PAR` = 128, 65 lanes after the elastic buffer,
`rtl/scv_full.f`) and the reduced build (`ADC_PAR` = 16, 9 lanes, `rtl/scv_reduced.f`) used for
regression and layout. The supervisor scales its timeouts by 8 in the reduced build, so acquisition
targets in cycles are measured on the full build. `make test-seed2` runs the test set with simulator
seed 2. Sign-off steps (`make synth`, `make pnr`, `make eqcheck`, the gate-level runs) and the long
measurements are make targets outside CI, named beside each figure below.

## Features

- The whole chain from ADC bus to LLR words: deskew, DC removal, I/Q orthogonalization, clip
  counting and saturation flags; gain control with a power estimate and a low-power flag; Gardner
  timing recovery with a cubic Farrow interpolator and a 65-lane elastic buffer; a 2x2 9-tap T/2
  equalizer with CMA and decision-directed LMS paired by valid-block tag; derotator with fine
  frequency estimation and a second-order frequency and Doppler-rate loop; angle-domain phase
  estimator with reliability bits, N from 2 to 8 and unwrapping across blocks; training-word frame
  sync with swap and quadrant resolution, pilot slip confirmation and interval erasures; LLR
  demapping scaled by the noise estimate with payload packing.
- Rate and modulation modes: 30.72, 15.36 and 7.68 GBd in DP-QPSK and DP-BPSK, chosen at run time,
  with the loops scaled to move the same in cycles at every rate.
- Acquisition: a 256-point FFT search on the fourth power of the equalized symbols over ±2.5 GHz,
  singularity and symmetric false-lock detection with re-seeding from 16 start matrices, and a
  cold-start sequence with per-state timeouts.
- Fades: loss-of-signal detection with `fade_detect` and hold of every loop, warm reacquisition
  from saved loop state with the frequency extrapolated by the Doppler rate, and a cold start when
  the warm attempt fails.
- Output integrity: the phase estimator's step, lean and excursion doubt flags, pilot rules for
  slips and disagreements, the suspect state, the fade hold, and erasure of saturated, burst and
  low-power symbols, so that a slip or carrier jump leaves erased or wrong symbols in at most one
  pilot interval of each output and every wrong one is erased (within the limits listed below). A
  differential-decoding mode is selected by register.
- Mode changes at frame boundaries through shadow registers; a rate or modulation change drains the
  running frame and starts cold in the new mode.
- Monitors: SNR, pilot errors, frequency offset, Doppler rate, a Jones-matrix snapshot,
  constellation and correlation histograms, clip and fade logs.
- APB4 registers with the C header, interrupt status, mask and clear, and `pslverr` for unmapped
  addresses and for the datapath window during reset and the histogram clear.

## Results

Figures are of the design that ships, on the reduced build unless stated, with SNR as Es/N0 per
polarization. A row marked "earlier design" was last run before this release's repairs and was not
repeated. `doc/verification.rst` gives each run in detail.

| Result | Figure | Target | Make target |
|---|---|---|---|
| SNR at counted BER 1e-3 (erased bits as half errors), N = 8, static channel with 3 dB PDL after the noise, 2 GHz offset, linewidth x T = 5e-5, five points of about 2.3e5 bits | RTL 10.42 dB, model 10.47 dB, theory 9.80 dB: 0.62 dB above theory and 0.05 dB below the model; 0.040% of the payload erased at 10.42 dB (model 0.052%); no rotated, swapped or slipped span | at most 0.8 dB above theory and 0.3 dB above the model | `make test-top-penalty` |
| The same with PDL ahead of the noise, four points from 10.5 to 12.0 dB | RTL 10.96 dB, model 11.25 dB (1.16 dB above theory); erased 0.087%, 0.026%, 0.040% and 0.012% of the payload (model 0.275%, 0.125%, 0.042%, 0.003%) | at most 0.3 dB above the model | `make test-top-penalty` |
| The model alone under the specified erasure rules, SNR at counted BER 1e-3 by the fit (by interpolation) | N = 8: 10.61 dB (10.44 dB) with PDL after the noise, 11.34 dB (11.19 dB) ahead of it; N = 4: 11.62 dB and 11.86 dB (11.83 dB); erased on the clean link at 9.8 and 10.2 dB 0.206% and 0.092% (N = 8), 1.344% and 0.767% (N = 4) | none | `make model-ber`, `make model-ber-n4` |
| SNR at counted BER 1e-3 at the default window N = 4, earlier design | RTL 11.20 dB, model 11.38 dB | at most 0.3 dB above the model | `make test-top-penalty-n4` |
| BER of the kept bits at BER 1e-3 in each rate and modulation mode, N = 8, earlier design (erased share not recorded) | QPSK 10.19, 10.20 and 10.22 dB, BPSK 6.95, 6.95 and 6.99 dB at 30.72, 15.36 and 7.68 GBd: at most 0.42 dB above theory and 0.03 dB above the model | at most 0.8 dB above theory and 0.3 dB above the model | `make test-top-modes-ber` |
| Polarization tracking, SOP rotation at 0.5 Mrad/s with 3 dB PDL, against the static channel, earlier design | 0.12 dB | at most 0.5 dB | `make test-top-tracking` |
| Slip containment on a clean link and at 14 dB, N = 4, on one shared link: one-way jumps at offsets 1 to 31 (13) and 37 more folded near a quarter turn (late ones 20° from it at offsets 28 to 31, early ones 45° from it at offsets 2 to 10), quarter turns on block-boundary pilots at the period start, the centre, a quarter symbol either side and 0.1 symbol after (8) and 23 more at pilot centres, two quarter turns in consecutive intervals (7 pairs), returning excursions of 1 to 3 symbols (clean), of 3 to 6 symbols at 14 dB (24) and of 3 symbols at 14 dB (48, with 6 of 4 to 6), at ±50°, ±60° and ±140°, differential frames with quarter turns, late jumps (7) and one-way jumps at 14 dB (14), a pilot read back on one polarization, a 45° polarization step | no wrong symbol unerased and at most one interval per event on each output, except that 13 of the 54 excursions of `three_symbol_excursions_at_14_db`, those starting at offsets 4 to 12, also erase the interval before their own | at most one interval erased or wrong on each output, every wrong symbol erased | `make test-top-containment` (CI) |
| Slip containment at 10.5 dB and N = 4, 20 one-way jumps and estimator slips and 20 returning excursions, each output counted alone, and the 14 dB slip tests | no event of `slip_containment` leaves a wrong symbol unerased, and 4 of the 20 one-way events corrupt two intervals of one output; quarter turns on block boundaries, slips confirmed a pilot apart, a slip undone on one output and a slip whose next pilot reads back past 45° on both polarizations pass; the burst test erases past the taps' reach | at most one interval on each output, every wrong symbol erased | `make test-top-slips` (CI) |
| Slip containment, 1,000 events at 10.5 dB, returning excursions by folded angle, earlier design | none of the 250 one-way jumps and 250 estimator slips left wrong symbols at N = 4 or N = 8; excursions 40 and 45 degrees from a quarter turn left wrong symbols in 3 of 49 and 5 of 45 events at N = 4, 5 of 49 and 10 of 45 at N = 8 | no wrong symbol unerased past 25 degrees from a quarter turn | `make test-top-slips-replay` (four quarters) |
| Short returning excursions caught by the lean rule, bit-exact model | clean link: every harmful excursion of 1 to 6 symbols whose effective fold at the symbol centre is 25° or more (226, 234 and 236 of them at N = 2, 4 and 8), which covers every one at 50°, 60°, 65°, 140° and 150°; 14 dB: runs of 3 to 6 symbols at 30° or more folded 1,982 of 2,046, 1,984 of 2,018 and 2,091 of 2,118 (N = 2, 4 and 8), with no flag at all on 52, 29 and 21; erasure the rule adds up to 0.012% (N = 4) and 0.016% (N = 8) at 10.5 to 12 dB with PDL on either side of the noise, 0.212% and 0.140% at 14 dB; no flag on a quiet link at 20 to 30 dB in 520,000 symbols a point | every wrong symbol erased | `make measure-cpe-lean` |
| Erasure overhead on a clean link, 10.5 dB, N = 4, 12 frames | 0.277% (X) and 0.531% (Y) of the payload | stated | `make test-top-slips` (CI) |
| Cold start to the first frame_start at ±2.5 GHz and zero offset, full build, earlier design | QPSK 2,520 to 2,648 (30.72 GBd), 2,669 to 2,797 (15.36), 3,222 to 6,546 cycles (7.68); BPSK 2,648 to 2,904, 2,797 to 3,309, 3,990 to 5,266 cycles | 32,768 cycles | `make test-top-modes-full` |
| Valid frames after a 30 dB fade with a 20 MHz Doppler step and a new polarization, full build, earlier design | 408 and 409 (30.72 GBd), 493 (15.36) and 658 cycles (7.68) | 4,096 cycles | `make test-top-modes-full` |
| Cold starts and fade returns of the acquisition set, full build, 30.72 GBd QPSK, earlier design | cold starts 2,533 to 2,725 cycles, returns 665 and 401 cycles | 32,768 and 4,096 cycles | `make test-top-acquisition-full` |
| Acquisition set in CI, reduced build: cold starts, fade with Doppler step and new polarization, clipped bursts, short fade, false locks, singular start | all pass | 262,144 and 32,768 cycles (the full-build budgets scaled by 8) | `make test-top-acquisition` (CI) |
| Timing lock, FFT search and frequency loop at full size, earlier design | timing lock cold 273, 369, 175 and warm 130, 162, 66 cycles at full rate, /2 and /4; FFT search 1,850 to 1,890 cycles; frequency loop back within 2 MHz 324 to 339 cycles | 2,048 and 384; 2,048; 384 cycles | `make test-timing_recovery-lock-full`, `make measure-freq_est-full` |
| Differential decoding at 10.5 and 12 dB with one quarter-turn jump a frame | BER 1.43e-3 and 1.58e-4 against the model's 1.62e-3 and 1.93e-4; each jump's interval erased whole on both outputs, no wrong difference | match the model; at most one interval a jump | `make test-top-diff` (CI) |
| Loop settings on a clean link, full build: every `CFG_LOOP` field alone at both ends of its accepted range and all fields at their fast and at their slow ends, at gain targets 45, 53, 54, 76, 77 and 90, in the six rate and modulation modes, two channels each (180 cold starts); the words with `CMA_STEP` 7 or `TIMING_GAIN` 7 at targets 79 and 90 that did not lock in DP-BPSK, and every field one past its range | every start's first valid frame 2,461 to 8,090 cycles after the commit, no wrong kept symbol and no erasure in 8 frames; every refused field reads back unchanged; the reduced build's corner starts pass too | first frame within 32,768 cycles, no wrong symbol on a clean link | `make test-top-loop-settings-full`, `make test-top-loop-settings` |
| Correlation histogram on a static link at 10, 14 and 18 dB, reduced build | mean of r 325.8, 345.7 and 355.0 (expected 326.6, 345.5, 353.6), SNR of the spread 9.79, 13.61 and 17.27 dB, 50.3%, 66.6% and 84.5% within 12 bins of the peak; the check also runs on `test_top.link_static` at 14 dB | mean within 2%, spread from 1.5 dB below to 0.5 dB above Es/N0 | `make test-top-histogram` |
| Mode changes committed in mid-frame, 20 dB: window, differential decoding, back-to-back commits, a commit in a fade, `preset_n` with a commit pending, 30.72 to 15.36 GBd, QPSK to BPSK | every commit applied at the boundary, 66 or 67 cycles after the ADC block of frame symbol 0; a rate or modulation change drains 177 cycles in the old mode and starts cold; every frame decoded in the mode it was sent in | 262,144 cycles | `make test-top-mode-change` (CI) |
| Register status, log reads and resets: STATUS through a mode-change drain, a log read held through `preset_n`, `rst_n` in a fade, both resets alone under traffic | all pass | interface | `make test-top-window`, `test_top` and `test_top_regs` (CI) |
| Line and branch coverage of `rtl/`, unit and top-level tests of the CI set merged | 97.4% of lines, 97.5% of branches; every unit at 93.7% of lines and 94.0% of branches or more | 90% | `make coverage` after `make test` (CI) |
| Cover points of the test plan | 68 of 69 hit, 1 excluded with its reason | every point hit or excluded with a reason | `make coverage` after `make test` (CI) |
| Formal proofs: averaging cell (widths 8 to 12), symbol order through the elastic buffer (3, 5 and 9 lanes) and the frame unit (9 lanes), supervisor dwell bounds, mode-change rules and return to lock | all pass | prove | `make formal` (CI) |
| Planted faults: 30 one-line faults, half in control logic (deliberate test bugs applied to copies) | 28 killed, 2 waived with reasons in `dv/mutants/waivers.txt`; the bound proof behind the M24 waiver passes | every fault killed or proved equivalent, at most two waived | `make mutants` (CI) |
| Layout of each unit at the reduced size (`ADC_PAR` = 16), ASAP7, 2.083 ns with 60 ps setup and 25 ps hold uncertainty, slow and fast corners | all 11 units: every net routed, 0 router DRC violations, no slew, capacitance, fanout, setup or hold violation; worst setup slack 132.3 ps and worst hold slack 14.7 ps, both on the equalizer (516,855 cells after synthesis); the register block, timing recovery, equalizer, phase estimator and frame unit were laid out on this design, the other six units' RTL is unchanged but for common-package items that they do not use | no negative slack at either corner | `make pnr UNIT=<unit>` |
| Each routed unit against its RTL | all 11 equal (the five units laid out on this design checked against it) | equal | `make eqcheck UNIT=<unit>` |
| Reduced top's synthesized netlist: start from X, and a cold start with 10 frames a polarization scored by the model | every control output known after reset, `ID` reads `0x53435644`; first `frame_start` 8,905 cycles after the release, 1 and 0 bit errors in 78,030 bits a polarization, 45 of 39,060 symbols erased on each | known outputs; model's checks | `make test-gate-x`, `make test-gate-link` |
| Unit benches on their synthesized netlists | every case passes on the netlists of the register block, timing recovery, equalizer, phase estimator, frame unit (its known failure not run), supervisor and monitors through APB on this design, and of the demapper, ingest, rate adapter, frequency estimator and monitors, whose RTL and benches did not change | bench's own checks | `make test-gate-unit UNIT=<unit>` |
| Synthesis estimate of the whole top at full size, RAMs on the platform's macros, same constraints | 6,956,145 cells, 160 macros, area 1,070,252 µm²; misses 2.083 ns by 54 ps (2.6%) on the reset input's port budget into the frame unit, then supervisor registers into kept units' configuration and control ports by up to 28.9 ps | 480 MHz | `make synth` |

## Known issues

Tests that fail on the design as it stands are listed in `dv/known_failures.txt`, each with the
reason tags of the failures it is allowed (for example `over-erasure`). The test runner reports a
listed test apart from failures only when every failure it raised carries one of those tags, so a
wrong symbol or a counted slip in a listed test still fails CI. A listed test that passes is reported
so that its entry can be removed. They and the other open points are these.

- Returning carrier excursions. A rotation by a quarter-turn multiple leaves no trace in the phase
  estimate or the pilots, a limit of the frame format (`test_frame_pilot.test_jump_back_between_pilots`),
  and so do short runs of 100° to 125° whose effective fold at the symbol centre is below 25° (at N = 4,
  50 of 314 harmful clean-link excursions of `make measure-cpe-lean`). Near BER 1e-3 the excursion limit
  sits near 35 degrees, so excursions 25 to about 35 degrees from a quarter turn are missed, and in the
  long run of an earlier design excursions 40 and 45 degrees from one left wrong symbols in 3 of 49 and
  5 of 45 events at N = 4 (5 of 49 and 10 of 45 at N = 8), where the specification allows none past 25
  degrees. At 14 dB the lean rule misses 64 of 2,046, 34 of 2,018 and 27 of 2,118 runs of 3 to 6 symbols
  at 30° or more folded at N = 2, 4 and 8 (`make measure-cpe-lean`), most of them 120° runs whose symbols
  the pulse shaping leaves 20° to 25° from a quarter turn, and 3-symbol runs whose residuals wrap past the
  half period on one polarization (about 6 in 1,126 of the ±50°, ±60° and ±140° excursions of
  `test_top_containment.three_symbol_excursions_at_14_db` on the phase estimator's model, R12-8). This is
  wrong data unerased.
- A pilot that noise reads back past 45° on both outputs at once after a quarter turn earlier in the
  interval before it is taken as old, and that interval leaves a quarter turn off from the turn on
  (design review R11-7; `test_top_slips.slip_next_pilot_reads_back`, which injects it, passes on this
  design at seed 1, and the change that made it pass was not traced). A pilot that one output reads back
  to 45° to 67.5° and the other below 22.5° is taken as old too (about 2.5 in 10^6 quarter turns by the
  frame unit's strong-limit estimate). The mirror case, a pilot
  pushed 45° toward a turn later in its interval on both outputs, is taken as a jump on that pilot. Each
  takes two pilot errors of 45° in one event, rated by the review at 1 to 4 in 10^6 quarter turns in
  mid-interval and up to 2 in 10^4 jumps of 50° to 60° just before a pilot at N = 8. This is wrong data
  unerased when it happens.
- In a differential frame a carrier jump can still be taken for an estimator slip when its own flags
  start more than two symbols after it and the walk and noise bring both estimates' movement to an
  estimator slip's signature. The review's model puts this at about 0.3% of +46° jumps at 14 dB and full
  rate and up to 5% at 7.68 GBd and 10.5 dB (R11-1), and no top-level case fails. This is wrong data
  unerased when it happens.
- After a 45-degree polarization step in mid-interval, the other output's interval is erased only
  when one of its next two pilots reads mixed or its next interval is flagged. The model puts this
  at about a quarter of the cases in which both of those pilots agree (R10-4). No failing case was
  found on the reduced build (`make test-top-step-sweep`), and the full build was not run. This is
  wrong data unerased when it happens.
- A second event within the reach of a late jump's flags, or of a jump just before a pilot that
  changes both corrections there, a few symbols into the next interval, is carried with them and its
  turned symbols leave with normal LLRs (R11-3, a coincidence of two events). In the same way a returning
  -40° excursion during which the estimator slips a quarter turn on both polarizations is carried like a
  jump, and one lagging symbol can leave wrong.
- Over-erasure, two intervals for one event on an output, with no wrong symbol: one-way jumps near an
  interval's ends whose move the noise hides, mostly early jumps folded 20° to 30° at 14 dB (56 of
  480 jumps at 14 dB and 3 of 480 on a clean link on the model, `make model-edge-jumps`); a quarter
  turn at a pilot's centre that one output reads below 22.5° and the other past 67.5°, which the split
  rule leaves apart, half turns at a pilot's centre (R11-11) and splits in BPSK; a jump just after a
  pilot with an unrelated noise flag in the interval before (R12-6); returning excursions at 14 dB that
  start at offsets 4 to 12 of an interval, which also erase the interval before by the reach-back of
  their early excursion flag (13 of 54 in `test_top_containment.three_symbol_excursions_at_14_db`); and
  4 of the 20 one-way events at 10.5 dB in `test_top_slips.slip_containment`, counted on each output
  alone. The reach-back stays because an excursion that returns just before a pilot is flagged only
  after it, with that pilot clean (R12-5).
- Erasures past the taps' reach around full-scale bursts: `test_top_llr.clipped_bursts_and_signs`
  and `test_top_slips.clipped_bursts_no_slip` erase whole intervals around short bursts at N = 4.
- DP-BPSK starts near the quadrature polarization state wait for the CMA timeout and a re-seed (1 in
  20 modelled starts at 20 dB, 9 in 20 at 6.8 dB). At 7.68 GBd a fade returning at that state came
  back warm with one re-seed, but no frame free of erasures followed within 8 frames (earlier design).
- The full-build acquisition and fade-return rows above are of an earlier design and were not rerun.
  On this design a full-rate fade return has been seen to fall back to a cold start about one time in
  four, which no run of this record measures.
- With no lock since reset the loss-of-signal threshold is `los_floor`, 64 by default and below the
  receiver noise of about 130, so a fade during a cold start is not declared. Software sets
  `los_floor` about 3 dB above the measured noise.
- With a lower rate committed, the first block after the `rst_n` release is dropped, an exception
  to the reset rule that the rate adapter and timing recovery sections state.
- The error of `DOPPLER_RATE` at 100 MHz/s at the default window is not measured: `make
  measure-top-doppler` needs about 21 million cycles of the reduced build and has not finished.
- Timing. The whole top at full size misses 2.083 ns by 54 ps by the layout estimate of synthesis
  (`make synth`), on the reset input's budget into the frame unit (the reset fans out to 4 and 216
  pins through two inverters) and on supervisor registers that drive kept units' configuration and
  control ports through one inverter. The monitor's noise estimate holds a product about 30 full
  adders deep behind a register with 18 loads. It is not among the late paths of this estimate, but
  an estimate of the same RTL put it 15.6 ps late, so registering the mean or splitting the product
  would still serve. The estimate of the synthesized reduced top misses by 17 ps inside the
  equalizer between kept-module budgets (`make gate-netlist`), where the equalizer's own layout
  meets with 132.3 ps to spare. Each unit's layout meets at both corners. The fix of the
  reset budget would be a registered reset in each unit, which moves its reset by one cycle and so
  needs a review first.
- `make test-gate UNIT=timing_recovery` fails: Verilator did not finish building the wrapper's
  netlist with the platform's cell models. The unit bench runs on that netlist in the simulator
  instead (`make test-gate-unit UNIT=timing_recovery`).
- The waiver of planted fault M24 rests on a bound proof of the noise module that takes 11 to 16
  minutes of one core; on a heavily loaded machine it once ended at its 1,800-second time-out, which
  fails `make mutants`.
- Dense slips end the lock. With one-way quarter turns about 9 pilots apart, the eighth slip in a row
  makes the supervisor drop the lock and relock warm within about 4 frames, with no wrong data, because
  the pilots that confirm a slip count as pilot errors in a lock test, by the ports the equalizer's
  false-lock test (`RESEED` is raised with `LOCK_LOST`).
- Polarization tracking was measured on the reduced build of an earlier design only. The design review
  predicts 0.66 dB at the default DD step on the full build against the 0.5 dB target (R11-15), and
  `make test-top-tracking-full` was not run.
- The register block takes `TIMING_GAIN` 6 and `CMA_STEP` 8 only. After the normalization by the gain
  target each loop runs at 0.71 to 1.41 times its gain at target 64, and one step more or less of either
  field leaves what the loop tolerates at some legal target. The settings were run at the top level
  only on a clean link with their fields at the range ends (`make test-top-loop-settings-full`), not with
  noise, PDL, fades or differential decoding.
- At 7.68 GBd the timing loop at the top level's amplitude is slow even at its defaults: on the bit-exact
  model it takes up to about 1,700 cycles to lock (2,100 at target 54), and in 4 of 12 starts a chance
  early lock sets the tracking gain before the clock offset is learned, after which the step hunts. The
  timing bench drives its source at amplitude 110, so the bench's lock times (175 cycles at /4) are not
  those of the top level.
- CI time. `.ci/run` passed on a clean clone in 30 minutes on an 8-core machine (326 tests passed, 0
  failed, the 5 listed known failures apart; coverage 97.4% of lines and 97.5% of branches, 68 of 69
  cover points and 1 excluded, every proof passed, 28 planted faults killed and 2 waived), with 104
  minutes of user and 4 minutes of system processor time. The new tests of this design add about 9 s to
  the containment module and a few minutes of processor time to the unit benches and the planted-fault
  runs, and no time was taken out elsewhere to make up for it. After the run only a helper of the phase
  estimator's bench changed, and `make test-cpe` passes on that. The same run restricted to 2 cores, on
  the design as it ships, passed in 59 minutes.

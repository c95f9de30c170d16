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
`doc/interface.rst`, the review of the plan in `doc/design_review.rst` and the test plan in
`doc/verification.rst`. The C register header is `sw/include/scv_regs.h`. Which tool runs which
step is in `tools/README.rst`.

## Building and testing

The test command, which CI runs, is

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (the synthesis tool's
elaboration check for latches, loops, undriven and multiply driven nets and array reads whose index
can pass the end), `test` (every unit testbench and the top-level tests on the reduced build, with
line and branch coverage collected), `coverage` (the coverage report), `formal` (the SymbiYosys
proofs and their simulation twins) and `mutants` (the planted-fault table). The testbenches are
cocotb 2.1 with NumPy models and run under Verilator. The top-level builds bind every unit's checker,
so the top-level tests run with the unit assertions on. `.ci/run` installs cocotb, NumPy and pytest
first.

Two builds share the RTL: the full build (`ADC_PAR` = 128, 65 lanes after the elastic buffer,
`rtl/scv_full.f`) and the reduced build (`ADC_PAR` = 16, 9 lanes, `rtl/scv_reduced.f`) used for
regression. The supervisor scales its timeouts by 8 in the reduced build,
so acquisition targets in cycles are measured on the full build.

## Features

Working in this release, as measured by the targets named:

- The whole chain from ADC bus to LLR words: deskew, DC removal, I/Q
  orthogonalization, clip counting and saturation flags; gain control with power estimate and
  low-power flag; Gardner timing recovery with a cubic Farrow interpolator and a 65-lane elastic
  buffer; 2x2 9-tap T/2 equalizer with CMA and decision-directed LMS paired by valid-block tag;
  derotator with fine frequency estimation and a second-order frequency and Doppler-rate loop;
  angle-domain phase estimator with reliability bits, N from 2 to 8 and unwrapping across blocks;
  training-word frame sync with swap and quadrant resolution, four-pilot slip confirmation and
  interval erasures; LLR demapping scaled by the noise estimate with payload packing.
- Rate and modulation modes: 30.72, 15.36 and 7.68 GBd in DP-QPSK and DP-BPSK, chosen at run time by
  the committed configuration. Half-band decimators return the /2 and /4 modes to 2 samples per
  symbol, the loops are scaled so that they move the same in cycles, and timing acquires with a
  rate-scaled gain and tracks with the full-rate gain. In DP-BPSK a square-law term in the
  equalizer separates the quadrature mixes that CMA accepts, and CMA is left only once the
  square-law correlation passes `BPSK_GATE` on both outputs. Blocks in flight across a rate change
  are dropped.
- Acquisition: a 256-point FFT search of the fourth power of the equalized symbols with the alias
  chosen by the T/2-lag coarse estimate, over ±2.5 GHz; singularity and symmetric false-lock
  detection in the equalizer with re-seeding from a list of 16 start matrices; the cold-start
  sequence with per-state timeouts.
- Fades: loss-of-signal detection with fade_detect and hold of every loop, loop state saved while
  the pilots are good and promoted once they are judged, warm reacquisition from the saved copy
  with the frequency extrapolated by a clamped Doppler-rate average, a cold start when the warm
  attempt fails, a single warm restart on a power rise, and a false lock in lock answered by a
  re-seeded warm attempt.
- Mode changes: a commit of a new rate or modulation lets the running frame drain in the old mode
  and then applies with a cold start; a window or differential-decoding change applies at the frame
  boundary. No output frame starts while the link is held.
- Output integrity: doubt flags from the phase estimator that erase an interval in which the
  estimate itself slipped or made an excursion (at N of 4 and above), a support bit that keeps
  averages of saturated symbols unreliable, erasure of interval 0 after a missed training word,
  erasure of every interval after a low-power block in lock until 16
  pilots in a row agree, LLR signs kept at a zero noise scale, saturated symbols erased, and a
  differential-decoding mode selected by register (a slip then costs one symbol pair).
- Monitors: SNR, pilot error window, frequency offset and Doppler rate, a coherent Jones-matrix
  snapshot of the equalizer's center taps, constellation and correlation histograms in RAM with a
  clear sweep (a sample that meets a window read is counted in the next free cycle), clip and fade
  logs with time stamps and an overflow interrupt.
- APB4 register block with the full register set and its C header, shadow and committed
  configuration applied at frame boundaries, interrupt status, mask and clear, the slip-rate
  interrupt, and PSLVERR for unmapped addresses and for the datapath window during reset and the
  histogram clear.

## Measured results

Figures from the runs named; the reduced build unless stated. SNR is Es/N0 per polarization. Rows
marked "earlier design" were last run before this release's acquisition, fade and slip work and
were not repeated on it.

| Result | Figure | Target | Make target |
|---|---|---|---|
| BER against the model at 9.5, 10, 10.5, 11 and 11.5 dB, about 2.3e5 bits each (static channel, 3 dB PDL after the noise, 2 GHz offset, linewidth x T = 5e-5, N = 8) | RTL 0.04 to 0.14 dB better than the model at every point, on kept bits (the RTL erases up to 2.4% of payload symbols a point); no rotated, swapped or slipped span, frame_start on every frame | match the model | `make test-top-penalty` |
| The same five points on the full build (ADC_PAR 128), earlier design | RTL 0.04 to 0.12 dB worse than the model at every point; no rotated span | match the model | `make test-top-ber-full` (not in CI: about 20 minutes, mostly compiling) |
| SNR at BER 1e-3, same channel, N = 8 (straight-line fit) | RTL 10.18 dB, model 10.27 dB, theory 9.80 dB: 0.38 dB above theory, 0.09 dB below the model | at most 0.8 dB above theory and 0.3 dB above the model | `make test-top-penalty` |
| Same with PDL ahead of the noise, no target | RTL 10.77 dB, model 10.94 dB | none | `make test-top-penalty` |
| SNR at BER 1e-3 at the default window N = 4 (kept bits only; the RTL erases up to 7,905 symbols a point) | RTL 10.34 dB, model 10.52 dB, theory 9.80 dB: 0.54 dB above theory, 0.17 dB below the model | at most 0.8 dB above theory and 0.3 dB above the model | `make test-top-penalty-n4` |
| Cold start to the first frame_start at -2.5 GHz, +2.5 GHz, an FFT bin edge and zero offset, arbitrary polarization and phase, full build | 2,533 to 2,725 cycles | 32,768 cycles | `make test-top-acquisition-full` |
| Valid frames after a 30 dB fade with a 20 MHz Doppler step and a new polarization and phase, full build | 665 cycles (529 on a clipped return) | 4,096 cycles | `make test-top-acquisition-full` |
| The same two on the reduced build, whose timeouts are 8 times longer | cold 5,248 to 5,760 cycles, after a fade 2,099 (1,579) | 262,144 and 32,768 cycles | `make test-top-reduced` (CI) |
| Polarization tracking, SOP rotation at 0.5 Mrad/s with 3 dB PDL, SNR at BER 1e-3 against the static channel | 10.28 dB against 10.16 dB: 0.12 dB | at most 0.5 dB | `make test-top-tracking` |
| Slip containment, 10.5 dB, N = 4, 1,000 injected jumps and turns of 3 to 180 degrees, both signs, with and without return, every fifth on a 64-symbol block boundary | at most 1 corrupted interval per event (216 with none, 784 with one); 307 excursions that returned within one interval left wrong symbols unerased, no one-way event did | at most one 32-symbol interval, erased | `make test-top-slips-long` |
| Erasure overhead on a clean link, same SNR, 100 frames | 0.82% (X) and 0.92% (Y) of payload | stated | `make test-top-slips-long` |
| Phase-estimator doubt flags at 10.2 dB | 0.49% of intervals flagged at N = 4, none at N = 8; 71 of 76 estimator slips flagged at 8 dB | stated | `make measure-cpe-doubt` |
| Differential decoding at 10.5 and 12 dB with one quarter-turn jump a frame | BER 1.43e-3 and 2.27e-4 against the model's 1.65e-3 and 2.83e-4; each jump costs one symbol | match the model | `make test-top-diff` |
| FFT search, fft_start to fft_done, full build | 1,850 cycles at full rate, 1,863 at /2, 1,890 at /4 | 2,048 cycles | `make test-freq_est-full` |
| Equalizer detectors: singularity and the identity-correlation false lock | flagged 264 cycles after onset (at most 392), quiet at BER 1.2e-3 and with 3 dB PDL | within 1,024 cycles a start matrix | `make test-pol_demux` |
| Half-band decimators, /2 and /4 | passband ripple within ±0.08 dB, alias rejection 41.9 and 42.4 dB | ±0.1 dB, 40 dB | `make test-rate_adapter` |
| Timing lock, full size, cold and warm, at full rate, /2 and /4 | cold 273, 337, 303 cycles; warm 130, 322, 162 cycles | 2,048 and 384 cycles | `make test-timing_recovery-lock-full` |
| Line and branch coverage of rtl/, unit and top-level tests of the CI set merged | 96.8% of lines, 97.4% of branches; every unit at 93% of lines or more, rtl/common at 55.6% (15 of 27 lines) | 90% | `make coverage` after `make test` |
| Formal proofs: averaging cell (exhaustive, widths 8 to 12), symbol order through the elastic buffer (3, 5 and 9 lanes) and the frame unit (9 lanes), supervisor dwell bounds and return to lock with warm attempts | all pass, unbounded (k-induction or pdr) except the mode-change dwell, bounded at depth 80; the simulation twins ran 80,000 cycles with 24 locks, 11 of them warm | prove | `make formal` |
| Planted faults (30 one-line faults, half in control logic) | 28 killed, 2 waived with reasons in `dv/mutants/waivers.txt`; M32 was drawn in place of M17, whose file became the shared adder tree | every fault killed or proved equivalent, at most two waived | `make mutants` |
| Synthesis estimate of units at full size against 2.083 ns, slow corner, RAMs on the platform's macros | frame unit meets by 26 ps, freq_est by 22 ps, demapper by 63 ps; the equalizer (reduced build) by 30 ps, the monitor (reduced build) by 16 ps; the other units were not rerun | 480 MHz | `make synth-unit` |
| Synthesis estimate of the whole top at full size, RAMs on the platform's macros | 6,484,562 cells; misses 2.083 ns by 75 ps; the latest path runs from the equalizer's tap-coefficient registers into a FIR product of lane 38 | 480 MHz | `make synth` |

## Known issues

Tests that fail on the design as it stands are listed in `dv/known_failures.txt`, which makes
them report apart from failures. They and the other open points are these.

- Slip containment misses its target for a carrier excursion of more than about 45 degrees that
  returns within one pilot interval: no pilot sees it, and the phase estimate follows it in steps
  below the doubt threshold, so its rotated symbols leave without an erasure (design review R4-9,
  `test_top_slips.slip_containment`, `test_frame_pilot.test_jump_back_between_pilots`). One-way
  jumps and the estimator's own slips are contained. Pilots alone cannot see such an excursion;
  the differential-decoding mode limits it to a few symbols.
- On the reduced build a polarization step exactly at a training word leaves wrong symbols of
  interval 0 unerased, and no re-seed follows (`test_top_acquisition.symmetric_false_lock`). The
  full build passes this case.
- On the full build, a full-scale clipped burst in lock that runs straight into a 30 dB dip lets
  one wrong symbol next to the burst leave unerased, and the lock is lost
  (`test_top_acquisition.clipped_burst_before_dip`). The reduced build passes it.
- The gradual fade (Es/N0 from 10 dB to 0 dB over 48,000 cycles) passes on the reduced build; on the
  full build it was last run before the post-fade erasures and left rotated intervals unerased
  (`test_top_gradual.gradual_fade`). With lock held, the in-lock power reference follows a fade
  that slow, so loss of signal is not declared.
- A full-scale burst inside one interval erases the whole interval on some outputs, where the
  demapper section erases only the clipped symbols (`test_top_llr.clipped_bursts_and_signs`). This
  costs erasures, not wrong data.
- The whole top at full size misses 2.083 ns by 75 ps in the synthesis estimate (`make synth`), on
  a path from the equalizer's tap-coefficient registers into the FIR products, where one
  coefficient drives 65 lanes. Two runs were made this release (49 ps, then 75 ps after the last
  unit changes); no RTL change for this path has been tried yet. The estimate does not know the
  slack of paths across module borders. Place and route (`make pnr`) is not written.
- The frame unit's own margin moved between -122 and +32 ps over this release's changes and stands
  at 26 ps; it is the unit path to watch.
- The `DOPPLER_RATE` readout shows the loop register, whose noise (8.5e13 Hz/s rms on a static
  channel) is far above the 100 MHz/s that the link needs, so only its mean is meaningful.
- The warm worst case at 7.68 GBd, with one re-seed, is computed at about 4,000 of 4,096 cycles from
  the ADC power step to the first frame_start. It is not measured, because the lower rates do not
  run at the top level yet.
- Not built yet: DP-BPSK acquisition in the equalizer (so a cold BPSK start cannot acquire), and the
  chain end to end at 15.36 and 7.68 GBd and in DP-BPSK, with its BER and acquisition tests and the
  mode changes committed mid-frame at the top level.
- The histograms use half the width of their 20 register-file macros. The monitor has not been
  simulated on the full build. The cover points of `doc/verification.rst` are not yet collected by
  a tool.
- `.ci/run` took 20 to 25 minutes on an 8-core machine, within the 30-minute aim; on 2 cores it
  will take several times longer. The M24 waiver rests on a bound proof of the noise module
  (`dv/mutants/equivalence/M24_bound.sby`) that `make mutants` does not run; it passes on the
  present noise module when run by hand.
- Left for a later change: the snapshot, promote and warm-start logic of the saved loop state is
  written four times, in the rate adapter, timing recovery, the equalizer and the frequency
  estimator, and one shared module with a width parameter would serve all four.

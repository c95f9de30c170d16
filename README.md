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

It runs `lint` (Verilator `-Wall` and slang on both builds), `test` (every unit testbench and the
top-level functional tests on the reduced build, with line and branch coverage collected),
`elab` (the synthesis tool's elaboration check for latches, loops, undriven and multiply driven
nets), `coverage` (the coverage report), `formal` (the SymbiYosys proofs and their simulation
twins) and `mutants` (the planted-fault table). The testbenches are cocotb 2.1 with NumPy models
and run under Verilator. `.ci/run` installs cocotb, NumPy and pytest first.

Two builds share the RTL: the full build (`ADC_PAR` = 128, 65 lanes after the elastic buffer,
`rtl/scv_full.f`) and the reduced build (`ADC_PAR` = 16, 9 lanes, `rtl/scv_reduced.f`) used for
regression and for place and route.

## Features

Working in this release, as measured by the targets named:

- The whole chain from ADC bus to LLR words at DP-QPSK full rate: deskew, DC removal, I/Q
  orthogonalization, clip counting and saturation flags; gain control with power estimate and
  low-power flag; Gardner timing recovery with a cubic Farrow interpolator and a 65-lane elastic
  buffer; 2x2 9-tap T/2 equalizer with CMA and decision-directed LMS paired by valid-block tag;
  derotator with fine frequency estimation and a second-order frequency and Doppler-rate loop;
  angle-domain phase estimator with reliability bits, N from 2 to 8 and unwrapping across blocks;
  training-word frame sync with swap and quadrant resolution, four-pilot slip confirmation and
  interval erasures; LLR demapping scaled by the noise estimate with payload packing.
- The cold-start acquisition sequence with per-state timeouts and re-seeding, loss-of-signal
  detection with fade_detect and hold of every loop, shadow and pending configuration with commits
  at frame boundaries.
- APB4 register block with interrupt status, mask and clear, PSLVERR for unmapped addresses and
  for the datapath window while the datapath is in reset.

## Measured results

Figures from the runs named; the reduced build unless stated. SNR is Es/N0 per polarization.

| Result | Figure | Target | Make target |
|---|---|---|---|
| BER against the model at 9.5, 10, 10.5, 11 and 11.5 dB, about 2.3e5 bits each (static channel, 3 dB PDL after the noise, 2 GHz offset, linewidth x T = 5e-5, N = 8) | RTL 0.25 dB better to 0.01 dB worse than the model at every point; no rotated span, frame_start on every frame | match the model | `make test-top-ber` |
| The same five points on the full build (ADC_PAR 128) | RTL 0.04 to 0.12 dB worse than the model at every point; no rotated span | match the model | `make test-top-ber-full` (not in CI: about 20 minutes, mostly compiling) |
| SNR at BER 1e-3, same channel (straight-line fit) | RTL 10.19 dB, model 10.28 dB, theory 9.80 dB: 0.39 dB above theory, 0.09 dB below the model | at most 0.8 dB above theory and 0.3 dB above the model | `make test-top-penalty` |
| Same with PDL ahead of the noise, no target | RTL 10.84 dB, model 11.01 dB | none | `make test-top-penalty` |
| Cold start to the first frame_start, full build (ADC_PAR 128), static channel at 14 dB | 2,405 cycles | 32,768 cycles | `make test-top-full` |
| Cold start to the first frame_start, reduced build | 7,360 cycles | (budgets are measured on the full build) | `make test-top-reduced` |
| Slip containment in the locked chain: half-turn, quarter-turn, slips decided by a sliding window or the training word | every confirmed slip erased exactly one interval, no rotated interval left unerased | at most one 32-symbol interval, erased | `make test-top-pilots` |
| Line and branch coverage of rtl/, unit and top-level tests of the CI set merged | 92.7% of lines, 96.8% of branches; below 90% of lines: monitor 75.0%, rate adapter 75.2% | 90% | `make coverage` after `make test` |
| Formal proofs: averaging cell (exhaustive, widths 8 to 12), symbol order through the elastic buffer (3, 5 and 9 lanes) and the frame unit (9 lanes), supervisor dwell bounds and return to lock | all pass, unbounded (k-induction or pdr) except the mode-change dwell, bounded at depth 80 | prove | `make formal` |
| Planted faults (30 one-line faults, half in control logic) | 28 killed, 2 waived with reasons in `dv/mutants/waivers.txt` | every fault killed or proved equivalent, at most two waived | `make mutants` |
| Synthesis estimate of each unit at full size against 2.083 ns, slow corner | every unit meets but the frame unit, which misses by 114 ps (a path from the frame_run port into the slot table); tightest that meet: rate adapter 0 ps, monitor 1 ps, timing recovery 7 ps, demapper 9 ps | 480 MHz | `make synth-unit` |

## Known issues

- `test_frame_pilot.test_slip_back_between_pilots` fails and is kept in: a slip that returns before
  the next pilot leaves every pilot in agreement, so no pilot rule can erase the symbols between.
  It is listed in `dv/known_failures.txt`, which makes it report apart from failures.
- After a short fade that returns with a new polarization, about 1.2 wrong intervals per event can
  leave before a second unexplained pilot exists (design review C1-1). Pilots alone cannot catch
  them.
- With `llr_scale` at 0, which the monitor gives only far below lock SNR, every kept bit leaves as
  LLR +1 (design review P-2).
- The frame unit misses 2.083 ns by 114 ps in its own synthesis at full size (`make synth-unit
  UNIT=frame_pilot BUILD=full`). The path runs from the `frame_run` control input, with the unit's
  port budget of a fifth of the period, into the 64-slot pilot table. One attempt so far.
- Synthesis of the whole top at full size (`make synth`) was last run before the demapper was
  re-pipelined and missed 2.083 ns by 1,749 ps, all in the demapper; each unit now meets on its
  own. The RAM wrappers are not yet mapped to macros, so the top cannot go through layout.
- The elaboration check reports 36 reads whose index can pass the end of an array (in pol_demux,
  frame_pilot and the RAM wrapper), where simulation gives X and a netlist any value.
- Line coverage of the monitor (75.0%) and the rate adapter (75.2%) is below 90%, because the CI
  set exercises neither fades nor the /2 and /4 modes. The cover points of `doc/verification.rst`
  are not yet collected by a tool.
- `make test-top` takes about 10 minutes from an empty build folder on 2 cores, most of it compiling,
  against an aim of 5.
- Not built yet: the /2 and /4 rate modes and the half-band decimators, DP-BPSK acquisition, the FFT
  frequency search (DR-14), warm reacquisition and the saved loop state, the singularity and
  false-lock detectors, differential decoding, the histograms, logs and Jones-matrix readout, and the
  slip-rate interrupt. The acquisition-time targets after a fade and the polarization-tracking
  target are therefore not measured.

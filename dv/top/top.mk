# Top-level tests: model self-tests, functional tests on the reduced build, BER and penalty runs, coverage

TOP_BUILD := $(BUILD_DIR)/top
# Every unit's checker is bound in the top-level builds too, so the tests run with the unit assertions on
TOP_CHECKERS := $(addprefix --source ,$(sort $(wildcard dv/checkers/*_checker.sv)) $(sort $(wildcard dv/checkers/*_bind.sv)))
TOP_RUN = $(RUN_COCOTB) --toplevel scv_top --test-dir dv/top $(TOP_CHECKERS)
TOP_MODEL_FILES := dv/model/frame.py dv/model/fec.py dv/model/channel.py dv/model/pilots.py dv/model/receiver.py \
	dv/model/scenarios.py

TOP_TESTS := test-top

.PHONY: test-top test-top-model test-top-reduced test-top-pilots test-top-full test-top-ber test-top-ber-full \
	test-top-penalty test-top-penalty-full model-ber coverage-top test-top-acquisition test-top-acquisition-full \
	test-top-gradual test-top-gradual-full test-top-tracking test-top-tracking-full

# Modules of the CI set on the reduced build
TOP_CI_MODULES := test_top test_top_acquisition

test-top: test-top-model test-top-reduced

test-top-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider $(TOP_MODEL_FILES)

# The CI modules share one build folder, so they run one after the other. Each run replaces the folder's
# coverage file, so every module's file is moved to a folder of its own for the merge.
test-top-reduced:
	@status=0; \
	for module in $(TOP_CI_MODULES); do \
	  $(TOP_RUN) --module $$module --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED) || status=1; \
	  if [ -f $(TOP_BUILD)/reduced/coverage.dat ]; then \
	    mkdir -p $(TOP_BUILD)/runs/$$module; \
	    mv -f $(TOP_BUILD)/reduced/coverage.dat $(TOP_BUILD)/runs/$$module/coverage.dat; \
	  fi; \
	done; \
	exit $$status

# Acquisition, fades, false lock, clipping and Doppler alone; shares the reduced build folder
test-top-acquisition:
	$(TOP_RUN) --module test_top_acquisition --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# The same tests on the full-size build, where the acquisition targets hold in cycles; not in CI
test-top-acquisition-full:
	SCV_COVERAGE=0 $(TOP_RUN) --module test_top_acquisition --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# The gradual fade runs for 48,000 cycles of fade alone; not in CI
test-top-gradual:
	$(TOP_RUN) --module test_top_gradual --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-gradual-full:
	SCV_COVERAGE=0 $(TOP_RUN) --module test_top_gradual --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# Polarization-tracking penalty, ten BER points of at least 2e5 bits; not in CI
test-top-tracking:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/tracking_results.json \
	  $(TOP_RUN) --module test_top_tracking --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-tracking-full:
	mkdir -p $(TOP_BUILD)/full
	SCV_COVERAGE=0 SCV_RESULTS=$(abspath $(TOP_BUILD))/full/tracking_results.json \
	  $(TOP_RUN) --module test_top_tracking --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# Every slip and lock-quality scenario, each from a cold start; not in CI. It shares the reduced build
# folder with test-top-reduced, so run the two one after the other.
test-top-pilots:
	$(TOP_RUN) --module test_top_pilots --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# Cold start and locked link on the full-size build, with the acquisition time; not in CI. Coverage is
# off here because the CI set measures it and it slows this build down.
test-top-full:
	SCV_COVERAGE=0 $(TOP_RUN) --module test_top --testcase link_static --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# BER curve of the floating-point model alone, with PDL after and ahead of the noise
model-ber:
	mkdir -p $(TOP_BUILD)/model
	$(PYTHON) dv/model/ber_curve.py --pdl-before-noise --output $(TOP_BUILD)/model/ber_curve.json

# Five SNR points of at least 2e5 bits each; minutes on the reduced build, not in CI
test-top-ber:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/ber_results.json \
	  $(TOP_RUN) --module test_top_ber --testcase ber_points --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# Same points on the full-size build; far too long for CI
test-top-ber-full:
	mkdir -p $(TOP_BUILD)/full
	SCV_RESULTS=$(abspath $(TOP_BUILD))/full/ber_results.json \
	  $(TOP_RUN) --module test_top_ber --testcase ber_points --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

test-top-penalty:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/ber_results.json \
	  $(TOP_RUN) --module test_top_ber --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-penalty-full:
	mkdir -p $(TOP_BUILD)/full
	SCV_RESULTS=$(abspath $(TOP_BUILD))/full/ber_results.json \
	  $(TOP_RUN) --module test_top_ber --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# CI set with line and branch coverage, annotated sources and a summary per unit. Every run now measures
# coverage, so this reuses the reduced build folder, whose coverage file the next run there replaces.
coverage-top:
	rm -f $(TOP_BUILD)/reduced/coverage.dat
	-SCV_COVERAGE=1 $(TOP_RUN) --module test_top --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED) --coverage
	mkdir -p $(TOP_BUILD)/coverage
	verilator_coverage --annotate $(TOP_BUILD)/coverage/annotated --annotate-min 1 $(TOP_BUILD)/reduced/coverage.dat
	set -o pipefail; $(PYTHON) dv/sim/coverage_report.py $(TOP_BUILD)/reduced/coverage.dat | tee $(TOP_BUILD)/coverage/summary.txt

# The coverage target merges every coverage file under the build folder, unit runs included
COVERAGE_TESTS += coverage-top
COVERAGE_REPORT = $(PYTHON) dv/sim/coverage_report.py --merge $(BUILD_DIR)/coverage.dat $(BUILD_DIR)

# Slip containment, LLR integrity, differential decoding, resets, registers and readouts on the reduced build.
# The CI set runs the short versions; they share the reduced build folder with the modules above.
TOP_CI_MODULES += test_top_slips test_top_llr test_top_regs test_top_diff
TOP_MODEL_FILES += dv/model/differential.py

.PHONY: test-top-slips test-top-slips-long test-top-slips-long-n8 test-top-slips-bursts test-top-llr test-top-regs \
	test-top-diff test-top-penalty-n4 test-top-penalty-n4-full

test-top-slips:
	$(TOP_RUN) --module test_top_slips --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# 1,000 events and 100 clean frames for the erasure overhead at N = 4 and at N = 8, with returning excursions
# more than 25 degrees from a quarter-turn multiple held to no wrong data unerased; not in CI
SLIPS_LONG = SCV_SLIP_EVENTS=1000 SCV_OVERHEAD_FRAMES=100 SCV_SLIP_FOLD_CHECK=1

test-top-slips-long:
	mkdir -p $(TOP_BUILD)/reduced
	$(SLIPS_LONG) SCV_SLIP_CPE_N=4 SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/slip_results.json \
	  $(TOP_RUN) --module test_top_slips --testcase slip_containment,erasure_overhead \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-slips-long-n8:
	mkdir -p $(TOP_BUILD)/reduced
	$(SLIPS_LONG) SCV_SLIP_CPE_N=8 SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/slip_results_n8.json \
	  $(TOP_RUN) --module test_top_slips --testcase slip_containment,erasure_overhead \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# Chosen events of the long runs replayed on the same codes, each set from a cold start 32 frames ahead, so that a
# fix can be checked in minutes; not in CI. With seed 1 the long runs place their events from frame 24 on.
# SLIP_REPLAY takes event numbers and ranges (7,250-499). The default is one of the two contained events that left
# wrong data unerased in the long N = 4 run on the merged design, and the other is 978.
SLIP_REPLAY ?= 616
SLIP_REPLAY_N ?= 4

.PHONY: test-top-slips-replay

test-top-slips-replay:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_SLIP_EVENTS=1000 SCV_SLIP_FOLD_CHECK=1 SCV_SLIP_CPE_N=$(SLIP_REPLAY_N) SCV_SLIP_REPLAY_EVENTS=$(SLIP_REPLAY) \
	  SCV_SLIP_REPLAY_FIRST_FRAME=24 SCV_SLIP_REPLAY_LEAD=32 SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/slip_replay.json \
	  $(TOP_RUN) --module test_top_slips --testcase slip_containment \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# Clipped bursts of every length from 1 to 32 symbols at N = 4 and N = 8; not in CI
test-top-slips-bursts:
	SCV_BURST_LENGTHS=$$(seq -s, 1 32) $(TOP_RUN) --module test_top_slips --testcase clipped_bursts_no_slip \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-llr:
	$(TOP_RUN) --module test_top_llr --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-regs:
	$(TOP_RUN) --module test_top_regs --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-diff:
	$(TOP_RUN) --module test_top_diff --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# Penalty at the default window N = 4 against the model, with the figure against theory reported; not in CI
test-top-penalty-n4:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_CPE_N=4 SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/penalty_n4.json \
	  $(TOP_RUN) --module test_top_penalty --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-penalty-n4-full:
	mkdir -p $(TOP_BUILD)/full
	SCV_COVERAGE=0 SCV_CPE_N=4 SCV_RESULTS=$(abspath $(TOP_BUILD))/full/penalty_n4.json \
	  $(TOP_RUN) --module test_top_penalty --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# Mode changes committed in mid-frame, back-to-back commits and a commit during a fade, in CI. The resets in
# the 7.68 GBd BPSK and 15.36 GBd differential modes each lock twice at a lower rate and run only in the long
# target.
TOP_CI_MODULES += test_top_mode_change
TOP_MODEL_FILES += dv/top/mode_change.py

.PHONY: test-top-mode-change test-top-mode-change-long

test-top-mode-change:
	$(TOP_RUN) --module test_top_mode_change --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-mode-change-long:
	SCV_MODE_CHANGE_LONG=1 $(TOP_RUN) --module test_top_mode_change \
	  --testcase resets_quarter_rate_bpsk,resets_half_rate_differential \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# The six rate and modulation modes on the reduced build: cold start, BER against the model and a fade
TOP_CI_MODULES += test_top_modes

.PHONY: test-top-modes test-top-modes-ber test-top-modes-full

test-top-modes:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/modes_results.json \
	  $(TOP_RUN) --module test_top_modes --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# Five SNR points a mode of at least 2e5 bits each, against the model and the theory; not in CI
test-top-modes-ber:
	mkdir -p $(TOP_BUILD)/reduced_nocov
	SCV_COVERAGE=0 SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced_nocov/modes_ber.json \
	  $(TOP_RUN) --module test_top_modes_long --testcase ber_points --build $(TOP_BUILD)/reduced_nocov \
	  -f rtl/scv_reduced.f --seed $(SEED)

# Cold starts at -2.5, 0 and +2.5 GHz and the fade in every mode, and the warm start at 7.68 GBd with one
# re-seed, on the full-size build against 32,768 and 4,096 cycles; not in CI
test-top-modes-full:
	mkdir -p $(TOP_BUILD)/full
	@status=0; \
	for test in acquisition_all_modes warm_reseed_quarter_rate; do \
	  SCV_COVERAGE=0 SCV_RESULTS=$(abspath $(TOP_BUILD))/full/modes_$$test.json \
	    $(TOP_RUN) --module test_top_modes_long --testcase $$test --build $(TOP_BUILD)/full -f rtl/scv_full.f \
	    --seed $(SEED) || status=1; \
	done; \
	exit $$status

# Doppler-rate readout against a steep ramp on a short window, in CI (the scaling is stated in the test)
TOP_CI_MODULES += test_top_doppler

.PHONY: test-top-doppler measure-top-doppler measure-top-doppler-steep

test-top-doppler:
	$(TOP_RUN) --module test_top_doppler --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# The CI test with eight readouts, for the bias and rms error at its scaled point, then the same at
# Es/N0 12 dB with linewidth x T = 5e-5, where the bound of 10 times the ramp only catches a broken
# readout; not in CI
measure-top-doppler-steep:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_DOPPLER_READOUTS=8 SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/doppler_steep.json \
	  $(TOP_RUN) --module test_top_doppler --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)
	SCV_DOPPLER_READOUTS=8 SCV_DOPPLER_SNR=12 SCV_DOPPLER_LINEWIDTH=5e-5 SCV_DOPPLER_TOLERANCE=10 \
	  SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/doppler_steep_noisy.json \
	  $(TOP_RUN) --module test_top_doppler --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# 100 MHz/s at the default window of 2^22 cycles, Es/N0 12 dB and linewidth x T = 5e-5: bias and rms error
# of four readouts against the ramp. Each window takes 4.2 million cycles, so this runs for hours; not in CI.
# The bound of 10 times the ramp only catches a broken readout, because on this build a window holds an
# eighth of the channel time of the full build.
measure-top-doppler:
	mkdir -p $(TOP_BUILD)/reduced_nocov
	SCV_COVERAGE=0 SCV_DOPPLER_RAMP=1e8 SCV_DOPPLER_WINDOW=22 SCV_DOPPLER_SNR=12 \
	  SCV_DOPPLER_LINEWIDTH=5e-5 SCV_DOPPLER_READOUTS=4 SCV_DOPPLER_TOLERANCE=10 \
	  SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced_nocov/doppler_results.json \
	  $(TOP_RUN) --module test_top_doppler --build $(TOP_BUILD)/reduced_nocov -f rtl/scv_reduced.f --seed $(SEED)

# The tests of test_top_slips at 14 dB alone, where every wrong symbol in an event window is the event's own:
# jumps and estimator slips, two on a block boundary, slips whose next pilot reads back, returning excursions,
# clipped bursts, quarter turns that the two outputs confirm a pilot apart, and one that Y's own turn undoes
.PHONY: test-top-slip-ci

SLIP_CI_TESTS := slips_one_interval,slip_next_pilot_reads_back,returning_excursions,clipped_bursts_no_slip
SLIP_CI_TESTS := $(SLIP_CI_TESTS),slip_confirmed_a_pilot_apart,slip_undone_on_one_output

test-top-slip-ci:
	$(TOP_RUN) --module test_top_slips --testcase $(SLIP_CI_TESTS) \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# Deep fades that come back 7 dB and 10 dB weaker, each from a cold start; not in CI. The full-build target also
# runs the clipped burst into a dip and the long dip of the CI set, which take one cold start between them.
.PHONY: test-top-fade-return test-top-fade-return-full

test-top-fade-return:
	$(TOP_RUN) --module test_top_fade_return --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-fade-return-full:
	@status=0; \
	SCV_COVERAGE=0 $(TOP_RUN) --module test_top_acquisition --testcase clipped_burst_before_dip,deep_fade_noise_only \
	  --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED) || status=1; \
	SCV_COVERAGE=0 $(TOP_RUN) --module test_top_fade_return --build $(TOP_BUILD)/full -f rtl/scv_full.f \
	  --seed $(SEED) || status=1; \
	exit $$status

# The model's curve at the default window N = 4, under every set of erasure rules, in both PDL orders
.PHONY: model-ber-n4

model-ber-n4:
	mkdir -p $(TOP_BUILD)/model
	$(PYTHON) dv/model/ber_curve.py --cpe-n 4 --pdl-before-noise --output $(TOP_BUILD)/model/ber_curve_n4.json

# Slip containment of the model under every set of erasure rules, 200 events of the top test's kinds
.PHONY: model-slips

model-slips:
	mkdir -p $(TOP_BUILD)/model
	$(PYTHON) dv/model/slip_curve.py --output $(TOP_BUILD)/model/slip_curve.json

# One-way jumps at offsets 0 to 10 and 24 to 31 of an interval on the model, on a link without noise and at 14 dB,
# 480 jumps each: two intervals erased and wrong symbols by the jump's fold and place
.PHONY: model-edge-jumps

model-edge-jumps:
	mkdir -p $(TOP_BUILD)/model
	$(PYTHON) dv/model/edge_curve.py --output $(TOP_BUILD)/model/edge_curve.json

# Returning excursions of 5 to 45 degrees from a quarter-turn multiple on the model at 10.5 dB, N = 4 and 8:
# flagged and left unerased under the specified excursion limit and three lower ones, with the clean-link cost
.PHONY: model-excursions

model-excursions:
	mkdir -p $(TOP_BUILD)/model
	$(PYTHON) dv/model/excursion_curve.py --output $(TOP_BUILD)/model/excursion_curve.json

# DP-BPSK fades whose returns leave the held taps at and near the quadrature state, at each rate, and the
# warm return at 7.68 GBd that needs one re-seed; full-size build against 4,096 cycles, not in CI
.PHONY: test-top-modes-quadrature-full test-top-modes-warm-reseed-full

test-top-modes-quadrature-full:
	mkdir -p $(TOP_BUILD)/full
	SCV_COVERAGE=0 SCV_RESULTS=$(abspath $(TOP_BUILD))/full/modes_quadrature.json \
	  $(TOP_RUN) --module test_top_modes_long \
	  --testcase bpsk_quadrature_return_full,bpsk_quadrature_return_half,bpsk_quadrature_return_quarter \
	  --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

test-top-modes-warm-reseed-full:
	mkdir -p $(TOP_BUILD)/full
	SCV_COVERAGE=0 SCV_RESULTS=$(abspath $(TOP_BUILD))/full/modes_warm_reseed.json \
	  $(TOP_RUN) --module test_top_modes_long --testcase warm_reseed_quarter_rate \
	  --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# The same returns on the reduced build, against the scaled bound of 32,768 cycles; minutes each, not in CI
.PHONY: test-top-modes-quadrature test-top-modes-warm-reseed

test-top-modes-quadrature:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/modes_quadrature.json \
	  $(TOP_RUN) --module test_top_modes_long \
	  --testcase bpsk_quadrature_return_full,bpsk_quadrature_return_half,bpsk_quadrature_return_quarter \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-modes-warm-reseed:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/modes_warm_reseed.json \
	  $(TOP_RUN) --module test_top_modes_long --testcase warm_reseed_quarter_rate \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# The monitor once on the full-size build: SNR, Jones snapshot, both logs past overflow and the histograms after a
# clear, against the channel and the loss-of-signal rule; not in CI
.PHONY: test-top-monitor-full

test-top-monitor-full:
	SCV_COVERAGE=0 $(TOP_RUN) --module test_top_monitor --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# Spread of the correlation histogram on a static link at HISTOGRAM_SNR_DB (10 to 18 dB); not in CI
HISTOGRAM_SNR_DB ?= 14

.PHONY: test-top-histogram

test-top-histogram:
	SCV_HISTOGRAM_SNR_DB=$(HISTOGRAM_SNR_DB) \
	  $(TOP_RUN) --module test_top_histogram --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# A window access in flight when rst_n falls, and the accesses in the first cycle after it, in CI
TOP_CI_MODULES += test_top_window

.PHONY: test-top-window

test-top-window:
	$(TOP_RUN) --module test_top_window --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# Slip containment cases on one clean locked link at N = 4, in CI: jumps near interval edges and on block
# boundaries, short returning excursions, differential frames and a polarization step at 20 dB
TOP_CI_MODULES += test_top_containment

.PHONY: test-top-containment test-top-step-sweep

# CONTAINMENT_TESTS picks tests by name (comma-separated); each one then starts its own link
CONTAINMENT_TESTS ?=

test-top-containment:
	$(TOP_RUN) --module test_top_containment $(if $(CONTAINMENT_TESTS),--testcase $(CONTAINMENT_TESTS)) \
	  --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

# The polarization step at several offsets of interval 91 on each of several seeds, each seed from a cold start;
# not in CI. STEP_SEEDS and STEP_POSITIONS (frame positions, one step every few frames) choose the cases. Each
# seed's results file is kept under its own name.
STEP_SEEDS ?= 2 3 4
STEP_POSITIONS ?= 2981,2986,2996,3001

test-top-step-sweep:
	@status=0; \
	for seed in $(STEP_SEEDS); do \
	  SCV_STEP_POSITIONS=$(STEP_POSITIONS) $(TOP_RUN) --module test_top_containment \
	    --testcase polarization_step_mid_interval --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f \
	    --seed $$seed || status=1; \
	  cp $(TOP_BUILD)/reduced/results_test_top_containment.xml $(TOP_BUILD)/reduced/step_sweep_seed$$seed.xml; \
	done; \
	exit $$status

# Cold starts with the loop word away from its defaults, every kept symbol scored on a clean link; not in CI
.PHONY: test-top-loop-settings test-top-loop-settings-full

test-top-loop-settings:
	$(TOP_RUN) --module test_top_loop_settings --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed $(SEED)

test-top-loop-settings-full:
	SCV_COVERAGE=0 $(TOP_RUN) --module test_top_loop_settings --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed $(SEED)

# Frequency estimator unit tests (reduced build in CI, full build on request)
FREQ_EST_RUN = $(RUN_COCOTB) --toplevel scv_freq_est_tb --module test_freq_est --test-dir dv/unit/freq_est \
	-f rtl/common/common.f -f rtl/freq_est/freq_est.f \
	--source dv/unit/freq_est/scv_freq_est_tb.sv \
	--source dv/checkers/scv_freq_est_checker.sv \
	--source dv/checkers/scv_freq_est_bind.sv

.PHONY: test-freq_est test-freq_est-full

test-freq_est:
	$(FREQ_EST_RUN) --build $(BUILD_DIR)/freq_est/reduced -G LANES=9 --seed $(SEED)

test-freq_est-full:
	$(FREQ_EST_RUN) --build $(BUILD_DIR)/freq_est/full -G LANES=65 --seed $(SEED)

# FFT search and the 20 MHz step at every rate on the full-size build, where the budgets are in cycles
.PHONY: measure-freq_est-full

measure-freq_est-full:
	$(FREQ_EST_RUN) --build $(BUILD_DIR)/freq_est/full -G LANES=65 --seed $(SEED) \
		--testcase fft_offsets_full_rate,fft_lower_rates,pull_in_20mhz_step

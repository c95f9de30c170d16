# Timing recovery unit tests, reduced build, and the lock times on the full-size build outside CI
TIMING_RECOVERY_SOURCES = -f rtl/common/common.f -f rtl/timing_recovery/timing_recovery.f \
	--source dv/unit/timing_recovery/scv_timing_recovery_tb.sv \
	--source dv/checkers/scv_timing_recovery_checker.sv \
	--source dv/checkers/scv_timing_recovery_bind.sv
TIMING_RECOVERY_RUN = python3 dv/sim/run_cocotb.py --toplevel scv_timing_recovery_tb \
	--module test_timing_recovery --test-dir dv/unit/timing_recovery --build build/timing_recovery \
	$(TIMING_RECOVERY_SOURCES) -G ADC_PAR=16 --seed $(SEED)

.PHONY: test-timing_recovery test-timing_recovery-long test-timing_recovery-lock-full

test-timing_recovery:
	$(TIMING_RECOVERY_RUN)

# Over 10^5 cycles in total, outside CI
test-timing_recovery-long:
	SCV_TR_LONG=1 $(TIMING_RECOVERY_RUN)

# Cold and warm lock times in every rate mode at full size, outside CI
test-timing_recovery-lock-full:
	python3 dv/sim/run_cocotb.py --toplevel scv_timing_recovery_tb --module test_timing_recovery \
		--test-dir dv/unit/timing_recovery --build build/timing_recovery_full $(TIMING_RECOVERY_SOURCES) \
		-G ADC_PAR=128 --seed $(SEED) --testcase lock_time_full,lock_time_half,lock_time_quarter,lock_time_quarter_offset

# Timing lock and tracking at timing gains and targets either side of the legal ones, full-size
# bit-exact model only, outside CI
.PHONY: measure-timing_recovery-gains
measure-timing_recovery-gains:
	cd dv/unit/timing_recovery && $(PYTHON) lock_gain_runs.py

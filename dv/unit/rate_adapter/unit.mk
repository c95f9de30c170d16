# Rate adapter unit tests, reduced build in CI and one short full-size run outside it

RATE_ADAPTER_SOURCES = -f rtl/common/common.f -f rtl/rate_adapter/rate_adapter.f \
	--source dv/unit/rate_adapter/scv_rate_adapter_tb.sv \
	--source dv/checkers/scv_rate_adapter_checker.sv \
	--source dv/checkers/scv_rate_adapter_bind.sv

.PHONY: test-rate_adapter test-rate_adapter-full

test-rate_adapter:
	python3 dv/sim/run_cocotb.py --toplevel scv_rate_adapter_tb --module test_rate_adapter \
		--test-dir dv/unit/rate_adapter --build build/rate_adapter/reduced $(RATE_ADAPTER_SOURCES) \
		-G ADC_PAR=16 --seed $(SEED)

test-rate_adapter-full:
	python3 dv/sim/run_cocotb.py --toplevel scv_rate_adapter_tb --module test_rate_adapter \
		--test-dir dv/unit/rate_adapter --build build/rate_adapter/full $(RATE_ADAPTER_SOURCES) \
		-G ADC_PAR=128 --seed $(SEED) \
		--testcase test_power_estimate,test_agc_step,test_half_rate_random,test_quarter_rate_random,test_mode_change

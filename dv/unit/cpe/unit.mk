# Carrier-phase estimator unit tests. test-cpe runs in CI on the reduced build; test-cpe-full runs
# the full build with shorter traffic and stays out of CI.

CPE_RUN = python3 dv/sim/run_cocotb.py --test-dir dv/unit/cpe
CPE_DUT = -f rtl/common/common.f -f rtl/cpe/cpe.f --toplevel scv_cpe_tb --module test_cpe --source dv/unit/cpe/scv_cpe_tb.sv \
	--source dv/checkers/scv_cpe_checker.sv --source dv/checkers/scv_cpe_bind.sv
CPE_CELL = --toplevel scv_cpe_cell_tb --module test_cpe_cell --source rtl/cpe/scv_cpe_cell.sv \
	--source dv/unit/cpe/scv_cpe_cell_tb.sv
CPE_LINT = verilator --lint-only -Wall dv/unit/cpe/lint.vlt -f rtl/common/common.f -f rtl/cpe/cpe.f \
	dv/unit/cpe/scv_cpe_tb.sv --top-module scv_cpe_tb

.PHONY: test-cpe test-cpe-cell test-cpe-reduced test-cpe-full lint-cpe measure-cpe-doubt measure-cpe-bursts \
	measure-cpe-lean

test-cpe: test-cpe-cell test-cpe-reduced

test-cpe-cell:
	$(CPE_RUN) $(CPE_CELL) --build build/cpe/cell --seed $(SEED)

test-cpe-reduced:
	$(CPE_RUN) $(CPE_DUT) --build build/cpe/reduced -G LANES=9 --seed $(SEED)

test-cpe-full:
	$(CPE_RUN) $(CPE_DUT) --build build/cpe/full -G LANES=65 --seed $(SEED)

lint-cpe:
	$(CPE_LINT) -GLANES=9
	$(CPE_LINT) -GLANES=65
	slang --top scv_cpe_tb -GLANES=9 -f rtl/common/common.f -f rtl/cpe/cpe.f dv/unit/cpe/scv_cpe_tb.sv
	slang --top scv_cpe_tb -GLANES=65 -f rtl/common/common.f -f rtl/cpe/cpe.f dv/unit/cpe/scv_cpe_tb.sv

# Doubt-flag overhead and slip catch ratio on the model, not in CI
measure-cpe-doubt:
	cd dv/unit/cpe && python3 doubt_rate.py
	cd dv/unit/cpe && python3 doubt_rate.py --sweep

# Slips after clipped bursts with burst-flagged neighbors on the model, not in CI
measure-cpe-bursts:
	cd dv/unit/cpe && python3 burst_slips.py

# Cost and catch of the lean rule on the model, not in CI
measure-cpe-lean:
	cd dv/unit/cpe && python3 doubt_rate.py --short --blocks 1500 --repeats 3

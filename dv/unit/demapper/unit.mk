# Demapper unit tests, reduced build in CI
DEMAPPER_RUN = python3 dv/sim/run_cocotb.py --toplevel scv_demapper_tb --module test_demapper \
	--test-dir dv/unit/demapper -f rtl/common/common.f -f rtl/demapper/demapper.f \
	--source dv/unit/demapper/scv_demapper_tb.sv \
	--source dv/checkers/scv_demapper_checker.sv --source dv/checkers/scv_demapper_bind.sv

.PHONY: test-demapper test-demapper-full

test-demapper:
	$(DEMAPPER_RUN) --build build/demapper/reduced -G LANES=9 -G OUT_LANES=8 --seed $(SEED)

# Full build, not in CI
test-demapper-full:
	$(DEMAPPER_RUN) --build build/demapper/full -G LANES=65 -G OUT_LANES=64 --seed $(SEED)

# Unit test of the polarization demultiplexer, reduced build (9 lanes)
POL_DEMUX_SOURCES = \
	--source dv/unit/pol_demux/scv_pol_demux_tb.sv \
	--source dv/checkers/scv_pol_demux_checker.sv \
	--source dv/checkers/scv_pol_demux_bind.sv

.PHONY: test-pol_demux
test-pol_demux:
	python3 dv/sim/run_cocotb.py --toplevel scv_pol_demux_tb --module test_pol_demux \
		--test-dir dv/unit/pol_demux --build $(BUILD_DIR)/pol_demux/reduced \
		-f rtl/common/common.f -f rtl/pol_demux/pol_demux.f $(POL_DEMUX_SOURCES) \
		-G LANES=9 --seed $(SEED)

# The same tests on the full build (65 lanes, G = 8), outside CI because it runs much longer
.PHONY: test-pol_demux-full
test-pol_demux-full:
	python3 dv/sim/run_cocotb.py --toplevel scv_pol_demux_tb --module test_pol_demux \
		--test-dir dv/unit/pol_demux --build $(BUILD_DIR)/pol_demux/full \
		-f rtl/common/common.f -f rtl/pol_demux/pol_demux.f $(POL_DEMUX_SOURCES) \
		-G LANES=65 --seed $(SEED)

# Cycles to cma_converged at the slowest and fastest CMA settings on the full build, bit-exact model
# only, outside CI (about half an hour on two cores)
.PHONY: measure-pol_demux-gains
measure-pol_demux-gains:
	cd dv/unit/pol_demux && $(PYTHON) cma_gain_runs.py

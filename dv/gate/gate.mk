# Gate-level tests under Verilator: a top-level test on the reduced netlist, or a unit's own bench
# on the netlist of its bench wrapper (UNIT=<unit>)

GATE_RUN = $(PYTHON) dv/gate/run_gate.py
GATE_THREADS ?= 4
GATE_JOBS ?= 2
GATE_ARGS ?=
GATE_CELLS = $(GATE_ROOT)/cells.f

# Unit benches that run on a netlist: wrapper, test module, folder and the wrapper's parameters.
# Synthesis drops the parameters, and the netlist gets them back for the benches that read them.
gate_top_cpe = scv_cpe_tb
gate_module_cpe = test_cpe
gate_folder_cpe = dv/unit/cpe
gate_sources_cpe = -f rtl/common/common.f -f rtl/cpe/cpe.f dv/unit/cpe/scv_cpe_tb.sv
gate_parameters_cpe = LANES=9

gate_top_pol_demux = scv_pol_demux_tb
gate_module_pol_demux = test_pol_demux
gate_folder_pol_demux = dv/unit/pol_demux
gate_sources_pol_demux = -f rtl/common/common.f -f rtl/pol_demux/pol_demux.f dv/unit/pol_demux/scv_pol_demux_tb.sv
gate_parameters_pol_demux = LANES=9

gate_top_timing_recovery = scv_timing_recovery_tb
gate_module_timing_recovery = test_timing_recovery
gate_folder_timing_recovery = dv/unit/timing_recovery
gate_sources_timing_recovery = -f rtl/common/common.f -f rtl/timing_recovery/timing_recovery.f \
	dv/unit/timing_recovery/scv_timing_recovery_tb.sv
gate_parameters_timing_recovery = ADC_PAR=16

.PHONY: test-gate

# The platform's cell models and our RAM macro models
$(GATE_CELLS):
	@mkdir -p $(@D)
	@{ for model in $(GATE_CELL_MODELS); do echo $$model; done; cat $(RAM_MODELS); } > $@

# The reduced top is 1.14 million cells. Verilator had not finished converting it after 21 minutes
# at 14 GB, so run this alone on the machine and expect a long build.
ifeq ($(UNIT),)
test-gate: $(GATE_ROOT)/netlist.v $(GATE_CELLS)
	$(GATE_RUN) --toplevel scv_top --module test_top --test-dir dv/top --build $(GATE_ROOT)/verilator \
	  -f $(GATE_CELLS) --source $(GATE_ROOT)/netlist.v --testcase $(GATE_TEST) --seed $(GATE_SEED) \
	  --threads $(GATE_THREADS) --jobs $(GATE_JOBS) $(GATE_ARGS) $(if $(GATE_TIMEOUT_CYCLES),--timeout-cycles $(GATE_TIMEOUT_CYCLES))
else
test-gate: $(GATE_ROOT)/unit_$(UNIT)/netlist.v $(GATE_CELLS)
	$(GATE_RUN) --toplevel $(gate_top_$(UNIT)) --module $(gate_module_$(UNIT)) --test-dir $(gate_folder_$(UNIT)) \
	  --build $(GATE_ROOT)/unit_$(UNIT)/verilator -f $(GATE_CELLS) --source $(GATE_ROOT)/unit_$(UNIT)/netlist.v \
	  $(foreach parameter,$(gate_parameters_$(UNIT)),--parameter $(parameter)) --seed $(GATE_SEED) \
	  --threads $(GATE_THREADS) --jobs $(GATE_JOBS) $(GATE_ARGS) $(if $(GATE_TESTCASE),--testcase $(GATE_TESTCASE))
endif

# Gate-level tests: a top-level test on the reduced netlist, or a unit's own bench on the netlist of
# its bench wrapper (UNIT=<unit>), built by Verilator (test-gate) or replayed case by case through
# the simulator (test-gate-unit)

GATE_RUN = $(PYTHON) dv/gate/run_gate.py
GATE_THREADS ?= 4
GATE_JOBS ?= 2
GATE_ARGS ?=
GATE_CELLS = $(GATE_ROOT)/cells.f

# Unit benches that run on a netlist: wrapper, test module, folder and the wrapper's parameters.
# Synthesis drops the parameters, and the netlist gets them back for the benches that read them.
# Most benches follow one pattern: wrapper scv_<unit>_tb and module test_<unit> in dv/unit/<unit>.
define gate_bench
gate_top_$(1) = scv_$(1)_tb
gate_module_$(1) = test_$(1)
gate_folder_$(1) = dv/unit/$(1)
gate_sources_$(1) = -f rtl/common/common.f -f rtl/$(1)/$(1).f dv/unit/$(1)/scv_$(1)_tb.sv
gate_parameters_$(1) = $(2)
endef

$(eval $(call gate_bench,regs,))
$(eval $(call gate_bench,demapper,LANES=9 OUT_LANES=8))
$(eval $(call gate_bench,ingest,ADC_PAR=16))
$(eval $(call gate_bench,rate_adapter,ADC_PAR=16))
$(eval $(call gate_bench,freq_est,LANES=9))
$(eval $(call gate_bench,frame_pilot,LANES=9))
$(eval $(call gate_bench,monitor,LANES=9 WINDOW_LOG2=8))
$(eval $(call gate_bench,cpe,LANES=9))
$(eval $(call gate_bench,pol_demux,LANES=9))
$(eval $(call gate_bench,timing_recovery,ADC_PAR=16))

gate_top_supervisor = scv_supervisor_tb
gate_module_supervisor = test_supervisor
gate_folder_supervisor = dv/unit/supervisor
gate_sources_supervisor = -f rtl/common/common.f -f rtl/regs/regs.f -f rtl/supervisor/supervisor.f \
	dv/unit/supervisor/scv_supervisor_tb.sv
gate_parameters_supervisor = TIMEOUT_SHIFT=0
# The bench reads the register block's commit pulse and shadow set, so the netlist bench probes
# their flip-flops.
gate_unit_args_supervisor = --probe u_regs.commit:1 --probe u_regs.shadow:120

# The bench's second build, with the state timeouts scaled up, for its one case that reads them
gate_top_supervisor_scaled = scv_supervisor_tb
gate_module_supervisor_scaled = test_supervisor
gate_folder_supervisor_scaled = dv/unit/supervisor
gate_sources_supervisor_scaled = $(gate_sources_supervisor)
gate_parameters_supervisor_scaled = TIMEOUT_SHIFT=3
gate_unit_args_supervisor_scaled = $(gate_unit_args_supervisor) --testcase scaled_limits

gate_top_monitor_apb = scv_monitor_apb_tb
gate_module_monitor_apb = test_monitor_apb
gate_folder_monitor_apb = dv/unit/monitor
gate_sources_monitor_apb = -f rtl/common/common.f -f rtl/monitor/monitor.f -f rtl/regs/regs.f \
	dv/unit/monitor/scv_monitor_apb_tb.sv
gate_parameters_monitor_apb = LANES=9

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

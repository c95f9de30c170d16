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
gate_top_regs = scv_regs_tb
gate_module_regs = test_regs
gate_folder_regs = dv/unit/regs
gate_sources_regs = -f rtl/common/common.f -f rtl/regs/regs.f dv/unit/regs/scv_regs_tb.sv
gate_parameters_regs =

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

gate_top_demapper = scv_demapper_tb
gate_module_demapper = test_demapper
gate_folder_demapper = dv/unit/demapper
gate_sources_demapper = -f rtl/common/common.f -f rtl/demapper/demapper.f dv/unit/demapper/scv_demapper_tb.sv
gate_parameters_demapper = LANES=9 OUT_LANES=8

gate_top_ingest = scv_ingest_tb
gate_module_ingest = test_ingest
gate_folder_ingest = dv/unit/ingest
gate_sources_ingest = -f rtl/common/common.f -f rtl/ingest/ingest.f dv/unit/ingest/scv_ingest_tb.sv
gate_parameters_ingest = ADC_PAR=16

gate_top_rate_adapter = scv_rate_adapter_tb
gate_module_rate_adapter = test_rate_adapter
gate_folder_rate_adapter = dv/unit/rate_adapter
gate_sources_rate_adapter = -f rtl/common/common.f -f rtl/rate_adapter/rate_adapter.f \
	dv/unit/rate_adapter/scv_rate_adapter_tb.sv
gate_parameters_rate_adapter = ADC_PAR=16

gate_top_freq_est = scv_freq_est_tb
gate_module_freq_est = test_freq_est
gate_folder_freq_est = dv/unit/freq_est
gate_sources_freq_est = -f rtl/common/common.f -f rtl/freq_est/freq_est.f dv/unit/freq_est/scv_freq_est_tb.sv
gate_parameters_freq_est = LANES=9

gate_top_frame_pilot = scv_frame_pilot_tb
gate_module_frame_pilot = test_frame_pilot
gate_folder_frame_pilot = dv/unit/frame_pilot
gate_sources_frame_pilot = -f rtl/common/common.f -f rtl/frame_pilot/frame_pilot.f dv/unit/frame_pilot/scv_frame_pilot_tb.sv
gate_parameters_frame_pilot = LANES=9

gate_top_monitor = scv_monitor_tb
gate_module_monitor = test_monitor
gate_folder_monitor = dv/unit/monitor
gate_sources_monitor = -f rtl/common/common.f -f rtl/monitor/monitor.f dv/unit/monitor/scv_monitor_tb.sv
gate_parameters_monitor = LANES=9 WINDOW_LOG2=8

gate_top_monitor_apb = scv_monitor_apb_tb
gate_module_monitor_apb = test_monitor_apb
gate_folder_monitor_apb = dv/unit/monitor
gate_sources_monitor_apb = -f rtl/common/common.f -f rtl/monitor/monitor.f -f rtl/regs/regs.f \
	dv/unit/monitor/scv_monitor_apb_tb.sv
gate_parameters_monitor_apb = LANES=9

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

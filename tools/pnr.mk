# Layout of each unit at the reduced size: gatesyn, then OpenROAD-flow-scripts with laypnr, the
# report check and eqcheck

LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
PNR_ROOT := build/pnr
PNR_CORES ?= 4
PNR_ADC_PAR := 16
PNR_BUILD := reduced
EQ_BUDGET_S ?= 3600

# Units from the smallest up, by the cell counts of make synth-unit
PNR_UNITS ?= regs supervisor frame_pilot demapper ingest monitor rate_adapter freq_est cpe timing_recovery pol_demux

pnr_dir = $(abspath $(PNR_ROOT)/$(1)_$(PNR_BUILD))
pnr_results = $(call pnr_dir,$(1))/flow/results/asap7/scv/base

PNR_SOURCES = -D SCV_ADC_PAR=$(PNR_ADC_PAR) -D $(RAM_DEFINE) -f rtl/common/common.f

# Synthesis of one unit for layout
# The stages folder guides eqcheck, so this run writes its own netlist with --stages rather than
# taking the one of make synth-unit.
# $(1) unit
define pnr_synth
	@test -d "$(ASAP7_PLATFORM)/lib" || { echo "pnr: no ASAP7 platform at '$(ASAP7_PLATFORM)'"; exit 1; }
	@mkdir -p $(call pnr_dir,$(1))/src $(call pnr_dir,$(1))/syn $(call pnr_dir,$(1))/eq/in
	@$(PYTHON) syn/unit_wrapper.py $(1) $(call pnr_dir,$(1))/src/scv_$(1)_syn.sv
	@echo "pnr: synthesis of scv_$(1)_syn, ADC_PAR $(PNR_ADC_PAR)"
	@rm -rf $(call pnr_dir,$(1))/eq/in/stages
	@$(GATESYN) --top scv_$(1)_syn $(foreach lib,$(SYN_LIBS),--lib $(lib)) $(foreach lef,$(SYN_LEFS),--lef $(lef)) \
	  $(foreach cell,$(SYN_DONT_USE),--dont-use '$(cell)') --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
	  --same-polarity --sdc syn/scv.sdc --threads $(PNR_CORES) --stages $(call pnr_dir,$(1))/eq/in/stages \
	  -o $(call pnr_dir,$(1))/syn/netlist.v \
	  $(PNR_SOURCES) -f rtl/$(1)/$(1).f $(call pnr_dir,$(1))/src/scv_$(1)_syn.sv \
	  > $(call pnr_dir,$(1))/syn/synth.log 2>&1 || \
	  { echo "pnr: synthesis of $(1) failed (see $(call pnr_dir,$(1))/syn/synth.log)"; grep -m5 ERROR $(call pnr_dir,$(1))/syn/synth.log; exit 1; }
	@grep -h "FLOW-040" $(call pnr_dir,$(1))/syn/synth.log | sed 's/^Note: //'
endef

# Flow from the netlist
# The flow's own synthesis is skipped: the netlist and SDC are put in its results folder and make
# is told with -o not to remake them. Under -o a new netlist would not remake the later stages
# either, so every run starts from an empty flow folder.
# $(1) unit
define pnr_flow
	@rm -rf $(call pnr_dir,$(1))/flow
	@mkdir -p $(call pnr_results,$(1))
	@cp $(call pnr_dir,$(1))/syn/netlist.v $(call pnr_results,$(1))/1_2_yosys.v
	@cp syn/scv.sdc $(call pnr_results,$(1))/1_2_yosys.sdc
	@test -x "$(LAYPNR)" || { echo "pnr: laypnr not found"; exit 1; }
	@echo "pnr: flow of scv_$(1)_syn in $(call pnr_dir,$(1))/flow"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  DESIGN_NAME=scv_$(1)_syn ADC_PAR=$(PNR_ADC_PAR) WORK_HOME=$(call pnr_dir,$(1))/flow \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
	  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc \
	  > $(call pnr_dir,$(1))/flow.log 2>&1; status=$$?; \
	echo "flow_seconds $$(( $$(date +%s) - start ))" > $(call pnr_dir,$(1))/flow_time.txt; \
	if [ $$status -ne 0 ]; then echo "pnr: flow of $(1) failed (see $(call pnr_dir,$(1))/flow.log)"; \
	  tail -n 20 $(call pnr_dir,$(1))/flow.log; exit 1; fi
endef

# Report check
# $(1) unit
define pnr_check
	$(PYTHON) syn/check_reports.py --flow $(call pnr_dir,$(1))/flow --synthesis-log $(call pnr_dir,$(1))/syn/synth.log \
	  --time $(call pnr_dir,$(1))/flow_time.txt --corners WC BC --summary $(call pnr_dir,$(1))/summary.txt
endef

# Equivalence of the routed netlist with the RTL
# eqcheck runs in the unit's eq folder with its inputs one folder below, as it refuses inputs in
# its working folder and paths through symbolic links.
# $(1) unit
define pnr_eqcheck
	@test -f $(call pnr_results,$(1))/6_final.v || { echo "eqcheck: no routed netlist of $(1), run make pnr UNIT=$(1) first"; exit 1; }
	@mkdir -p $(call pnr_dir,$(1))/eq/in
	@cp $(call pnr_results,$(1))/6_final.v $(call pnr_dir,$(1))/eq/in/routed.v
	@$(GATESYN) ref --top scv_$(1)_syn $(foreach lib,$(SYN_LIBS),--lib $(lib)) \
	  --findings $(call pnr_dir,$(1))/eq/findings.txt -o $(call pnr_dir,$(1))/eq/in/ref.v \
	  $(PNR_SOURCES) -f rtl/$(1)/$(1).f $(call pnr_dir,$(1))/src/scv_$(1)_syn.sv \
	  > $(call pnr_dir,$(1))/eq/ref.log 2>&1 || { echo "eqcheck: reference of $(1) not written"; tail -n 5 $(call pnr_dir,$(1))/eq/ref.log; exit 1; }
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'scv_$(1)_syn'"; \
	  echo "verilog_design2_top: 'scv_$(1)_syn'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SYN_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "report_json: eqcheck.json"; \
	  echo "log_file: eqcheck.log"; } > $(call pnr_dir,$(1))/eq/job.yaml
	@echo "eqcheck: routed scv_$(1)_syn against its RTL"
	@cd $(call pnr_dir,$(1))/eq && start=$$(date +%s); \
	$(EQCHECK) --config job.yaml > run.log 2>&1; status=$$?; \
	echo "eqcheck_exit $$status" > result.txt; \
	echo "eqcheck_seconds $$(( $$(date +%s) - start ))" >> result.txt; \
	tail -n 3 run.log; cat result.txt; \
	if [ $$status -ne 0 ]; then echo "eqcheck: $(1) not proved equal (exit $$status)"; exit 1; fi
endef

comma := ,

.PHONY: pnr pnr-unit pnr-check eqcheck eqcheck-unit

# One unit with UNIT=<unit>, else every unit of PNR_UNITS one after the other
pnr:
	@if [ -n "$(UNIT)" ]; then $(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT); else \
	  status=0; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; done; exit $$status; fi

pnr-unit:
	@test -f rtl/$(UNIT)/$(UNIT).f || { echo "pnr: rtl/$(UNIT)/$(UNIT).f not found"; exit 1; }
	$(call pnr_synth,$(UNIT))
	$(call pnr_flow,$(UNIT))
	$(call pnr_check,$(UNIT))

# The report check alone, on a finished flow
pnr-check:
	@test -n "$(UNIT)" || { echo "pnr-check: give UNIT=<unit>"; exit 1; }
	$(call pnr_check,$(UNIT))

eqcheck:
	@if [ -n "$(UNIT)" ]; then $(MAKE) --no-print-directory eqcheck-unit UNIT=$(UNIT); else \
	  status=0; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory eqcheck-unit UNIT=$$unit || status=1; done; exit $$status; fi

eqcheck-unit:
	$(call pnr_eqcheck,$(UNIT))

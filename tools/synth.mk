# Synthesis of one unit or of the whole top with gatesyn, timed at the ASAP7 slow corner

GATESYN ?= gatesyn
PYTHON ?= python3
SYN_ROOT := build/syn
SYN_THREADS ?= $(shell nproc)
SYN_PATHS ?= 20
SYN_ADC_PAR = $(if $(filter full,$(BUILD)),128,16)
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7

include syn/ram_macros.mk

# Slow-corner RVT cells, then the RAM macros, which must come last because the first library sets
# the time unit.
SYN_LIB_DIR = $(ASAP7_PLATFORM)/lib/NLDM
SYN_LIBS = \
	$(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(foreach macro,$(RAM_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_LEFS = \
	$(ASAP7_PLATFORM)/lef/asap7_tech_1x_201209.lef \
	$(ASAP7_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# With the RAM define the wrappers instantiate the platform's macros, which come from their Liberty
# files. The lint pass reads our own models of them instead.
SYN_BLACKBOX ?=

# Built flat, the full top ran out of memory at 19 GB. With each datapath unit kept as a module and
# built on its own it peaks at 13 GB. A kept unit is built against port budgets that the tool
# estimates, and above 4 million cells it cannot time a path across a kept border, so the kept units
# drive their outputs from registers. The monitor, supervisor and register block are small and
# built flat in the top, so that the window answer (RAM to monitor mux to prdata) is timed whole.
SYN_TOP_KEEP ?= scv_ingest scv_rate_adapter scv_timing_recovery scv_pol_demux scv_freq_est scv_cpe \
	scv_frame_pilot scv_demapper

SYN_COMMON = -sdc syn/scv.sdc -threads $(SYN_THREADS) -paths $(SYN_PATHS) -tie ASAP7_75t_R \
	$(foreach lib,$(SYN_LIBS),-lib $(lib)) \
	$(foreach lef,$(SYN_LEFS),-lef $(lef)) \
	$(foreach cell,$(SYN_DONT_USE),-dont_use '$(cell)') \
	$(foreach box,$(SYN_BLACKBOX),-blackbox $(box))

# Elaboration check, synthesis and summary
# Synthesis drops initial values without a warning, so the lint pass lists them first.
# $(1) top, $(2) output folder, $(3) sources for lint, $(4) sources for the script
define syn_run
	@test -d "$(ASAP7_PLATFORM)/lib" || { echo "synthesis: no ASAP7 platform at '$(ASAP7_PLATFORM)'"; exit 1; }
	@rm -f $(2)/summary.txt $(2)/failing.txt $(2)/paths.txt $(2)/netlist.v
	@$(GATESYN) lint --top $(1) --lists $(2)/lint_ $(3) > $(2)/lint.log 2>&1 || \
	  { echo "synthesis: $(1) does not elaborate, so it cannot be synthesized yet (see $(2)/lint.log)"; grep -m5 ERROR $(2)/lint.log; exit 1; }
	@echo "synthesis of $(1) into $(2)"
	@$(GATESYN) tools/synth.tcl -top $(1) -out $(2) $(4) $(SYN_COMMON) > $(2)/synth.log 2>&1 || \
	  { echo "synthesis of $(1) failed (see $(2)/synth.log)"; grep -m5 ERROR $(2)/synth.log; exit 1; }
	@grep -h "FLOW-04[0246]" $(2)/synth.log | sed 's/^Note: //' >> $(2)/summary.txt || true
	@echo "initial_values_dropped $$(grep -c . $(2)/lint_init.txt)" >> $(2)/summary.txt
	@cat $(2)/summary.txt
	@echo "latest paths by the layout estimate:"
	@grep -h "^Path from" $(2)/estimate.txt | head -n 8
	@echo "worst endpoints before repair (ideal clock, wires by fan-out):"
	@head -n 10 $(2)/failing.txt
endef

.PHONY: synth-unit synth synth-reduced

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<unit> and BUILD=reduced|full"; exit 1; }
	@test -f rtl/$(UNIT)/$(UNIT).f || { echo "synth-unit: rtl/$(UNIT)/$(UNIT).f not found"; exit 1; }
	@case "$(BUILD)" in reduced|full) ;; *) echo "synth-unit: BUILD must be reduced or full"; exit 1;; esac
	@mkdir -p $(SYN_ROOT)/$(UNIT)_$(BUILD)
	@$(PYTHON) syn/unit_wrapper.py $(UNIT) $(SYN_ROOT)/$(UNIT)_$(BUILD)/scv_$(UNIT)_syn.sv
	$(call syn_run,scv_$(UNIT)_syn,$(SYN_ROOT)/$(UNIT)_$(BUILD),\
	  -D SCV_ADC_PAR=$(SYN_ADC_PAR) -D $(RAM_DEFINE) -f rtl/common/common.f -f rtl/$(UNIT)/$(UNIT).f \
	  -f $(RAM_MODELS) $(SYN_ROOT)/$(UNIT)_$(BUILD)/scv_$(UNIT)_syn.sv,\
	  -define SCV_ADC_PAR=$(SYN_ADC_PAR) -define $(RAM_DEFINE) -f rtl/common/common.f \
	  -f rtl/$(UNIT)/$(UNIT).f -source $(SYN_ROOT)/$(UNIT)_$(BUILD)/scv_$(UNIT)_syn.sv)

synth:
	@mkdir -p $(SYN_ROOT)/top_full
	$(call syn_run,scv_top,$(SYN_ROOT)/top_full,-D $(RAM_DEFINE) -f rtl/scv_full.f -f $(RAM_MODELS),\
	  -define $(RAM_DEFINE) -f rtl/scv_full.f $(foreach module,$(SYN_TOP_KEEP),-keep $(module)))

# The reduced top stays under the 4 million cells up to which the tool times paths across the borders
# of kept units as a whole, so its summary shows any late path from one unit into the next.
synth-reduced:
	@mkdir -p $(SYN_ROOT)/top_reduced
	$(call syn_run,scv_top,$(SYN_ROOT)/top_reduced,-D $(RAM_DEFINE) -f rtl/scv_reduced.f -f $(RAM_MODELS),\
	  -define $(RAM_DEFINE) -f rtl/scv_reduced.f $(foreach module,$(SYN_TOP_KEEP),-keep $(module)))

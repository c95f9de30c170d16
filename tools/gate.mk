# Gate-level netlists of the reduced top and of the unit benches, and the runs in Poppy

POPPY ?= poppy
GATE_ROOT := build/gate
GATE_CORES ?= 4
GATE_SEED ?= 1
GATE_TEST ?= link_static
GATE_STDCELL = $(ASAP7_PLATFORM)/verilog/stdcell
GATE_CELL_MODELS = $(wildcard $(GATE_STDCELL)/*RVT*.v) $(GATE_STDCELL)/empty.v

.PHONY: gate-netlist test-gate-poppy test-gate-case test-gate-x test-gate-link test-gate-unit

# Netlist of the reduced top, each unit kept as a module to bound the memory of the run
$(GATE_ROOT)/netlist.v: $(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv rtl/*/*.f) syn/scv.sdc
	@test -d "$(ASAP7_PLATFORM)/lib" || { echo "gate: no ASAP7 platform at '$(ASAP7_PLATFORM)'"; exit 1; }
	@mkdir -p $(GATE_ROOT)
	@echo "gate: synthesis of the reduced top"
	@$(GATESYN) --top scv_top $(foreach lib,$(SYN_LIBS),--lib $(lib)) $(foreach lef,$(SYN_LEFS),--lef $(lef)) \
	  $(foreach cell,$(SYN_DONT_USE),--dont-use '$(cell)') --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
	  --same-polarity --sdc syn/scv.sdc --threads $(GATE_CORES) $(foreach module,$(SYN_TOP_KEEP),--keep $(module)) \
	  -o $(GATE_ROOT)/netlist.tmp.v -D $(RAM_DEFINE) -f rtl/scv_reduced.f > $(GATE_ROOT)/synth.log 2>&1 || \
	  { echo "gate: synthesis failed (see $(GATE_ROOT)/synth.log)"; grep -m5 ERROR $(GATE_ROOT)/synth.log; exit 1; }
	@mv $(GATE_ROOT)/netlist.tmp.v $@
	@grep -h "FLOW-040" $(GATE_ROOT)/synth.log | sed 's/^Note: //'

gate-netlist: $(GATE_ROOT)/netlist.v

# Netlist, the platform's cell models and our RAM macro models, timing checks off
$(GATE_ROOT)/gate.f: $(GATE_ROOT)/netlist.v
	@{ for model in $(GATE_CELL_MODELS); do echo $$model; done; \
	  sed 's/^/$(subst /,\/,$(CURDIR))\//' $(RAM_MODELS); \
	  echo $(abspath $(GATE_ROOT)/netlist.v); } > $@

# Netlist of a unit's bench wrapper, with the internal signals that the bench reads as ports
# The unit and its bench come from the table of dv/gate/gate.mk.
$(GATE_ROOT)/unit_%/netlist.v: $(wildcard rtl/*/*.sv rtl/*/*.f dv/unit/*/*_tb.sv)
	@test -n "$(gate_top_$*)" || { echo "gate: no bench netlist for the unit $*"; exit 1; }
	@test -d "$(ASAP7_PLATFORM)/lib" || { echo "gate: no ASAP7 platform at '$(ASAP7_PLATFORM)'"; exit 1; }
	@mkdir -p $(@D)
	@echo "gate: synthesis of $(gate_top_$*)"
	@$(GATESYN) --top $(gate_top_$*) $(foreach lib,$(SYN_LIBS),--lib $(lib)) $(foreach lef,$(SYN_LEFS),--lef $(lef)) \
	  $(foreach cell,$(SYN_DONT_USE),--dont-use '$(cell)') --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
	  --same-polarity --sdc syn/scv.sdc --threads $(GATE_CORES) $(foreach parameter,$(gate_parameters_$*),-G $(parameter)) \
	  -o $(@D)/netlist.tmp.v -D SCV_ADC_PAR=$(PNR_ADC_PAR) -D $(RAM_DEFINE) $(gate_sources_$*) > $(@D)/synth.log 2>&1 || \
	  { echo "gate: synthesis of $(gate_top_$*) failed (see $(@D)/synth.log)"; grep -m5 ERROR $(@D)/synth.log; exit 1; }
	@mv $(@D)/netlist.tmp.v $@
	@grep -h "FLOW-040" $(@D)/synth.log | sed 's/^Note: //'

# One top-level cocotb test on the netlist in Poppy. At about 0.6 cycles a second this serves to
# measure the rate, and the test itself runs under Verilator (make test-gate). The simulator exits
# 0 on a failed test, so the results file decides. GATE_TIMEOUT_CYCLES cuts the test's watchdog
# short, which fails the test but gives the run time of so many cycles.
test-gate-poppy: $(GATE_ROOT)/gate.f
	@mkdir -p $(GATE_ROOT)/cocotb
	@rm -f $(GATE_ROOT)/cocotb/results.xml
	@echo "gate: test_top.$(GATE_TEST) on the reduced netlist in Poppy"
	@start=$$(date +%s); \
	cd $(GATE_ROOT)/cocotb && COCOTB_TEST_MODULES=test_top COCOTB_TEST_FILTER='\.$(GATE_TEST)$$' COCOTB_TOPLEVEL=scv_top \
	  TOPLEVEL_LANG=verilog COCOTB_RESULTS_FILE=results.xml COCOTB_RANDOM_SEED=$(GATE_SEED) \
	  SCV_ROOT=$(CURDIR) PYTHONPATH=$(CURDIR)/dv/top:$$PYTHONPATH $(if $(GATE_TIMEOUT_CYCLES),SCV_TIMEOUT_CYCLES=$(GATE_TIMEOUT_CYCLES)) \
	  PYGPI_PYTHON_BIN=$$($(PYTHON) -c 'import sys; print(sys.executable)') \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  $(POPPY) sim -f $(abspath $(GATE_ROOT)/gate.f) --top scv_top -nospecify --timescale-override 1ns/1ps \
	    --threads $(GATE_CORES) --seed $(GATE_SEED) -vpi $$(cocotb-config --lib-name-path vpi icarus) \
	    > sim.log 2>&1; \
	echo "gate_seconds $$(( $$(date +%s) - start ))" > time.txt; cat time.txt
	@$(PYTHON) dv/gate/read_results.py $(GATE_ROOT)/cocotb/results.xml test_top.$(GATE_TEST)

# The netlist from X: every control output known after reset, and PRDATA on a read
test-gate-x: $(GATE_ROOT)/gate.f
	@mkdir -p $(GATE_ROOT)/x
	@echo "gate: reduced netlist from X"
	@cd $(GATE_ROOT)/x && $(POPPY) sim -f $(abspath $(GATE_ROOT)/gate.f) $(CURDIR)/dv/gate/tb_gate_x.sv \
	  --top tb_gate_x -nospecify --timescale 1ns/1ps --threads $(GATE_CORES) --seed $(GATE_SEED) \
	  > sim.log 2>&1; status=$$?; tail -n 20 sim.log; \
	  if [ $$status -ne 0 ] || ! grep -q "gate from X: pass" sim.log; then echo "gate: netlist from X failed"; exit 1; fi

# Cold start on the static channel without cocotb, whose calls through VPI held Poppy to 0.6 cycles
# a second on this netlist, against about 90 for a plain bench. The model writes the ADC words, the
# bench drives them with the cell flip-flops started from random values (-initreg) and writes every
# output word, and the model scores those frames.
GATE_LINK_CYCLES ?= 14336
test-gate-link: $(GATE_ROOT)/gate.f
	@mkdir -p $(GATE_ROOT)/link
	@$(PYTHON) dv/gate/gate_link.py stimulus --folder $(GATE_ROOT)/link --seed $(GATE_SEED) --cycles $(GATE_LINK_CYCLES)
	@echo "gate: reduced netlist on the static channel"
	@cd $(GATE_ROOT)/link && rm -f out.txt status.txt && start=$$(date +%s); \
	$(POPPY) sim -f $(abspath $(GATE_ROOT)/gate.f) $(CURDIR)/dv/gate/tb_gate_link.sv --top tb_gate_link -nospecify \
	  --timescale 1ns/1ps --threads $(GATE_CORES) --seed $(GATE_SEED) -initreg random:$(GATE_SEED) \
	  +cycles=$(GATE_LINK_CYCLES) > sim.log 2>&1; status=$$?; \
	echo "gate_seconds $$(( $$(date +%s) - start ))" > time.txt; tail -n 5 sim.log; cat time.txt; \
	if [ $$status -ne 0 ] || [ ! -f status.txt ]; then echo "gate: netlist on the static channel failed"; exit 1; fi
	@$(PYTHON) dv/gate/gate_link.py check --folder $(GATE_ROOT)/link --seed $(GATE_SEED) --cycles $(GATE_LINK_CYCLES)

# One case of a unit's own cocotb bench on its netlist in Poppy (UNIT=<unit> GATE_TESTCASE=<case>).
# The netlist gets back the parameters that the bench reads, as for make test-gate.
test-gate-case: $(GATE_ROOT)/unit_$(UNIT)/netlist.v $(GATE_CELLS)
	@test -n "$(GATE_TESTCASE)" || { echo "gate: give GATE_TESTCASE=<case>"; exit 1; }
	@mkdir -p $(GATE_ROOT)/unit_$(UNIT)/poppy
	@rm -f $(GATE_ROOT)/unit_$(UNIT)/poppy/results.xml
	@$(GATE_RUN) --toplevel $(gate_top_$(UNIT)) --module $(gate_module_$(UNIT)) --test-dir $(gate_folder_$(UNIT)) \
	  --build $(GATE_ROOT)/unit_$(UNIT)/poppy --source $(GATE_ROOT)/unit_$(UNIT)/netlist.v \
	  $(foreach parameter,$(gate_parameters_$(UNIT)),--parameter $(parameter)) --netlist-only > /dev/null
	@echo "gate: $(gate_module_$(UNIT)).$(GATE_TESTCASE) on the netlist of $(gate_top_$(UNIT)) in Poppy"
	@start=$$(date +%s); \
	COCOTB_TEST_MODULES=$(gate_module_$(UNIT)) COCOTB_TEST_FILTER='\.$(GATE_TESTCASE)$$' COCOTB_TOPLEVEL=$(gate_top_$(UNIT)) \
	  TOPLEVEL_LANG=verilog COCOTB_RESULTS_FILE=$(abspath $(GATE_ROOT)/unit_$(UNIT)/poppy/results.xml) \
	  COCOTB_RANDOM_SEED=$(GATE_SEED) SCV_ROOT=$(CURDIR) SCV_COVERAGE=0 PYTHONPATH=$(CURDIR)/$(gate_folder_$(UNIT)):$$PYTHONPATH \
	  PYGPI_PYTHON_BIN=$$($(PYTHON) -c 'import sys; print(sys.executable)') \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  $(POPPY) sim -f $(GATE_CELLS) $(GATE_ROOT)/unit_$(UNIT)/poppy/netlist.v --top $(gate_top_$(UNIT)) -nospecify \
	    --timescale-override 1ns/1ps --threads 2 --seed $(GATE_SEED) -initreg random:$(GATE_SEED) \
	    -vpi $$(cocotb-config --lib-name-path vpi icarus) > $(GATE_ROOT)/unit_$(UNIT)/poppy/sim.log 2>&1; \
	echo "gate_seconds $$(( $$(date +%s) - start ))" | tee $(GATE_ROOT)/unit_$(UNIT)/poppy/time.txt
	@$(PYTHON) dv/gate/read_results.py $(GATE_ROOT)/unit_$(UNIT)/poppy/results.xml $(gate_module_$(UNIT)).$(GATE_TESTCASE)

# A unit's own bench on the netlist of its wrapper, case by case (UNIT=<unit>). The bench runs on
# the RTL, its inputs are replayed into the netlist in Poppy, and the bench scores the netlist's
# outputs played back to it (dv/gate/unit_gate.py). The cell flip-flops start from random values.
GATE_UNIT_CELLS = $(GATE_ROOT)/unit_cells.f
GATE_UNIT_THREADS ?= 2

$(GATE_UNIT_CELLS):
	@mkdir -p $(@D)
	@{ for model in $(GATE_CELL_MODELS); do echo $$model; done; \
	  sed 's/^/$(subst /,\/,$(CURDIR))\//' $(RAM_MODELS); } > $@

test-gate-unit: $(GATE_ROOT)/unit_$(UNIT)/netlist.v $(GATE_UNIT_CELLS)
	$(PYTHON) dv/gate/unit_gate.py --top $(gate_top_$(UNIT)) --module $(gate_module_$(UNIT)) \
	  --test-dir $(gate_folder_$(UNIT)) --netlist $(GATE_ROOT)/unit_$(UNIT)/netlist.v \
	  --folder $(GATE_ROOT)/unit_$(UNIT)/bench --sources '$(gate_sources_$(UNIT))' \
	  $(foreach parameter,$(gate_parameters_$(UNIT)),--parameter $(parameter)) $(gate_unit_args_$(UNIT)) \
	  $(foreach case,$(subst $(comma), ,$(GATE_TESTCASE)),--testcase $(case)) --seed $(GATE_SEED) \
	  --simulate '$(POPPY) sim -f $(abspath $(GATE_UNIT_CELLS)) $(abspath $(GATE_ROOT)/unit_$(UNIT)/netlist.v) \
	    {bench} --top tb_gate_unit -nospecify --timescale 1ns/1ps --threads $(GATE_UNIT_THREADS) \
	    --seed $(GATE_SEED) -initreg random:$(GATE_SEED) +gate_inputs={inputs} +gate_outputs={outputs} > {log} 2>&1'

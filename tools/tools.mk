# Steps that run the team's synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn

# Elaboration check: no latch, combinational loop, undriven or multiply driven net, and no array
# read whose index can pass the end (SV-276, a warning of the tool that we fail on)
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  echo "elaboration check, $$build build"; \
	  $(GATESYN) lint --top scv_top --rules chip --no-latches -f rtl/scv_$$build.f \
	    > $(BUILD_DIR)/elab/$$build.log 2>&1 || { cat $(BUILD_DIR)/elab/$$build.log; exit 1; }; \
	  cat $(BUILD_DIR)/elab/$$build.log; \
	  if grep -q "SV-276" $(BUILD_DIR)/elab/$$build.log; then \
	    echo "elaboration check: array reads that can pass the end, $$build build"; exit 1; \
	  fi; \
	done

include tools/formal_sim.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk

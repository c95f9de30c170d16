# Steps that run the team's synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn

# Elaboration check: no latch, combinational loop, undriven or multiply driven net
elab:
	@for build in $(BUILDS); do \
	  echo "elaboration check, $$build build"; \
	  $(GATESYN) lint --top scv_top --rules chip --no-latches -f rtl/scv_$$build.f || exit 1; \
	done

include tools/formal_sim.mk
include tools/synth.mk

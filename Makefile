# Scutum-DSP receive block: lint, tests, elaboration and the flow steps

SHELL := /bin/bash
PYTHON ?= python3
BUILDS := reduced full
BUILD_DIR := build
RUN_COCOTB := $(PYTHON) dv/sim/run_cocotb.py

# Simulator seed of every test run
SEED ?= 1

.PHONY: ci lint lint-verilator lint-slang lint-checkers test test-seed2 elab coverage formal mutants synth pnr clean

# The CI set runs its steps one after the other, each with the jobs make was given, and
# reports every step before it fails.
ci:
	@status=0; \
	for step in lint elab test coverage formal mutants; do \
	  echo "== make $$step"; \
	  $(MAKE) -k $$step || { echo "== make $$step failed"; status=1; }; \
	done; \
	exit $$status

# Lint of each shipped build
lint: lint-verilator lint-slang lint-checkers

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "verilator lint, $$build build"; \
	  verilator --lint-only -Wall --top-module scv_top rtl/lint_waivers.vlt -f rtl/scv_$$build.f || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "slang, $$build build"; \
	  slang --quiet --top scv_top -Werror -f rtl/scv_$$build.f || exit 1; \
	done

# Checkers, cover modules and their binds on the reduced top. A bind that names a signal the unit
# no longer has would connect an implicit net and silently never fire, so those warnings are errors
# here and the others, which the checkers' spare inputs raise, are not.
CHECKER_SOURCES = $(filter-out %_bind.sv,$(sort $(wildcard dv/checkers/*.sv))) $(sort $(wildcard dv/checkers/*_bind.sv))

lint-checkers:
	@mkdir -p $(BUILD_DIR)
	@echo "verilator lint of the bound checkers, reduced build"
	@verilator --lint-only -Wall -Wno-fatal -Werror-IMPLICIT -Werror-PINNOTFOUND --top-module scv_top \
	  rtl/lint_waivers.vlt -f rtl/scv_reduced.f $(CHECKER_SOURCES) > $(BUILD_DIR)/lint_checkers.log 2>&1 || \
	  { grep -E "%Error" $(BUILD_DIR)/lint_checkers.log; exit 1; }

# Unit and top-level tests
UNIT_FRAGMENTS := $(wildcard dv/unit/*/unit.mk)
UNIT_TESTS := $(patsubst dv/unit/%/unit.mk,test-%,$(UNIT_FRAGMENTS))
include $(UNIT_FRAGMENTS)
-include dv/top/top.mk

test: $(UNIT_TESTS) $(TOP_TESTS)
	@echo "all test targets passed: $(UNIT_TESTS) $(TOP_TESTS)"

# The same set with simulator seed 2, which starts every flop from other random values; not in CI
test-seed2:
	$(MAKE) -k test SEED=2

# Formal proofs
include dv/formal/formal.mk

# Line and branch coverage of the RTL, merged from every test run
coverage:
	$(PYTHON) dv/sim/coverage_report.py

# Planted faults of dv/mutants/mutants.tsv, each run on a copy against its unit's test
MUTANT_JOBS ?= 4
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --jobs $(MUTANT_JOBS)

# Elaboration, synthesis and layout steps live with the tools
include tools/tools.mk

# Output ports of a unit netlist of make synth-unit, each from a register, and their worst paths
STA ?= sta

.PHONY: check-outputs

check-outputs:
	@test -n "$(UNIT)" || { echo "check-outputs: give UNIT=<unit> and BUILD=reduced|full"; exit 1; }
	@test -f $(SYN_ROOT)/$(UNIT)_$(BUILD)/netlist.v || \
	  { echo "check-outputs: no netlist, run make synth-unit UNIT=$(UNIT) BUILD=$(BUILD) first"; exit 1; }
	@NETLIST=$(SYN_ROOT)/$(UNIT)_$(BUILD)/netlist.v TOP=scv_$(UNIT)_syn LIBS="$(SYN_LIBS)" SDC=syn/scv.sdc \
	  $(STA) -no_splash -exit syn/check_outputs.tcl > $(SYN_ROOT)/$(UNIT)_$(BUILD)/outputs.txt 2>&1; \
	  status=$$?; grep -v "^Warning" $(SYN_ROOT)/$(UNIT)_$(BUILD)/outputs.txt; exit $$status

# Gate-level tests of the netlists
include dv/gate/gate.mk

clean:
	rm -rf $(BUILD_DIR)

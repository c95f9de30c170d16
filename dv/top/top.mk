# Top-level tests: model self-tests, functional tests on the reduced build, BER and penalty runs, coverage

TOP_BUILD := $(BUILD_DIR)/top
TOP_RUN = $(RUN_COCOTB) --toplevel scv_top --test-dir dv/top
TOP_MODEL_FILES := dv/model/frame.py dv/model/fec.py dv/model/channel.py dv/model/pilots.py dv/model/receiver.py \
	dv/model/scenarios.py

TOP_TESTS := test-top

.PHONY: test-top test-top-model test-top-reduced test-top-pilots test-top-ber test-top-ber-full test-top-penalty \
	test-top-penalty-full model-ber coverage-top

test-top: test-top-model test-top-reduced

test-top-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider $(TOP_MODEL_FILES)

test-top-reduced:
	$(TOP_RUN) --module test_top --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed 1

# Slips and lock quality, each from a cold start; not in CI
test-top-pilots:
	$(TOP_RUN) --module test_top_pilots --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed 1

# BER curve of the floating-point model alone, with PDL after and ahead of the noise
model-ber:
	mkdir -p $(TOP_BUILD)/model
	$(PYTHON) dv/model/ber_curve.py --pdl-before-noise --output $(TOP_BUILD)/model/ber_curve.json

# Five SNR points of at least 2e5 bits each; minutes on the reduced build, not in CI
test-top-ber:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/ber_results.json \
	  $(TOP_RUN) --module test_top_ber --testcase ber_points --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed 1

# Same points on the full-size build; far too long for CI
test-top-ber-full:
	mkdir -p $(TOP_BUILD)/full
	SCV_RESULTS=$(abspath $(TOP_BUILD))/full/ber_results.json \
	  $(TOP_RUN) --module test_top_ber --testcase ber_points --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed 1

test-top-penalty:
	mkdir -p $(TOP_BUILD)/reduced
	SCV_RESULTS=$(abspath $(TOP_BUILD))/reduced/ber_results.json \
	  $(TOP_RUN) --module test_top_ber --build $(TOP_BUILD)/reduced -f rtl/scv_reduced.f --seed 1

test-top-penalty-full:
	mkdir -p $(TOP_BUILD)/full
	SCV_RESULTS=$(abspath $(TOP_BUILD))/full/ber_results.json \
	  $(TOP_RUN) --module test_top_ber --build $(TOP_BUILD)/full -f rtl/scv_full.f --seed 1

# CI set with line and branch coverage, annotated sources and a summary. The simulator writes its
# coverage file into the test folder, so it is moved to the build folder right after the run.
coverage-top:
	rm -f dv/top/coverage.dat $(TOP_BUILD)/coverage/coverage.dat
	-$(TOP_RUN) --module test_top --build $(TOP_BUILD)/coverage -f rtl/scv_reduced.f --seed 1 --coverage
	mkdir -p $(TOP_BUILD)/coverage
	mv dv/top/coverage.dat $(TOP_BUILD)/coverage/coverage.dat
	verilator_coverage --annotate $(TOP_BUILD)/coverage/annotated --annotate-min 1 \
	  --write-info $(TOP_BUILD)/coverage/coverage.info $(TOP_BUILD)/coverage/coverage.dat \
	  | tee $(TOP_BUILD)/coverage/summary.txt
	awk -F'[:,]' '/^DA:/{lines++; if ($$3 > 0) lines_hit++} \
	  /^BRDA:/ && $$4 != "block" {branches++; if ($$5 > 0) branches_hit++} \
	  END{printf "lines %d of %d (%.1f%%), branches %d of %d (%.1f%%)\n", lines_hit, lines, \
	  lines ? 100 * lines_hit / lines : 0, branches_hit, branches, branches ? 100 * branches_hit / branches : 0}' \
	  $(TOP_BUILD)/coverage/coverage.info | tee -a $(TOP_BUILD)/coverage/summary.txt

# Ingest unit tests, reduced build in CI and one short full-size run outside it

INGEST_SOURCES = -f rtl/common/common.f -f rtl/ingest/ingest.f \
	--source dv/unit/ingest/scv_ingest_tb.sv \
	--source dv/checkers/scv_ingest_checker.sv \
	--source dv/checkers/scv_ingest_bind.sv

.PHONY: test-ingest test-ingest-full

test-ingest:
	python3 dv/sim/run_cocotb.py --toplevel scv_ingest_tb --module test_ingest \
		--test-dir dv/unit/ingest --build build/ingest/reduced $(INGEST_SOURCES) \
		-G ADC_PAR=16 --seed $(SEED)

test-ingest-full:
	python3 dv/sim/run_cocotb.py --toplevel scv_ingest_tb --module test_ingest \
		--test-dir dv/unit/ingest --build build/ingest/full $(INGEST_SOURCES) \
		-G ADC_PAR=128 --seed $(SEED) --testcase test_reset_and_first_cycle,test_deskew

# Unit tests of the shared modules of rtl/common
.PHONY: test-common

test-common:
	$(RUN_COCOTB) --toplevel scv_common_tb --module test_common --test-dir dv/unit/common \
	  --build $(BUILD_DIR)/common -f rtl/common/common.f --source dv/unit/common/scv_common_tb.sv \
	  --source dv/checkers/scv_ram_checker.sv --source dv/checkers/scv_ram_bind.sv --seed $(SEED)

# Register block unit tests, reduced build settings
.PHONY: test-regs

test-regs:
	$(RUN_COCOTB) --toplevel scv_regs_tb --module test_regs --test-dir dv/unit/regs \
	  --build $(BUILD_DIR)/regs -f rtl/common/common.f -f rtl/regs/regs.f \
	  --source dv/unit/regs/scv_regs_tb.sv --source dv/checkers/scv_regs_checker.sv \
	  --source dv/checkers/scv_regs_bind.sv --seed $(SEED)

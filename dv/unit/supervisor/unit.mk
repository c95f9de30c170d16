# Supervisor unit tests, with the register block in front of it: full-build limits, then the
# limits of the reduced build
.PHONY: test-supervisor

SUPERVISOR_SOURCES := -f rtl/common/common.f -f rtl/regs/regs.f -f rtl/supervisor/supervisor.f \
  --source dv/unit/supervisor/scv_supervisor_tb.sv \
  --source dv/checkers/scv_regs_checker.sv --source dv/checkers/scv_regs_bind.sv \
  --source dv/checkers/scv_supervisor_checker.sv --source dv/checkers/scv_supervisor_bind.sv

test-supervisor:
	$(RUN_COCOTB) --toplevel scv_supervisor_tb --module test_supervisor \
	  --test-dir dv/unit/supervisor --build $(BUILD_DIR)/supervisor $(SUPERVISOR_SOURCES) --seed $(SEED)
	$(RUN_COCOTB) --toplevel scv_supervisor_tb --module test_supervisor \
	  --test-dir dv/unit/supervisor --build $(BUILD_DIR)/supervisor/reduced $(SUPERVISOR_SOURCES) \
	  -G TIMEOUT_SHIFT=3 --testcase scaled_limits --seed $(SEED)

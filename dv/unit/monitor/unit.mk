# Monitor unit tests, reduced build (9 lanes)
.PHONY: test-monitor

test-monitor:
	$(RUN_COCOTB) --toplevel scv_monitor_tb --module test_monitor --test-dir dv/unit/monitor \
	  --build $(BUILD_DIR)/monitor -f rtl/common/common.f -f rtl/monitor/monitor.f \
	  --source dv/unit/monitor/scv_monitor_tb.sv --source dv/checkers/scv_monitor_checker.sv \
	  --source dv/checkers/scv_monitor_bind.sv --source dv/checkers/scv_ram_checker.sv \
	  --source dv/checkers/scv_ram_bind.sv -G LANES=9 --seed $(SEED)
	$(RUN_COCOTB) --toplevel scv_monitor_apb_tb --module test_monitor_apb --test-dir dv/unit/monitor \
	  --build $(BUILD_DIR)/monitor_apb -f rtl/common/common.f -f rtl/monitor/monitor.f -f rtl/regs/regs.f \
	  --source dv/unit/monitor/scv_monitor_apb_tb.sv --source dv/checkers/scv_monitor_checker.sv \
	  --source dv/checkers/scv_monitor_bind.sv --source dv/checkers/scv_regs_checker.sv \
	  --source dv/checkers/scv_regs_bind.sv --source dv/checkers/scv_ram_checker.sv \
	  --source dv/checkers/scv_ram_bind.sv -G LANES=9 --seed $(SEED)

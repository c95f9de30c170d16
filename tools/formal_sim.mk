# The formal properties as concurrent assertions, run by Poppy on random stimulus
POPPY ?= poppy

.PHONY: formal-sim

formal-sim:
	@mkdir -p $(BUILD_DIR)/formal/sim
	$(POPPY) sim -f dv/formal/formal_sim.f --top scv_formal_sim_tb --seed 1 \
	  --cache $(BUILD_DIR)/formal/sim > $(BUILD_DIR)/formal/sim/run.log 2>&1 \
	  || { grep -m 20 -E "ERROR|error" $(BUILD_DIR)/formal/sim/run.log; exit 1; }
	@tail -n 1 $(BUILD_DIR)/formal/sim/run.log

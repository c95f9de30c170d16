# Formal proofs, then the same properties in the simulator. Every task must pass.
.PHONY: formal formal-proofs

FORMAL_DIR := $(BUILD_DIR)/formal
SBY ?= sby

FORMAL_TASKS := \
  cpe_cell/w8 cpe_cell/w9 cpe_cell/w10 cpe_cell/w11 cpe_cell/w12 \
  elastic_buffer/lanes3 elastic_buffer/lanes5 elastic_buffer/lanes9 \
  frame_pilot/lanes9 \
  supervisor/dwell supervisor/dwell_reduced supervisor/mode_dwell \
  supervisor/lock supervisor/lock_reduced supervisor/lock_cover

formal_job = $(word 1,$(subst /, ,$(1)))
formal_task = $(word 2,$(subst /, ,$(1)))
formal_target = formal-$(call formal_job,$(1))-$(call formal_task,$(1))

# sby exits non-zero on a failed, undecided or timed-out task
define FORMAL_RULE
.PHONY: formal-$(1)-$(2)
formal-$(1)-$(2):
	@mkdir -p $(FORMAL_DIR)
	@$(SBY) -f -d $(FORMAL_DIR)/$(1)_$(2) dv/formal/scv_$(1).sby $(2) \
	  > $(FORMAL_DIR)/$(1)_$(2).log 2>&1 || { tail -n 20 $(FORMAL_DIR)/$(1)_$(2).log; exit 1; }
	@grep -h "DONE" $(FORMAL_DIR)/$(1)_$(2).log
endef

$(foreach t,$(FORMAL_TASKS),\
  $(eval $(call FORMAL_RULE,$(call formal_job,$(t)),$(call formal_task,$(t)))))

formal-proofs: $(foreach t,$(FORMAL_TASKS),$(call formal_target,$(t)))

# The simulation target lives with the simulator's own commands
formal: formal-proofs formal-sim

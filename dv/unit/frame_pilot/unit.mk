# Frame and pilot unit tests, reduced build in CI
FRAME_PILOT_RUN = python3 dv/sim/run_cocotb.py --toplevel scv_frame_pilot_tb --module test_frame_pilot \
	--test-dir dv/unit/frame_pilot -f rtl/common/common.f -f rtl/frame_pilot/frame_pilot.f \
	--source dv/unit/frame_pilot/scv_frame_pilot_tb.sv \
	--source dv/checkers/scv_frame_pilot_checker.sv --source dv/checkers/scv_frame_pilot_bind.sv

.PHONY: test-frame_pilot test-frame_pilot-full

test-frame_pilot:
	$(FRAME_PILOT_RUN) --build build/frame_pilot/reduced -G LANES=9 --seed $(SEED)

# Full build, not in CI
test-frame_pilot-full:
	$(FRAME_PILOT_RUN) --build build/frame_pilot/full -G LANES=65 --seed $(SEED)

rtl/frame_pilot/scv_frame_pilot_pkg.sv
rtl/frame_pilot/scv_frame_cordic.sv
rtl/frame_pilot/scv_frame_correlator.sv
rtl/frame_pilot/scv_frame_pilot_check.sv
rtl/frame_pilot/scv_frame_sync.sv
rtl/frame_pilot/scv_frame_doubt.sv
rtl/frame_pilot/scv_frame_mark.sv
rtl/frame_pilot/scv_frame_pilot.sv

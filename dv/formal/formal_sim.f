+incdir+dv/formal
rtl/common/scv_pkg.sv
rtl/common/scv_frame_pkg.sv
rtl/common/scv_sym_if.sv
rtl/common/scv_doubt_if.sv
rtl/common/scv_ctrl_if.sv
rtl/common/scv_reg_if.sv
rtl/common/scv_ram_1r1w.sv
rtl/cpe/scv_cpe_cell.sv
rtl/timing_recovery/scv_timing_pkg.sv
rtl/timing_recovery/scv_timing_elastic_buffer.sv
rtl/supervisor/scv_supervisor_los.sv
rtl/supervisor/scv_supervisor_saved.sv
rtl/supervisor/scv_supervisor_slip_rate.sv
rtl/supervisor/scv_supervisor.sv
rtl/frame_pilot/scv_frame_pilot_pkg.sv
rtl/frame_pilot/scv_frame_cordic.sv
rtl/frame_pilot/scv_frame_correlator.sv
rtl/frame_pilot/scv_frame_pilot_check.sv
rtl/frame_pilot/scv_frame_sync.sv
rtl/frame_pilot/scv_frame_doubt.sv
rtl/frame_pilot/scv_frame_mark.sv
rtl/frame_pilot/scv_frame_pilot.sv
dv/formal/scv_cpe_cell_checker.sv
dv/formal/scv_cpe_cell_harness.sv
dv/formal/scv_elastic_buffer_checker.sv
dv/formal/scv_elastic_buffer_bind.sv
dv/formal/scv_elastic_buffer_harness.sv
dv/formal/scv_supervisor_lock_checker.sv
dv/formal/scv_supervisor_rise_checker.sv
dv/formal/scv_supervisor_lock_bind.sv
dv/formal/scv_supervisor_harness.sv
dv/formal/scv_frame_pilot_order_checker.sv
dv/formal/scv_frame_pilot_order_bind.sv
dv/formal/scv_frame_pilot_harness.sv
dv/formal/scv_formal_sim_tb.sv

[tasks]
dwell prove
dwell_reduced prove
mode_dwell
lock prove
lock_reduced prove
lock_cover

[options]
prove: mode prove
prove: depth 3
mode_dwell: mode prove
mode_dwell: depth 3
lock_cover: mode cover
lock_cover: depth 140
lock_cover: skip 138
timeout 300
vcd_sim on

[engines]
~lock_cover: smtbmc bitwuzla
lock_cover: smtbmc yices

[script]
dwell: read_slang -D FORMAL -D SCV_FREE_STATUS -G TIMEOUT_SHIFT=0 -f supervisor.f
mode_dwell: read_slang -D FORMAL -D SCV_FREE_STATUS -G TIMEOUT_SHIFT=0 -f supervisor.f
dwell_reduced: read_slang -D FORMAL -D SCV_FREE_STATUS -G TIMEOUT_SHIFT=3 -f supervisor.f
lock: read_slang -D FORMAL -G TIMEOUT_SHIFT=0 -f supervisor.f
lock_cover: read_slang -D FORMAL -D SCV_QUIET_COVER -G TIMEOUT_SHIFT=0 -f supervisor.f
lock_reduced: read_slang -D FORMAL -G TIMEOUT_SHIFT=3 -f supervisor.f
prep -top scv_supervisor_harness
memory_map -rom-only
opt_clean
dwell: chformal -remove c:*mode_dwell_*
dwell_reduced: chformal -remove c:*mode_dwell_*
mode_dwell: chformal -assert -remove c:* c:*mode_dwell_* c:*timer_tracks_dwell %u %d

[file supervisor.f]
--top scv_supervisor_harness
scv_pkg.sv
scv_ctrl_if.sv
scv_reg_if.sv
scv_supervisor_los.sv
scv_supervisor_saved.sv
scv_supervisor_slip_rate.sv
scv_supervisor.sv
scv_supervisor_lock_checker.sv
scv_supervisor_rise_checker.sv
scv_supervisor_lock_bind.sv
scv_supervisor_harness.sv

[files]
rtl/common/scv_pkg.sv
rtl/common/scv_ctrl_if.sv
rtl/common/scv_reg_if.sv
rtl/supervisor/scv_supervisor_los.sv
rtl/supervisor/scv_supervisor_saved.sv
rtl/supervisor/scv_supervisor_slip_rate.sv
rtl/supervisor/scv_supervisor.sv
dv/formal/scv_formal_assert.svh
dv/formal/scv_supervisor_lock_checker.sv
dv/formal/scv_supervisor_rise_checker.sv
dv/formal/scv_supervisor_lock_bind.sv
dv/formal/scv_supervisor_harness.sv

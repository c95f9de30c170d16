[tasks]
lanes9

[options]
mode prove
depth 2
timeout 600
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
lanes9: read_slang -D FORMAL --blackboxed-module scv_frame_correlator --blackboxed-module scv_frame_pilot_check --blackboxed-module scv_frame_sync -G LANES=9 --top scv_frame_pilot_harness scv_pkg.sv scv_frame_pkg.sv scv_sym_if.sv scv_doubt_if.sv scv_ctrl_if.sv scv_ram_1r1w.sv scv_frame_pilot_pkg.sv scv_frame_cordic.sv scv_frame_correlator.sv scv_frame_pilot_check.sv scv_frame_sync.sv scv_frame_doubt.sv scv_frame_mark.sv scv_frame_pilot.sv scv_frame_pilot_order_checker.sv scv_frame_pilot_order_bind.sv scv_frame_pilot_harness.sv
hierarchy -top scv_frame_pilot_harness
cutpoint -blackbox
proc
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
memory_collect
memory_map
opt_clean

[files]
rtl/common/scv_pkg.sv
rtl/common/scv_frame_pkg.sv
rtl/common/scv_sym_if.sv
rtl/common/scv_doubt_if.sv
rtl/common/scv_ctrl_if.sv
rtl/common/scv_ram_1r1w.sv
rtl/frame_pilot/scv_frame_pilot_pkg.sv
rtl/frame_pilot/scv_frame_cordic.sv
rtl/frame_pilot/scv_frame_correlator.sv
rtl/frame_pilot/scv_frame_pilot_check.sv
rtl/frame_pilot/scv_frame_sync.sv
rtl/frame_pilot/scv_frame_doubt.sv
rtl/frame_pilot/scv_frame_mark.sv
rtl/frame_pilot/scv_frame_pilot.sv
dv/formal/scv_formal_assert.svh
dv/formal/scv_frame_pilot_order_checker.sv
dv/formal/scv_frame_pilot_order_bind.sv
dv/formal/scv_frame_pilot_harness.sv

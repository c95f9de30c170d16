[tasks]
lanes3
lanes5
lanes9

[options]
mode prove
depth 2
timeout 300
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
lanes3: read_slang -D FORMAL -G LANES=3 --top scv_elastic_buffer_harness scv_pkg.sv scv_timing_pkg.sv scv_timing_elastic_buffer.sv scv_elastic_buffer_checker.sv scv_elastic_buffer_bind.sv scv_elastic_buffer_harness.sv
lanes5: read_slang -D FORMAL -G LANES=5 --top scv_elastic_buffer_harness scv_pkg.sv scv_timing_pkg.sv scv_timing_elastic_buffer.sv scv_elastic_buffer_checker.sv scv_elastic_buffer_bind.sv scv_elastic_buffer_harness.sv
lanes9: read_slang -D FORMAL -G LANES=9 --top scv_elastic_buffer_harness scv_pkg.sv scv_timing_pkg.sv scv_timing_elastic_buffer.sv scv_elastic_buffer_checker.sv scv_elastic_buffer_bind.sv scv_elastic_buffer_harness.sv
prep -top scv_elastic_buffer_harness
memory_map -rom-only
opt_clean

[files]
rtl/common/scv_pkg.sv
rtl/timing_recovery/scv_timing_pkg.sv
rtl/timing_recovery/scv_timing_elastic_buffer.sv
dv/formal/scv_formal_assert.svh
dv/formal/scv_elastic_buffer_checker.sv
dv/formal/scv_elastic_buffer_bind.sv
dv/formal/scv_elastic_buffer_harness.sv

rtl/timing_recovery/scv_timing_pkg.sv
rtl/timing_recovery/scv_timing_nco.sv
rtl/timing_recovery/scv_timing_farrow.sv
rtl/timing_recovery/scv_timing_ted.sv
rtl/timing_recovery/scv_timing_loop.sv
rtl/timing_recovery/scv_timing_elastic_buffer.sv
rtl/timing_recovery/scv_timing_recovery.sv

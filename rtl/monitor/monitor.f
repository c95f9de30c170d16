rtl/monitor/scv_monitor_noise.sv
rtl/monitor/scv_monitor.sv

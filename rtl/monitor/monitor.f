rtl/monitor/scv_monitor_noise.sv
rtl/monitor/scv_monitor_snr.sv
rtl/monitor/scv_monitor_histogram.sv
rtl/monitor/scv_monitor_log.sv
rtl/monitor/scv_monitor.sv

rtl/freq_est/scv_freq_table_pkg.sv
rtl/freq_est/scv_freq_pkg.sv
rtl/freq_est/scv_freq_derotator.sv
rtl/freq_est/scv_freq_detector.sv
rtl/freq_est/scv_freq_loop.sv
rtl/freq_est/scv_freq_rate.sv
rtl/freq_est/scv_freq_coarse.sv
rtl/freq_est/scv_freq_fft_stage.sv
rtl/freq_est/scv_freq_fft.sv
rtl/freq_est/scv_freq_warm.sv
rtl/freq_est/scv_freq_est.sv

// Attach the amplitude bound to every noise estimator
bind scv_monitor_noise scv_monitor_noise_bound_checker #(
    .MON_LANES(MON_LANES),
    .WINDOW_LOG2(WINDOW_LOG2),
    .SUM_W(SUM_W),
    .MEAN_W(MEAN_W)
) u_bound_checker (
    .clk(clk),
    .rst_n(rst_n),
    .block_count(block_count),
    .sum_amplitude(sum_amplitude),
    .variance_valid(variance_valid),
    .variance_mean(variance_mean)
);

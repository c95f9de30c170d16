// Cover points of the frequency loop
bind scv_freq_loop scv_freq_est_cover u_freq_est_cover (
    .clk(clk),
    .rst_n(rst_n),
    .locked(freq_locked),
    .offset(freq_offset),
    .rate(rate_register)
);

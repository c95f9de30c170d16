// Cover points of the equalizer's detectors
bind scv_pol_demux_detect scv_pol_demux_cover u_pol_demux_cover (
    .clk(clk),
    .rst_n(rst_n),
    .verdict(verdict),
    .false_lock_window(false_lock_window),
    .singular_window(singular_window),
    .false_lock(false_lock),
    .singular(singular)
);

// Cover points of the monitor
bind scv_monitor scv_monitor_cover u_monitor_cover (
    .clk(clk),
    .rst_n(rst_n),
    .update(update_valid),
    .hist_read(request_read && hist_area),
    .sweep(sweep_active),
    .window_refused(registers.window_err),
    .clip_overflow(clip_overflow),
    .fade_overflow(fade_overflow),
    .jones_capture(registers.jones_capture),
    .fade_entry(u_fade_log.accept),
    .clip_entry(u_clip_log.accept)
);

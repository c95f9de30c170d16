// Cover points of the frame and pilot unit
bind scv_frame_pilot scv_frame_pilot_cover u_frame_pilot_cover (
    .clk(clk),
    .rst_n(rst_n),
    .locked(locked),
    .slip_event(control.slip_event),
    .lock_lost(control.lock_lost),
    .pilot_error(|control.pilot_error),
    .suspect(|table_suspect),
    .realign(realign)
);

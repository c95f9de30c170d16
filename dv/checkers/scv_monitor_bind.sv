// Attach the monitor checker
bind scv_monitor scv_monitor_checker u_monitor_checker (
    .clk(clk),
    .rst_n(rst_n),
    .window_req(registers.window_req),
    .window_ack(registers.window_ack),
    .window_err(window_err),
    .datapath_ready(datapath_ready),
    .sup_event(control.sup_event),
    .slip_event(control.slip_event),
    .clip_event(control.clip_event),
    .event_pulse(event_pulse)
);

// Cover points of every register block
bind scv_regs scv_regs_cover u_regs_cover (
    .clk(clk),
    .preset_n(preset_n),
    .error_unmapped(access && !in_window && !mapped),
    .error_window_in_reset(access && in_window && !rst_n),
    .error_window_not_ready(access && in_window && rst_n && !registers.datapath_ready),
    .error_window_strobes(access && in_window && rst_n && registers.datapath_ready && pwrite && pstrb != 4'hF),
    .error_commit_in_reset(access && commit_refused),
    .error_window_refused(state == APB_WAIT && rst_n && registers.window_err),
    .error_no_answer(state == APB_WAIT && rst_n && !registers.window_ack && !registers.window_err),
    .error_reset_in_flight(state == APB_WAIT && !rst_n),
    .reserved_access(access && !in_window && offset >= 16'h0120 && offset < 16'h01C0),
    .cause_masked(|(irq_status & ~irq_enable) && !irq),
    .irq(irq),
    .status_clear(|irq_clear)
);

// Attach the register checker to every register block
bind scv_regs scv_regs_checker u_regs_checker (
    .clk(clk),
    .preset_n(preset_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .event_pulse(registers.event_pulse),
    .window_req(window_req),
    .window_done(window_done),
    .commit(commit),
    .hist_clear(hist_clear),
    .jones_capture(jones_capture)
);

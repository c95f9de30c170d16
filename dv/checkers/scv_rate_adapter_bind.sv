// Checker binding for every scv_rate_adapter instance
bind scv_rate_adapter scv_rate_adapter_checker #(
    .ADC_PAR(ADC_PAR),
    .RATE_LATENCY(RATE_LATENCY)
) u_rate_adapter_checker (
    .clk(clk),
    .rst_n(rst_n),
    .full_rate(full_rate),
    .rate_change(u_flush.rate_change),
    .flushing(flushing),
    .block_valid(block_valid),
    .block_sat(block_sat),
    .out_valid(out.valid),
    .out_sat(out.sat),
    .out_low_power(out.low_power),
    .power_valid(control.power_valid),
    .power(control.power),
    .los_threshold(control.ctrl.los_threshold),
    .hold(control.ctrl.hold),
    .cold_start(control.ctrl.cold_start),
    .warm_start(control.ctrl.warm_start),
    .agc_gain(control.agc_gain),
    .agc_settled(control.agc_settled)
);

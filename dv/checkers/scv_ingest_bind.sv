// Checker binding for every scv_ingest instance
bind scv_ingest scv_ingest_checker #(
    .ADC_PAR(ADC_PAR)
) u_ingest_checker (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(adc_valid),
    .adc_data(adc_data),
    .skew_int(control.cfg.skew_int),
    .skew_frac(control.cfg.skew_frac),
    .out_valid(out.valid),
    .out_sat(out.sat),
    .out_low_power(out.low_power),
    .clip_count(control.clip_count),
    .clip_event(control.clip_event)
);

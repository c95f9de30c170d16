// Cover points at the ports of the top
bind scv_top scv_top_cover #(
    .COLD_BOUND(32768 * 128 / ADC_PAR)
) u_top_cover (
    .clk(clk),
    .rst_n(rst_n),
    .preset_n(preset_n),
    .adc_valid(adc_valid),
    .out_valid(out_x_valid || out_y_valid),
    .frame_start_x(out_x_valid && out_x_frame_start),
    .frame_start_y(out_y_valid && out_y_frame_start),
    .psel(psel),
    .fade_detect(fade_detect)
);

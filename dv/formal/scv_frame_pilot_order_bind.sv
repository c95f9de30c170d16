// Attach the order checker to the frame unit
bind scv_frame_pilot scv_frame_pilot_order_checker #(
    .LANES(LANES),
    .DELAY(DELAY),
    .SLOT_W(SYMBOL_W)
) u_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in.valid),
    .in_data(in.data),
    .valid_0(valid_0),
    .data_0(data_0),
    .write_addr(write_addr),
    .fill(fill),
    .line(u_delay.g_flops.mem),
    .read_valid(read_valid),
    .read_word(read_word),
    .valid_1(u_mark.valid_1),
    .data_1(u_mark.data_1),
    .out_valid(out.valid),
    .out_data(out.data)
);

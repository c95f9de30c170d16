// Attach the order checker to every elastic buffer
bind scv_timing_elastic_buffer scv_elastic_buffer_checker #(
    .LANES(LANES)
) u_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .block_valid(block_valid),
    .block_count(block_count),
    .block_symbol(block_symbol),
    .carry(carry),
    .out_valid(out_valid),
    .out_tag(out_tag),
    .next_tag(tag),
    .out_symbol(out_symbol),
    .fill(fill)
);

// Checker binding of the demapper packing
bind scv_demapper_pack scv_demapper_checker #(
    .LANES(LANES),
    .OUT_LANES(OUT_LANES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_count(in_count),
    .fill(fill),
    .joined_fill(joined_fill),
    .ends_frame(ends_frame),
    .first_at_zero(!compact[0].first || fill == '0 || (ends_frame && taken == fill)),
    .first_in_block(in_valid && |(in_first & in_payload) || (in_valid && first_pending && |in_payload)),
    .out_valid(out_valid),
    .out_frame_start(out_frame_start),
    .out_erasure(out_erasure),
    .out_llr(out_llr)
);

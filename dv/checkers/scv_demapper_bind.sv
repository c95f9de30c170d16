// Checker binding of the demapper packing
bind scv_demapper_pack scv_demapper_checker #(
    .LANES(LANES),
    .OUT_LANES(OUT_LANES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rank_valid(rank_valid),
    .rank_payload(rank_payload),
    .rank_first(rank_first),
    .rank_last(rank_last),
    .rank_lane(rank_lane),
    .tail(tail),
    .span_padded(span_padded),
    .first_next(first_next),
    .out_valid(out_valid),
    .out_frame_start(out_frame_start),
    .out_erasure(out_erasure),
    .out_llr(out_llr)
);

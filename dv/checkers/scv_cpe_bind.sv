// Checker of the carrier-phase estimator
bind scv_cpe scv_cpe_checker #(
    .LANES(LANES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in.valid),
    .in_tag(in.tag),
    .out_valid(out.valid),
    .out_tag(out.tag),
    .out_flags(out.flags),
    .err_block_valid(dd_err.valid),
    .err_tag(dd_err.tag),
    .err_valid(dd_err.err_valid)
);

// Checker of the polarization demultiplexer
bind scv_pol_demux scv_pol_demux_checker #(
    .LANES(LANES),
    .GRAD_LANES(GRAD_LANES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in.valid),
    .in_tag(in.tag),
    .out_valid(fir_valid),
    .out_tag(fir_tag),
    .factor_code(factor_code),
    .pair_valid(pair_valid),
    .pair_dd(pair_dd),
    .pair_meta(pair_meta),
    .pair_src_tag(pair_src_tag),
    .pair_src_lane(pair_src_lane),
    .tap_update(tap_update),
    .update_cma(u_update.delta_cma),
    .long_taps(long_taps),
    .restart(restart),
    .hold(control.ctrl.hold),
    .verdict(u_detect.verdict),
    .singular_flag(singular),
    .false_lock_flag(false_lock),
    .eq_singular(control.eq_singular),
    .eq_false_lock(control.eq_false_lock),
    .cma_converged(control.cma_converged)
);

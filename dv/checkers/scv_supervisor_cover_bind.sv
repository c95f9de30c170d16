// Cover points of the link supervisor
bind scv_supervisor scv_supervisor_cover u_supervisor_cover (
    .clk(clk),
    .rst_n(rst_n),
    .commit(registers.commit),
    .pending(pending),
    .apply(apply),
    .frame_locked(control.frame_locked),
    .frame_boundary(control.frame_boundary),
    .new_mode_requested(registers.shadow.rate != active.rate || registers.shadow.modulation != active.modulation),
    .mode_change(mode_change),
    .fade(fade),
    .warm_start(ctrl.warm_start),
    .reseed(ctrl.eq_reseed),
    .rate(active.rate),
    .modulation(active.modulation),
    .diff_decode(active.diff_decode),
    .clipped_block(control.power_valid && control.power_sat),
    .low_block(control.power_valid && !control.power_sat && control.power < u_los.threshold),
    .loss(loss),
    .power_valid(control.power_valid),
    .power(control.power),
    .threshold(u_los.threshold)
);

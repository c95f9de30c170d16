// Cover points of the phase estimator
bind scv_cpe_tree scv_cpe_tree_cover #(
    .LANES(LANES),
    .LEAVES(LEAVES),
    .LEAF_W(LEAF_W)
) u_tree_cover (
    .clk(clk),
    .leaf(leaf),
    .leaf_valid(leaf_valid),
    .final_valid(final_valid),
    .supported(left_supported_q | right_supported_q)
);

bind scv_cpe_unwrap scv_cpe_unwrap_cover u_unwrap_cover (
    .clk(clk),
    .rst_n(rst_n),
    .block_valid(stage_valid[0]),
    .jump_at_edge(jump[0][0] != 2'd0 || jump[1][0] != 2'd0),
    .wide_step_at_edge(wide_step[0][0] || wide_step[1][0])
);

bind scv_cpe_hold scv_cpe_hold_cover u_hold_cover (
    .clk(clk),
    .rst_n(rst_n),
    .block_valid(in_valid),
    .held_at_edge((!estimate_clean[0][0] && carry_valid[0])
        || (!estimate_clean[1][0] && carry_valid[1])),
    .held_before_reliable(|(~estimate_clean & ~held_valid))
);

bind scv_cpe_lean scv_cpe_lean_cover u_lean_cover (
    .clk(clk),
    .rst_n(rst_n),
    .block_valid(valid_run),
    .run_from_previous_block(|previous_rise || |previous_fall),
    .limit_at_floor(limit_now[0] == FLOORS[0] || limit_now[1] == FLOORS[1] || limit_now[2] == FLOORS[2]
        || limit_now[3] == FLOORS[3])
);

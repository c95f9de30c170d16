// Checker binding of the frame unit
bind scv_frame_pilot scv_frame_pilot_checker #(
    .LANES(LANES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid_0(valid_0),
    .filled(filled),
    .read_valid(read_valid),
    .read_block(read_block),
    .block_0(block_0),
    .out_valid(out.valid),
    .out_flags(out.flags),
    .lock_lost(control.lock_lost),
    .pilot_event(control.pilot_event),
    .pilot_error(control.pilot_error),
    .pilot_count(control.pilot_count),
    .pilot_error_count(control.pilot_error_count),
    .locked(locked),
    .table_disagree(table_disagree),
    .table_weak(table_weak),
    .table_offset(table_offset),
    .table_doubt(table_doubt),
    .table_first(table_first),
    .table_last(table_last)
);

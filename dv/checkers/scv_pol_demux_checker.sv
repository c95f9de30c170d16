// Assertions on the polarization demultiplexer
module scv_pol_demux_checker
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
#(
    parameter int LANES = 65,
    parameter int GRAD_LANES = 8,
    localparam int LANE_W = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic capture_valid,
    input logic [POLS-1:0][HIST_SYMBOLS+LANES-1:0] ext_sat,
    input logic [POLS-1:0][OLDER_SYMBOLS-1:0] older_sat,
    input scv_flags_t [POLS-1:0][LANES-1:0] capture_flags,
    input scv_flags_t [POLS-1:0][LANES-1:0] out_flags,
    input logic out_valid,
    input logic [TAG_W-1:0] out_tag,
    input logic [1:0] factor_code,
    input logic pair_valid,
    input logic pair_dd,
    input scv_pd_meta_t pair_meta,
    input logic [GRAD_LANES-1:0][TAG_W-1:0] pair_src_tag,
    input logic [GRAD_LANES-1:0][LANE_W-1:0] pair_src_lane,
    input logic tap_update,
    input logic update_cma,
    input logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][LONG_W-1:0] long_taps,
    input logic restart,
    input logic hold,
    input logic verdict,
    input logic singular_flag,
    input logic false_lock_flag,
    input logic eq_singular,
    input logic eq_false_lock,
    input logic cma_converged,
    input logic bpsk,
    input logic gate_open,
    input logic issue_late,
    input logic read_early,
    input logic read_late,
    input logic pair_late
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam int XX = 0;
  localparam int XY = 1;
  localparam int YX = 2;
  localparam int YY = 3;
  localparam int MIN_FLAG_CYCLES = 2 * WINDOW_PERIODS * PERIOD;

  // Fixed latency and tag
  property p_latency;
    @(posedge clk) disable iff (!armed || !rst_n) in_valid |-> ##PD_LAT out_valid;
  endproperty
  a_latency :
  assert property (p_latency);

  a_no_early_output :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) out_valid |-> $past(in_valid, PD_LAT));

  a_tag :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) out_valid |-> out_tag == $past(
      in_tag, PD_LAT
  ));

  // Saturation flags from the main taps of both polarizations, burst over the reach (three symbols
  // back, two ahead) of a symbol clipped on one polarization with the other clipped on it or a
  // neighbour. The symbol after the newest one has not arrived and counts as clipped.
  localparam int PADDED = OLDER_SYMBOLS + HIST_SYMBOLS + LANES + 1;
  logic [POLS-1:0][PADDED-1:0] padded_sat;
  logic [PADDED-3:0] burst_symbol;

  for (genvar p = 0; p < POLS; p++) begin : g_padded
    assign padded_sat[p] = {1'b1, ext_sat[p], older_sat[p]};
  end

  for (genvar s = 0; s < PADDED - 2; s++) begin : g_burst_symbol
    assign burst_symbol[s] = (padded_sat[POL_X][s+1] && |padded_sat[POL_Y][s+:3])
        || (padded_sat[POL_Y][s+1] && |padded_sat[POL_X][s+:3]);
  end

  for (genvar j = 0; j < LANES; j++) begin : g_sat_lane
    logic main_sat;
    logic burst_in_reach;
    assign main_sat = ext_sat[POL_X][j+1] || ext_sat[POL_X][j+2] || ext_sat[POL_Y][j+1] ||
        ext_sat[POL_Y][j+2];
    assign burst_in_reach = |burst_symbol[j+:REACH_SYMBOLS];

    a_sat_rule :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
                     capture_valid |-> capture_flags[POL_X][j].sat == main_sat &&
                     capture_flags[POL_Y][j].sat == capture_flags[POL_X][j].sat);

    a_burst_rule :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
                     capture_valid |-> capture_flags[POL_X][j].burst == burst_in_reach &&
                     capture_flags[POL_Y][j].burst == capture_flags[POL_X][j].burst);

    a_sat_carried :
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
                     out_valid |-> out_flags[POL_X][j].sat == $past(capture_flags[POL_X][j].sat, PD_LAT - 1) &&
                     out_flags[POL_Y][j].sat == $past(capture_flags[POL_Y][j].sat, PD_LAT - 1) &&
                     out_flags[POL_X][j].burst == $past(capture_flags[POL_X][j].burst, PD_LAT - 1) &&
                     out_flags[POL_Y][j].burst == $past(capture_flags[POL_Y][j].burst, PD_LAT - 1));
  end

  // Cadence of the /2 and /4 modes. A rate change comes with a cold start, and blocks of the old
  // rate still arrive for a while after it, so the cadence is not checked for RATE_SETTLE cycles
  // after the factor changes.
  localparam int RATE_SETTLE = 256;
  logic [1:0] factor_previous;
  logic [$clog2(RATE_SETTLE)-1:0] settle_count;
  logic settling;

  always_ff @(posedge clk) begin
    factor_previous <= factor_code;
    if (!rst_n) begin
      settle_count <= '0;
    end else if (factor_code != factor_previous) begin
      settle_count <= '1;
    end else if (settle_count != '0) begin
      settle_count <= settle_count - 1'b1;
    end
  end

  assign settling = settle_count != '0 || factor_code != factor_previous;

  a_cadence_half :
  assert property (@(posedge clk) disable iff (!armed || !rst_n || settling)
                   in_valid && factor_code == 2'd1 |=> !in_valid);
  a_cadence_quarter :
  assert property (@(posedge clk) disable iff (!armed || !rst_n || settling)
                   in_valid && factor_code == 2'd2 |=> !in_valid [* 3]);

  // Every DD error is paired with the window of its own symbol
  logic [GRAD_LANES-1:0] pair_ok;
  logic [GRAD_LANES-1:0] pair_tail;
  for (genvar k = 0; k < GRAD_LANES; k++) begin : g_pair
    int factor;
    int window_lane;
    int error_lane;
    logic [TAG_W-1:0] error_tag;
    always_comb begin
      factor = (pair_meta.factor_code == 2'd2) ? 4 : (pair_meta.factor_code == 2'd1) ? 2 : 1;
      window_lane = ((int'(pair_meta.group) * GRAD_LANES + k) * LANES) / (factor * GRAD_LANES);
      if (int'(pair_src_lane[k]) >= CPE_LAG) begin
        error_lane = int'(pair_src_lane[k]) - CPE_LAG;
        error_tag  = pair_src_tag[k];
      end else begin
        error_lane = LANES - CPE_LAG + int'(pair_src_lane[k]);
        error_tag  = pair_src_tag[k] - 1'b1;
      end
      pair_ok[k]   = (pair_meta.tag == error_tag) && (window_lane == error_lane);
      pair_tail[k] = int'(pair_src_lane[k]) < CPE_LAG;
    end
  end

  a_pairing :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) pair_valid && pair_dd |-> &pair_ok);

  c_pair_tail :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) pair_valid && pair_dd && |pair_tail);
  c_pair_head :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) pair_valid && pair_dd && !(&pair_tail));

  // After a CMA update the Y row is the time-reversed conjugate orthogonal complement of X
  function automatic logic [LONG_W-1:0] negate(input logic [LONG_W-1:0] value);
    return (value == {1'b1, {(LONG_W - 1) {1'b0}}}) ? {1'b0, {(LONG_W - 1) {1'b1}}} : -value;
  endfunction

  logic constrained;
  always_comb begin
    constrained = 1'b1;
    for (int i = 0; i < TAPS; i++) begin
      constrained &= long_taps[YX][i][RE] == negate(long_taps[XY][TAPS-1-i][RE]);
      constrained &= long_taps[YX][i][IM] == long_taps[XY][TAPS-1-i][IM];
      constrained &= long_taps[YY][i][RE] == long_taps[XX][TAPS-1-i][RE];
      constrained &= long_taps[YY][i][IM] == negate(long_taps[XX][TAPS-1-i][IM]);
    end
  end

  a_cma_constraint :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) tap_update && $past(
      update_cma
  ) |-> constrained);

  // Hold freezes the long taps
  a_hold_freezes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) hold && !restart |=> $stable(long_taps));

  // Detector flags rise only on a verdict and fall only with a restart
  a_flags_cleared :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) restart |=> !singular_flag && !false_lock_flag);
  a_singular_sticky :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) singular_flag && !restart |=> singular_flag);
  a_false_lock_sticky :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
                   false_lock_flag && !restart |=> false_lock_flag);
  a_singular_on_verdict :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !singular_flag ##1 singular_flag |-> $past(
      verdict
  ));
  a_false_lock_on_verdict :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
                   !false_lock_flag ##1 false_lock_flag |-> $past(
      verdict
  ));

  // One fault gives one re-seed: status is low from the cycle after the pulse, and no flag can
  // come back before two new windows have been judged
  a_status_low_on_restart :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
                   restart |=> !eq_singular && !eq_false_lock && !cma_converged);
  a_no_early_flag :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
                   restart |=> (!singular_flag && !false_lock_flag) [* MIN_FLAG_CYCLES]);

  // DP-BPSK: the gate holds cma_converged, a late CMA read comes BPSK_DELAY cycles after an early
  // one would, and it never meets an early read
  a_bpsk_gate :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) cma_converged |-> $past(!bpsk || gate_open));
  a_late_read :
  assert property (@(posedge clk) disable iff (!armed || !rst_n || restart) read_late |-> $past(
      issue_late, ISSUE_TO_READ + BPSK_DELAY
  ) && !read_early);
  a_late_pair :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) pair_late |-> pair_valid && !pair_dd);

  c_late_pair :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) pair_late);
  c_bpsk_converged :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) $rose(cma_converged) && bpsk);

  c_singular :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) $rose(eq_singular));
  c_false_lock :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) $rose(eq_false_lock));

  a_known :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !$isunknown(
      {out_valid, cma_converged, eq_singular, eq_false_lock}
  ));

endmodule

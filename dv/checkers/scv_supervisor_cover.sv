// Cover points of the link supervisor
module scv_supervisor_cover
  import scv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic pending,
    input logic apply,
    input logic frame_locked,
    input logic frame_boundary,
    input logic new_mode_requested,
    input logic mode_change,
    input logic fade,
    input logic warm_start,
    input logic reseed,
    input scv_rate_e rate,
    input scv_mod_e modulation,
    input logic diff_decode,
    input logic clipped_block,
    input logic low_block,
    input logic loss,
    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic [POWER_W-1:0] threshold
);

  // Armed by the first edge in reset, because $past reads random history before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!armed || !rst_n);

  // Commits
  commit_without_lock: cover property (commit && !frame_locked);
  commit_mid_frame: cover property (commit && frame_locked && !frame_boundary);
  mode_change_requested_mid_frame: cover property (commit && frame_locked && !frame_boundary && new_mode_requested);
  commit_meets_frame_boundary: cover property (commit && frame_locked && frame_boundary);
  commit_meets_apply: cover property (commit && apply);
  commit_replaces_pending: cover property (commit && pending && !apply);
  commit_during_fade: cover property (commit && fade);
  mode_change_at_boundary: cover property (mode_change);

  // Fades and recovery
  fade_declared: cover property (fade && !$past(fade));
  fade_ends_warm: cover property (warm_start);
  equalizer_reseed: cover property (reseed);

  // Full-scale burst ahead of a dip
  clipped_burst_before_dip: cover property (clipped_block ##[1:32] low_block);

  // Full-scale burst on the return from a declared fade, as the first block back at the threshold
  // the fade was declared against. We do not look for it in the fade state, because noise in a deep
  // fade can meet the return rule and end that state long before the signal comes back.
  logic returning;
  logic [POWER_W-1:0] fade_threshold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returning <= 1'b0;
      fade_threshold <= '0;
    end else if (loss) begin
      returning <= 1'b1;
      fade_threshold <= threshold;
    end else if (power_valid && power >= fade_threshold) begin
      returning <= 1'b0;
    end
  end

  clipped_burst_on_return: cover property (returning && clipped_block && power >= fade_threshold);

  // A warm attempt with no fade declared since the last one, as after a short fade
  logic fade_since_warm;

  always_ff @(posedge clk) begin
    if (!rst_n || warm_start) begin
      fade_since_warm <= 1'b0;
    end else if (fade) begin
      fade_since_warm <= 1'b1;
    end
  end

  warm_attempt_without_fade: cover property (warm_start && !fade_since_warm);

  // Datapath reset in the slower modes, outside the reset's own disable
  reset_at_half_rate_differential: cover property (disable iff (1'b0)
      $past(rst_n) && !rst_n && rate == RATE_HALF && diff_decode);
  reset_at_quarter_rate_bpsk: cover property (disable iff (1'b0)
      $past(rst_n) && !rst_n && rate == RATE_QUARTER && modulation == MOD_BPSK);

endmodule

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
    input logic low_block
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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

  // Full-scale burst ahead of a dip, and on the return from a declared fade
  clipped_burst_before_dip: cover property (clipped_block ##[1:32] low_block);
  clipped_burst_on_return: cover property (fade ##[1:32] clipped_block);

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

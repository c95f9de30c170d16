// Assertions on the block stream and loop registers of scv_freq_est
module scv_freq_est_checker
  import scv_pkg::*;
  import scv_freq_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input scv_flags_t [POLS-1:0][LANES-1:0] in_flags,
    input logic out_valid,
    input logic [TAG_W-1:0] out_tag,
    input scv_flags_t [POLS-1:0][LANES-1:0] out_flags,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] out_phase,
    input logic [POLS-1:0][LANES-1:0][1:0] out_decision,

    input logic freq_run,
    input logic hold,
    input logic cold_start,
    input logic load,
    input logic warm_start,
    input logic warm_load,
    input logic fft_start,
    input logic eq_reseed,
    input logic searching,
    input logic [LOOP_W-1:0] frequency,
    input logic [RATE_W-1:0] doppler,
    input logic freq_locked,
    input logic fft_done,

    input logic [COARSE_WINDOW_W-1:0] window_count,
    input logic window_done,
    input logic angle_ready,
    input logic [FREQ_W-1:0] coarse_freq,

    input logic rate_sample_valid,
    input logic rate_slope_valid,
    input logic [DOPPLER_WINDOW_MAX-1:0] rate_count,
    input logic [FREQ_W-1:0] doppler_rate
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Edges since reset, so that $past only reaches inputs taken after reset
  logic [3:0] since_reset;
  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != '1) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign settled = since_reset >= 4'(FE_LAT);

  // Block stream
  valid_latency :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) settled |-> out_valid == $past(
      in_valid, FE_LAT
  ));

  tag_passes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) settled && out_valid |-> out_tag == $past(
      in_tag, FE_LAT
  ));

  flags_pass :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) settled && out_valid |-> out_flags == $past(
      in_flags, FE_LAT
  ));

  phase_shared :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) out_valid |-> out_phase[POL_X] == out_phase[POL_Y]);

  decision_zero :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) out_decision == '0);

  // FFT search
  fft_done_after_load :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) settled |-> fft_done == $past(load));

  fft_done_pulse :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) fft_done |=> !fft_done);

  load_only_unheld :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) load |-> !hold && !cold_start && !warm_start && !fft_start);

  abort_stops_search :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) hold || cold_start || warm_start || eq_reseed |=> !searching);

  start_begins_search :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      fft_start && !hold && !cold_start && !warm_start && !eq_reseed |=> searching);

  load_seeds_loop :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      load && !warm_load |=> frequency[LOOP_W-FREQ_W-1:0] == '0);

  // Loop registers
  hold_freezes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      hold && !cold_start && !load && !warm_load |=> frequency == $past(
      frequency
  ) && doppler == $past(
      doppler
  ));

  stopped_freezes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !freq_run && !cold_start && !load && !warm_load |=> frequency == $past(
      frequency
  ) && !freq_locked);

  cold_start_clears :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      cold_start |=> frequency == '0 && doppler == '0 && !freq_locked);

  warm_start_unlocks :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) warm_start |=> !freq_locked);

  // Coarse estimate
  window_paused :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      hold && !cold_start |=> window_count == $past(
      window_count
  ) && !window_done);

  window_closes :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !hold && !cold_start && window_count == '1 |=> window_done && window_count == '0);

  coarse_steady :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !cold_start && !angle_ready |=> coarse_freq == $past(
      coarse_freq
  ));

  coarse_cleared :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) cold_start |=> coarse_freq == '0);

  // Doppler-rate readout
  rate_untracked :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !freq_run || hold || !freq_locked || cold_start || warm_start || load || warm_load |=> !rate_sample_valid
      && rate_count == '0);

  rate_steady :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !cold_start && !rate_slope_valid |=> doppler_rate == $past(
      doppler_rate
  ));

  rate_cleared :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) cold_start |=> doppler_rate == '0);

  // Cover points
  locked_seen :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) $rose(freq_locked));

  coarse_updated :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) angle_ready && !cold_start);

  window_during_hold :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) hold && window_count != '0);

  hold_while_locked :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) hold && freq_locked);

  search_done :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) fft_done);

  search_restarted :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) fft_start && searching && !hold);

  search_abandoned :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) hold && searching);

  warm_loaded :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) warm_load);

  rate_published :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) rate_slope_valid && !cold_start);

  rate_held_in_hold :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) hold && doppler_rate != '0);

endmodule

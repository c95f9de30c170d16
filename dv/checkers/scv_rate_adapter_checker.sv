// Assertions on the rate adapter's valid timing, block cadence, flags, power and gain control
module scv_rate_adapter_checker
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 128,
    parameter int RATE_LATENCY = 13
) (
    input logic clk,
    input logic rst_n,
    input logic full_rate,
    input logic rate_change,
    input logic flushing,
    input logic block_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] block_sat,
    input logic out_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat,
    input logic [ADC_PAR-1:0] out_low_power,
    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic [POWER_W-1:0] los_threshold,
    input logic hold,
    input logic cold_start,
    input logic warm_start,
    input logic [15:0] agc_gain,
    input logic agc_settled
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam logic [15:0] GAIN_MIN = 16'd256;
  localparam logic [15:0] GAIN_MAX = 16'd64128;

  // Block history over the latency
  logic [RATE_LATENCY-1:0] valid_history;
  logic [RATE_LATENCY-1:0][ADC_LANES-1:0][ADC_PAR-1:0] sat_history;

  always_ff @(posedge clk) begin
    valid_history <= {valid_history[RATE_LATENCY-2:0], block_valid && rst_n};
    sat_history   <= {sat_history[RATE_LATENCY-2:0], block_sat};
  end

  // Fixed latency, nothing valid in or right after reset. The drop acts a cycle ahead of the
  // output registers.
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      block_valid |-> ##RATE_LATENCY (out_valid || $past(flushing)))
  else $error("rate_adapter: accepted block did not leave after the fixed latency");

  assert property (@(posedge clk) disable iff (!armed || !rst_n) out_valid |-> valid_history[RATE_LATENCY-1])
  else $error("rate_adapter: output valid without an accepted block");

  // Nothing leaves in the RATE_LATENCY cycles after a rate change
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      rate_change |=> (!out_valid && !power_valid) [* RATE_LATENCY])
  else $error("rate_adapter: a block in flight across a rate change left");

  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !out_valid && !power_valid)
  else $error("rate_adapter: valid after a reset cycle");

  // Decimated blocks never in consecutive cycles
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      block_valid && !full_rate |=> !block_valid || full_rate)
  else $error("rate_adapter: decimated blocks in consecutive cycles");

  // Power and flags leave with their block
  assert property (@(posedge clk) disable iff (!armed || !rst_n) power_valid == out_valid)
  else $error("rate_adapter: power_valid not aligned with its block");

  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      out_valid |-> out_sat == sat_history[RATE_LATENCY-1])
  else $error("rate_adapter: saturation flag changed on its way through");

  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      out_low_power == '0 || (out_valid && (&out_low_power)))
  else $error("rate_adapter: low-power flag not uniform over a valid block");

  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      out_valid |-> out_low_power[0] == (power < $past(
      los_threshold, 2
  )))
  else $error("rate_adapter: low-power flag disagrees with the block power");

  // Gain control
  assert property (@(posedge clk) disable iff (!armed || !rst_n) agc_gain >= GAIN_MIN && agc_gain <= GAIN_MAX)
  else $error("rate_adapter: gain out of range");

  // The gain register follows the accumulator a cycle late, and the accumulator follows the
  // controls a cycle late. So a reset in either of the two cycles before may move the gain.
  assert property (@(posedge clk) disable iff (!armed || !rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      hold, 2
  ) && !$past(
      cold_start, 2
  ) && !$past(
      warm_start, 2
  ) |-> $stable(
      agc_gain
  ))
  else $error("rate_adapter: gain moved on hold");

  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> agc_gain == 16'd4096)
  else $error("rate_adapter: reset did not return the gain to one");

  assert property (@(posedge clk) disable iff (!armed || !rst_n) cold_start |=> !agc_settled)
  else $error("rate_adapter: settled right after a cold start");

  assert property (@(posedge clk) disable iff (!armed || !rst_n) warm_start |=> !agc_settled)
  else $error("rate_adapter: settled right after a warm start");

  assert property (@(posedge clk) disable iff (!armed || !rst_n) cold_start |=> ##1 agc_gain == 16'd4096)
  else $error("rate_adapter: cold start did not return the gain to one");

endmodule

// Cover points of the frequency loop
module scv_freq_est_cover
  import scv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic locked,
    input logic signed [FREQ_W-1:0] offset,
    input logic signed [FREQ_W-1:0] rate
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

  // 2.4 GHz and 10 MHz in freq_offset LSB (1.84 kHz), and 54 MHz/s in doppler_rate LSB (13.4 MHz/s)
  localparam logic signed [FREQ_W-1:0] OFFSET_EDGE = 24'sd1_302_000;
  localparam logic signed [FREQ_W-1:0] OFFSET_NEAR_ZERO = 24'sd5_430;
  localparam logic signed [FREQ_W-1:0] RATE_RAMP = 24'sd4;

  lock_at_lower_offset_edge: cover property (locked && offset <= -OFFSET_EDGE);
  lock_at_upper_offset_edge: cover property (locked && offset >= OFFSET_EDGE);
  lock_near_zero_offset: cover property (locked && offset < OFFSET_NEAR_ZERO && offset > -OFFSET_NEAR_ZERO);
  doppler_ramp_tracked: cover property (locked && (rate >= RATE_RAMP || rate <= -RATE_RAMP));

endmodule

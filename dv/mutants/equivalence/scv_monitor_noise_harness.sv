// Noise estimator with free inputs, starting in reset
module scv_monitor_noise_harness
  import scv_pkg::*;
#(
    parameter int MON_LANES   = 4,
    parameter int WINDOW_LOG2 = 8
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic skip,
    input logic bpsk,
    input logic [MON_LANES-1:0][IQ-1:0][SYM_W-1:0] data,
    input logic [MON_LANES-1:0][PHASE_W-1:0] phase
);

  logic started = 1'b0;
  logic [15:0] noise_var;
  logic [15:0] signal_amplitude;
  logic [7:0] llr_scale;

  always_ff @(posedge clk) started <= 1'b1;

  reset_first :
  assume property (@(posedge clk) started || !rst_n);

  scv_monitor_noise #(
      .MON_LANES  (MON_LANES),
      .WINDOW_LOG2(WINDOW_LOG2)
  ) u_noise (
      .clk(clk),
      .rst_n(rst_n),
      .valid(valid),
      .skip(skip),
      .bpsk(bpsk),
      .data(data),
      .phase(phase),
      .noise_var(noise_var),
      .signal_amplitude(signal_amplitude),
      .llr_scale(llr_scale)
  );

endmodule

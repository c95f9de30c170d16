// One radix-2 decimation-in-frequency stage with a single delay feedback. In the first half of each
// group of 2*DELAY inputs the stage stores its input and sends out the difference stored before; in
// the second half it sends out the sum and stores the difference. Differences are rotated by their
// twiddle with three multipliers, and every word leaves after the same number of registers.
module scv_freq_fft_stage
  import scv_pkg::*;
  import scv_freq_pkg::*;
#(
    parameter int STAGE = 0,
    parameter int START = 0,
    localparam int DELAY = FFT_POINTS / 2 >> STAGE,
    localparam int POSITION_W = FFT_STAGES - STAGE,
    localparam int PTR_W = (DELAY > 1) ? POSITION_W - 1 : 1,
    localparam int IN_W = (STAGE == 0) ? FFT_IN_W : 9 + STAGE,
    localparam int OUT_W = 10 + STAGE
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic signed [IN_W-1:0] in_re,
    input logic signed [IN_W-1:0] in_im,
    output logic signed [OUT_W-1:0] out_re,
    output logic signed [OUT_W-1:0] out_im
);

  localparam int TWIDDLE_W = OUT_W + COEF_SUM_W + 1;
  localparam logic signed [TWIDDLE_W:0] ROUND = (TWIDDLE_W + 1)'(1) <<< (COEF_FRAC - 1);

  // Position in the group, loaded so that the first word of the stream arrives at position 0
  logic [POSITION_W-1:0] count;
  logic [PTR_W-1:0] pointer;
  logic second_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (start) begin
      count <= POSITION_W'(START);
    end else begin
      count <= count + 1'b1;
    end
  end

  assign second_half = count[POSITION_W-1];
  assign pointer = (DELAY > 1) ? PTR_W'(count) : '0;

  // Butterfly and delay line, one word deeper in the last stage so the pointer cannot pass its end
  localparam int LINE_DEPTH = 1 << PTR_W;

  logic signed [OUT_W-1:0] line_re[LINE_DEPTH];
  logic signed [OUT_W-1:0] line_im[LINE_DEPTH];
  logic signed [OUT_W-1:0] stored_re;
  logic signed [OUT_W-1:0] stored_im;
  logic signed [OUT_W-1:0] wide_re;
  logic signed [OUT_W-1:0] wide_im;

  assign stored_re = line_re[pointer];
  assign stored_im = line_im[pointer];
  assign wide_re   = OUT_W'(in_re);
  assign wide_im   = OUT_W'(in_im);

  always_ff @(posedge clk) begin
    if (second_half) begin
      line_re[pointer] <= stored_re - wide_re;
      line_im[pointer] <= stored_im - wide_im;
    end else begin
      line_re[pointer] <= wide_re;
      line_im[pointer] <= wide_im;
    end
  end

  logic signed [OUT_W-1:0] butterfly_re;
  logic signed [OUT_W-1:0] butterfly_im;

  always_ff @(posedge clk) begin
    if (second_half) begin
      butterfly_re <= stored_re + wide_re;
      butterfly_im <= stored_im + wide_im;
    end else begin
      butterfly_re <= stored_re;
      butterfly_im <= stored_im;
    end
  end

  if (STAGE == FFT_STAGES - 1) begin : g_last
    assign out_re = butterfly_re;
    assign out_im = butterfly_im;
  end else begin : g_twiddle
    // Twiddle of the difference at position j is W^(j * 2^STAGE)
    logic [FFT_STAGES-1:0] twiddle_index;
    logic [1:0][COEF_W-1:0] twiddle;
    logic [FFT_TWIDDLE_LAT-1:1] rotate;

    assign twiddle_index = FFT_STAGES'(pointer) << STAGE;
    assign twiddle = rotator_phasor({twiddle_index, 2'b00});

    logic signed [COEF_W-1:0] coef_c;
    logic signed [COEF_W-1:0] coef_d;

    always_ff @(posedge clk) begin
      rotate[1] <= !second_half && twiddle_index != '0;
      coef_c <= twiddle[RE];
      coef_d <= -twiddle[IM];
    end

    // Pre-adds
    logic signed [OUT_W-1:0] data_re[2:4];
    logic signed [OUT_W-1:0] data_im[2:4];
    logic signed [OUT_W:0] data_sum;
    logic signed [COEF_W-1:0] coef_plain;
    logic signed [COEF_SUM_W-1:0] coef_difference;
    logic signed [COEF_SUM_W-1:0] coef_sum;

    always_ff @(posedge clk) begin
      data_re[2] <= butterfly_re;
      data_im[2] <= butterfly_im;
      data_sum <= (OUT_W + 1)'(butterfly_re) + (OUT_W + 1)'(butterfly_im);
      coef_plain <= coef_c;
      coef_difference <= COEF_SUM_W'(coef_d) - COEF_SUM_W'(coef_c);
      coef_sum <= COEF_SUM_W'(coef_c) + COEF_SUM_W'(coef_d);
      rotate[2] <= rotate[1];
    end

    // Products
    logic signed [TWIDDLE_W-1:0] k1;
    logic signed [TWIDDLE_W-1:0] k2;
    logic signed [TWIDDLE_W-1:0] k3;

    always_ff @(posedge clk) begin
      k1 <= TWIDDLE_W'(coef_plain) * TWIDDLE_W'(data_sum);
      k2 <= TWIDDLE_W'(data_re[2]) * TWIDDLE_W'(coef_difference);
      k3 <= TWIDDLE_W'(data_im[2]) * TWIDDLE_W'(coef_sum);
      data_re[3] <= data_re[2];
      data_im[3] <= data_im[2];
      rotate[3] <= rotate[2];
    end

    // Sums
    logic signed [TWIDDLE_W:0] product_re;
    logic signed [TWIDDLE_W:0] product_im;

    always_ff @(posedge clk) begin
      product_re <= (TWIDDLE_W + 1)'(k1) - (TWIDDLE_W + 1)'(k3);
      product_im <= (TWIDDLE_W + 1)'(k1) + (TWIDDLE_W + 1)'(k2);
      data_re[4] <= data_re[3];
      data_im[4] <= data_im[3];
      rotate[4]  <= rotate[3];
    end

    // Rounded product or the word unchanged
    logic signed [OUT_W-1:0] rounded_re;
    logic signed [OUT_W-1:0] rounded_im;

    assign rounded_re = OUT_W'((product_re + ROUND) >>> COEF_FRAC);
    assign rounded_im = OUT_W'((product_im + ROUND) >>> COEF_FRAC);

    always_ff @(posedge clk) begin
      if (rotate[4]) begin
        out_re <= rounded_re;
        out_im <= rounded_im;
      end else begin
        out_re <= data_re[4];
        out_im <= data_im[4];
      end
    end
  end

endmodule

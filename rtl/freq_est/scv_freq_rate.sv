// Doppler-rate readout. Over a window of 2^k cycles in which the loop tracks in lock, we subtract the
// sum of freq_offset over the first half from the sum over the second half, and a shift by 2k - 26
// turns that into the slope in 2^-48 turn per symbol per cycle. Any cycle without tracking abandons
// the window, and the first full window after that is dropped because it can hold the pull-in.
module scv_freq_rate
  import scv_pkg::*;
  import scv_freq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [FREQ_W-1:0] freq_offset,
    input logic [DOPPLER_WINDOW_W-1:0] window,
    input logic freq_run,
    input logic hold,
    input logic freq_locked,
    input logic cold_start,
    input logic warm_start,
    input logic warm_load,
    input logic load,

    output logic [FREQ_W-1:0] doppler_rate
);

  localparam logic signed [DOPPLER_SUM_W-1:0] READ_MAX = (DOPPLER_SUM_W'(1) <<< (FREQ_W - 1)) - 1;
  localparam logic signed [DOPPLER_SUM_W-1:0] READ_MIN = -(DOPPLER_SUM_W'(1) <<< (FREQ_W - 1));

  // Window length, clamped to the supported range
  logic [DOPPLER_WINDOW_W-1:0] window_clamped;
  logic [DOPPLER_WINDOW_W-1:0] window_running;
  logic [DOPPLER_SHIFT_W-2:0] window_offset;
  logic [DOPPLER_WINDOW_MAX-1:0] last_count;
  logic [DOPPLER_WINDOW_MAX-1:0] count;
  logic second_half;
  logic take;

  always_comb begin
    if (window < DOPPLER_WINDOW_W'(DOPPLER_WINDOW_MIN)) begin
      window_clamped = DOPPLER_WINDOW_W'(DOPPLER_WINDOW_MIN);
    end else if (window > DOPPLER_WINDOW_W'(DOPPLER_WINDOW_MAX)) begin
      window_clamped = DOPPLER_WINDOW_W'(DOPPLER_WINDOW_MAX);
    end else begin
      window_clamped = window;
    end
  end

  assign window_offset = (DOPPLER_SHIFT_W - 1)'(window_running - DOPPLER_WINDOW_W'(DOPPLER_WINDOW_MIN));
  assign last_count = ~(~DOPPLER_WINDOW_MAX'(0) << window_running);
  assign second_half = |(count & last_count & ~(last_count >> 1));
  assign take = freq_run && !hold && freq_locked && !cold_start && !warm_start && !warm_load && !load
      && window_clamped == window_running;

  // Sample counter and signed term
  logic sample_valid;
  logic sample_first;
  logic sample_last;
  logic sample_primed;
  logic primed;
  logic [DOPPLER_SHIFT_W-1:0] sample_shift;
  logic signed [DOPPLER_TERM_W-1:0] sample_term;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_running <= DOPPLER_WINDOW_W'(DOPPLER_WINDOW_MIN);
      count <= '0;
      sample_valid <= 1'b0;
      sample_first <= 1'b0;
      sample_last <= 1'b0;
      sample_primed <= 1'b0;
      primed <= 1'b0;
      sample_shift <= '0;
    end else begin
      window_running <= window_clamped;
      sample_valid <= take;
      sample_first <= count == '0;
      sample_last <= count == last_count;
      sample_primed <= primed;
      sample_shift <= {window_offset, 1'b0};
      if (!take || count == last_count) begin
        count <= '0;
      end else begin
        count <= count + 1'b1;
      end
      if (!take) begin
        primed <= 1'b0;
      end else if (count == last_count) begin
        primed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (second_half) begin
      sample_term <= DOPPLER_TERM_W'($signed(freq_offset));
    end else begin
      sample_term <= -DOPPLER_TERM_W'($signed(freq_offset));
    end
  end

  // Window sum
  logic sum_done;
  logic [DOPPLER_SHIFT_W-1:0] sum_shift;
  logic signed [DOPPLER_SUM_W-1:0] sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_done  <= 1'b0;
      sum_shift <= '0;
    end else begin
      sum_done  <= sample_valid && sample_last && sample_primed && !cold_start;
      sum_shift <= sample_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      sum <= (sample_first ? '0 : sum) + DOPPLER_SUM_W'(sample_term);
    end
  end

  // Scaled slope, then the saturated readout
  logic slope_valid;
  logic signed [DOPPLER_SUM_W-1:0] slope;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope_valid <= 1'b0;
    end else begin
      slope_valid <= sum_done && !cold_start;
    end
  end

  always_ff @(posedge clk) begin
    slope <= sum >>> sum_shift;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doppler_rate <= '0;
    end else if (cold_start) begin
      doppler_rate <= '0;
    end else if (slope_valid) begin
      if (slope > READ_MAX) begin
        doppler_rate <= READ_MAX[FREQ_W-1:0];
      end else if (slope < READ_MIN) begin
        doppler_rate <= READ_MIN[FREQ_W-1:0];
      end else begin
        doppler_rate <= slope[FREQ_W-1:0];
      end
    end
  end

endmodule

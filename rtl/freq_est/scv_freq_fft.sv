// FFT frequency search. After a start pulse we capture three runs of 256 symbols of both
// polarizations as power-domain angle codes, stream the six captures through a pipelined 256-point
// FFT of the table phasors, and add the power spectra bin by bin in a RAM. A running compare on the
// last spectrum finds the peak, the coarse estimate picks its alias, and the result loads the loop.
module scv_freq_fft
  import scv_pkg::*;
  import scv_freq_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,

    input logic angle_valid,
    input logic [POLS-1:0][LANES-1:0][POWER_ANGLE_W-1:0] power_angle,
    input logic [POLS-1:0][LANES-1:0] angle_excluded,
    input scv_mod_e modulation,
    input logic [FREQ_W-1:0] coarse_freq,

    input logic fft_start,
    input logic hold,
    input logic cold_start,
    input logic warm_start,
    input logic eq_reseed,

    output logic load,
    output logic [FREQ_W-1:0] load_freq,
    output logic fft_done
);

  localparam int BLOCKS = (FFT_POINTS + LANES - 1) / LANES;
  localparam int WORDS = FFT_CAPTURES * BLOCKS;
  localparam int WORD_W = POLS * LANES * FFT_CODE_W;
  localparam int WORD_ADDR_W = $clog2(WORDS);
  localparam int LANE_W = $clog2(LANES);
  localparam int POINT_W = $clog2(FFT_POINTS);
  localparam int SUM_FIRST = FFT_OUT_FIRST + 3;
  localparam int PEAK_FIRST = SUM_FIRST + FFT_STREAM - FFT_POINTS;

  typedef enum logic [1:0] {
    SEARCH_IDLE = 2'd0,
    SEARCH_CAPTURE = 2'd1,
    SEARCH_RUN = 2'd2
  } search_e;

  // Search control
  search_e state;
  logic abort;
  logic [WORD_ADDR_W-1:0] capture_count;
  logic [FFT_RUN_W-1:0] run_count;
  logic capture_write;
  logic run_start;

  assign abort = cold_start || warm_start || eq_reseed || hold;
  assign capture_write = state == SEARCH_CAPTURE && angle_valid;
  assign run_start = capture_write && capture_count == WORD_ADDR_W'(WORDS - 1) && !abort && !fft_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEARCH_IDLE;
      capture_count <= '0;
      run_count <= '0;
    end else if (abort) begin
      state <= SEARCH_IDLE;
    end else if (fft_start) begin
      state <= SEARCH_CAPTURE;
      capture_count <= '0;
    end else begin
      case (state)
        SEARCH_CAPTURE: begin
          if (run_start) begin
            state <= SEARCH_RUN;
            run_count <= '0;
          end else if (capture_write) begin
            capture_count <= capture_count + 1'b1;
          end
        end
        SEARCH_RUN: begin
          if (run_count == FFT_RUN_W'(FFT_LOAD_COUNT)) begin
            state <= SEARCH_IDLE;
          end else begin
            run_count <= run_count + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Capture RAM, one valid block per word
  logic [WORD_W-1:0] capture_data;
  logic [WORD_W-1:0] read_data;
  logic [WORD_ADDR_W-1:0] read_word;
  logic reading;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        logic [POWER_ANGLE_W-1:0] angle;
        if (modulation == MOD_BPSK) begin
          angle = power_angle[p][k];
        end else begin
          angle = {power_angle[p][k][ANGLE_W-1:0], 1'b0};
        end
        capture_data[(p*LANES+k)*FFT_CODE_W+:FFT_CODE_W] = {angle_excluded[p][k], angle};
      end
    end
  end

  scv_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_capture (
      .clk(clk),
      .write(capture_write),
      .write_addr(capture_count),
      .wdata(capture_data),
      .read(reading),
      .read_addr(read_word),
      .rdata(read_data)
  );

  // Reader: X then Y of each capture, one symbol per cycle
  logic [WORD_ADDR_W-1:0] read_base;
  logic [LANE_W-1:0] read_lane;
  logic [POINT_W-1:0] read_point;
  logic read_pol;

  assign reading = state == SEARCH_RUN && run_count < FFT_RUN_W'(FFT_STREAM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_base  <= '0;
      read_word  <= '0;
      read_lane  <= '0;
      read_point <= '0;
      read_pol   <= 1'b0;
    end else if (run_start) begin
      read_base  <= '0;
      read_word  <= '0;
      read_lane  <= '0;
      read_point <= '0;
      read_pol   <= 1'b0;
    end else if (reading) begin
      read_point <= read_point + 1'b1;
      if (read_point == '1) begin
        read_lane <= '0;
        read_pol  <= !read_pol;
        if (read_pol) begin
          read_base <= read_base + WORD_ADDR_W'(BLOCKS);
          read_word <= read_base + WORD_ADDR_W'(BLOCKS);
        end else begin
          read_word <= read_base;
        end
      end else if (read_lane == LANE_W'(LANES - 1)) begin
        read_lane <= '0;
        read_word <= read_word + 1'b1;
      end else begin
        read_lane <= read_lane + 1'b1;
      end
    end
  end

  // Symbol select and table phasor
  logic [LANE_W-1:0] select_lane;
  logic select_pol;
  logic [FFT_CODE_W-1:0] code;
  logic [1:0][COEF_W-1:0] phasor;
  logic signed [FFT_IN_W-1:0] input_re;
  logic signed [FFT_IN_W-1:0] input_im;

  // Lanes past the last read as zero, so the select cannot pass the end of the word
  logic [(1<<LANE_W)-1:0][FFT_CODE_W-1:0] lane_codes;

  always_comb begin
    lane_codes = '0;
    for (int k = 0; k < LANES; k++) begin
      if (select_pol) begin
        lane_codes[k] = read_data[(LANES+k)*FFT_CODE_W+:FFT_CODE_W];
      end else begin
        lane_codes[k] = read_data[k*FFT_CODE_W+:FFT_CODE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    select_lane <= read_lane;
    select_pol <= read_pol;
    code <= lane_codes[select_lane];
  end

  assign phasor = rotator_phasor({code[POWER_ANGLE_W-1:0], 1'b0});

  always_ff @(posedge clk) begin
    if (code[FFT_CODE_W-1]) begin
      input_re <= '0;
      input_im <= '0;
    end else begin
      input_re <= FFT_IN_W'($signed(phasor[RE]) >>> FFT_IN_SHIFT);
      input_im <= FFT_IN_W'($signed(phasor[IM]) >>> FFT_IN_SHIFT);
    end
  end

  // Transform
  function automatic int stage_start(input int stage);
    int arrival = FFT_READ_LAT;
    for (int s = 0; s < stage; s++) begin
      arrival += (FFT_POINTS / 2 >> s) + FFT_TWIDDLE_LAT;
    end
    return (2 * FFT_POINTS - arrival) % (FFT_POINTS >> stage);
  endfunction

  logic signed [FFT_OUT_W-1:0] spectrum_re;
  logic signed [FFT_OUT_W-1:0] spectrum_im;

  for (genvar s = 0; s < FFT_STAGES; s++) begin : g_stage
    localparam int IN_W = (s == 0) ? FFT_IN_W : 9 + s;
    localparam int OUT_W = 10 + s;
    logic signed [ IN_W-1:0] stage_re;
    logic signed [ IN_W-1:0] stage_im;
    logic signed [OUT_W-1:0] result_re;
    logic signed [OUT_W-1:0] result_im;

    if (s == 0) begin : g_first
      assign stage_re = input_re;
      assign stage_im = input_im;
    end else begin : g_next
      assign stage_re = g_stage[s-1].result_re;
      assign stage_im = g_stage[s-1].result_im;
    end

    scv_freq_fft_stage #(
        .STAGE(s),
        .START(stage_start(s))
    ) u_stage (
        .clk(clk),
        .rst_n(rst_n),
        .start(run_start),
        .in_re(stage_re),
        .in_im(stage_im),
        .out_re(result_re),
        .out_im(result_im)
    );
  end

  assign spectrum_re = g_stage[FFT_STAGES-1].result_re;
  assign spectrum_im = g_stage[FFT_STAGES-1].result_im;

  // Power
  localparam int REDUCED_W = FFT_OUT_W - FFT_POWER_SHIFT;

  logic signed [REDUCED_W-1:0] reduced_re;
  logic signed [REDUCED_W-1:0] reduced_im;
  logic [FFT_POWER_W-1:0] square_re;
  logic [FFT_POWER_W-1:0] square_im;
  logic [FFT_POWER_W-1:0] power;

  assign reduced_re = REDUCED_W'(spectrum_re >>> FFT_POWER_SHIFT);
  assign reduced_im = REDUCED_W'(spectrum_im >>> FFT_POWER_SHIFT);

  always_ff @(posedge clk) begin
    square_re <= FFT_POWER_W'(reduced_re * reduced_re);
    square_im <= FFT_POWER_W'(reduced_im * reduced_im);
    power <= square_re + square_im;
  end

  // Sum over transforms, read a bin two cycles before its power is added
  logic [FFT_RUN_W-1:0] read_index;
  logic [FFT_RUN_W-1:0] sum_index;
  logic sum_reading;
  logic first_transform;
  logic [FFT_SUM_W-1:0] sum_read;
  logic [FFT_SUM_W-1:0] bin_sum;
  logic sum_valid;
  logic peak_window;

  assign read_index = run_count - FFT_RUN_W'(SUM_FIRST - 2);
  assign sum_index = run_count - FFT_RUN_W'(SUM_FIRST);
  assign sum_reading = state == SEARCH_RUN && read_index < FFT_RUN_W'(FFT_STREAM);
  assign sum_valid = state == SEARCH_RUN && sum_index < FFT_RUN_W'(FFT_STREAM);
  assign first_transform = run_count < FFT_RUN_W'(SUM_FIRST - 1 + FFT_POINTS);
  assign peak_window = run_count >= FFT_RUN_W'(PEAK_FIRST) && sum_valid;

  scv_ram_1r1w #(
      .DEPTH(FFT_POINTS),
      .WIDTH(FFT_SUM_W)
  ) u_sum (
      .clk(clk),
      .write(sum_valid),
      .write_addr(sum_index[POINT_W-1:0]),
      .wdata(bin_sum),
      .read(sum_reading),
      .read_addr(read_index[POINT_W-1:0]),
      .rdata(sum_read)
  );

  always_ff @(posedge clk) begin
    if (first_transform) begin
      bin_sum <= FFT_SUM_W'(power);
    end else begin
      bin_sum <= FFT_SUM_W'(power) + sum_read;
    end
  end

  // Running compare on the last transform, bins in bit-reversed order
  logic [FFT_SUM_W-1:0] peak_sum;
  logic [  POINT_W-1:0] peak_bin;

  function automatic logic [POINT_W-1:0] bit_reverse(input logic [POINT_W-1:0] index);
    for (int b = 0; b < POINT_W; b++) begin
      bit_reverse[b] = index[POINT_W-1-b];
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_sum <= '0;
      peak_bin <= '0;
    end else if (peak_window) begin
      if (run_count == FFT_RUN_W'(PEAK_FIRST) || bin_sum > peak_sum) begin
        peak_sum <= bin_sum;
        peak_bin <= bit_reverse(sum_index[POINT_W-1:0]);
      end
    end
  end

  // Alias choice by the coarse estimate
  logic signed [FREQ_W-1:0] bin_freq;
  logic signed [FREQ_W-1:0] fft_freq;
  logic signed [  FREQ_W:0] alias_distance;
  logic signed [  FREQ_W:0] alias_rounded;
  logic signed [FREQ_W-1:0] alias_count;

  always_comb begin
    if (modulation == MOD_BPSK) begin
      bin_freq = FREQ_W'($signed(peak_bin)) <<< FFT_BIN_BPSK;
      alias_rounded = alias_distance + (FREQ_W + 1)'(1 <<< (FFT_ALIAS_BPSK - 1));
    end else begin
      bin_freq = FREQ_W'($signed(peak_bin)) <<< FFT_BIN_QPSK;
      alias_rounded = alias_distance + (FREQ_W + 1)'(1 <<< (FFT_ALIAS_QPSK - 1));
    end
  end

  always_ff @(posedge clk) begin
    fft_freq <= bin_freq;
    alias_distance <= (FREQ_W + 1)'($signed(coarse_freq)) - (FREQ_W + 1)'(bin_freq);
    if (modulation == MOD_BPSK) begin
      alias_count <= FREQ_W'(alias_rounded >>> FFT_ALIAS_BPSK);
      load_freq   <= fft_freq + (alias_count <<< FFT_ALIAS_BPSK);
    end else begin
      alias_count <= FREQ_W'(alias_rounded >>> FFT_ALIAS_QPSK);
      load_freq   <= fft_freq + (alias_count <<< FFT_ALIAS_QPSK);
    end
  end

  assign load = state == SEARCH_RUN && run_count == FFT_RUN_W'(FFT_LOAD_COUNT) && !abort && !fft_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_done <= 1'b0;
    end else begin
      fft_done <= load;
    end
  end

endmodule

// Timing recovery: a symbol NCO places 63 to 65 symbols in every valid sample block, a cubic Farrow
// interpolator computes each symbol's sample and the one half a symbol later, and an elastic buffer
// packs the symbols into blocks of LANES with explicit bubbles. A Gardner detector over each block
// drives the second-order loop that sets the NCO step.
module scv_timing_recovery
  import scv_pkg::*;
  import scv_timing_pkg::*;
#(
    parameter  int ADC_PAR = 128,
    localparam int LANES   = ADC_PAR / 2 + 1
) (
    input logic clk,
    input logic rst_n,
    scv_sample_if.sink in,
    scv_sym_if.source out,
    scv_ctrl_if.timing control
);

  localparam int NUM_W = $clog2(LANES + 1);
  localparam int FILL_W = $clog2(LANES);
  localparam int WINDOW = HISTORY + ADC_PAR;
  localparam int FARROW_LAT = 6;

  typedef logic [ADC_LANES-1:0][SAMPLE_W-1:0] sample_t;

  // Sample window with history
  sample_t history[HISTORY];
  logic [ADC_LANES-1:0] history_sat[HISTORY];
  logic history_low[HISTORY];

  sample_t window_1[WINDOW];
  logic [ADC_LANES-1:0] window_sat_1[WINDOW];
  logic window_low_1[WINDOW];
  sample_t window_2[WINDOW];
  logic [ADC_LANES-1:0] window_sat_2[WINDOW];
  logic window_low_2[WINDOW];
  sample_t window_3[WINDOW];
  logic [ADC_LANES-1:0] window_sat_3[WINDOW];
  logic window_low_3[WINDOW];

  // NCO and loop
  logic signed [STEP_W-1:0] step;
  logic point_valid;
  logic [NUM_W-1:0] point_count;
  logic [LANES-1:0][POINT_W-1:0] symbol_point;
  logic [LANES-1:0][POINT_W-1:0] half_point;

  // Interpolated symbols
  logic [FARROW_LAT-1:0] symbol_valid_pipe;
  logic [NUM_W-1:0] symbol_count_pipe[FARROW_LAT];
  logic block_valid;
  logic [NUM_W-1:0] block_count;
  logic [LANES-1:0][ADC_LANES-1:0][SAMPLE_W-1:0] symbol_sample;
  logic [LANES-1:0][ADC_LANES-1:0][SAMPLE_W-1:0] half_sample;
  logic [LANES-1:0][ADC_LANES-1:0] symbol_point_sat;
  logic [LANES-1:0][ADC_LANES-1:0] half_point_sat;
  logic [LANES-1:0] symbol_point_low;
  logic [LANES-1:0] half_point_low;
  scv_timing_symbol_t block_symbol[LANES];
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SAMPLE_W-1:0] ted_symbol;
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SAMPLE_W-1:0] ted_half;
  logic [POLS-1:0][LANES-1:0] ted_sat;

  // Detector and buffer
  logic error_valid;
  logic signed [ERROR_W-1:0] error;
  logic [ERROR_W-1:0] spread;
  logic out_valid;
  logic [TAG_W-1:0] out_tag;
  scv_timing_symbol_t out_symbol[LANES];
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FILL_W-1:0] buffer_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // History, taken only from valid blocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < HISTORY; index++) begin
        history[index] <= '0;
        history_sat[index] <= '0;
        history_low[index] <= 1'b0;
      end
    end else if (in.valid) begin
      for (int index = 0; index < HISTORY; index++) begin
        for (int lane = 0; lane < ADC_LANES; lane++) begin
          history[index][lane] <= in.data[lane][ADC_PAR-HISTORY+index];
          history_sat[index][lane] <= in.sat[lane][ADC_PAR-HISTORY+index];
        end
        history_low[index] <= in.low_power[ADC_PAR-HISTORY+index];
      end
    end
  end

  // Window, aligned with the lane positions
  always_ff @(posedge clk) begin
    if (in.valid) begin
      for (int index = 0; index < HISTORY; index++) begin
        window_1[index] <= history[index];
        window_sat_1[index] <= history_sat[index];
        window_low_1[index] <= history_low[index];
      end
      for (int index = 0; index < ADC_PAR; index++) begin
        for (int lane = 0; lane < ADC_LANES; lane++) begin
          window_1[HISTORY+index][lane] <= in.data[lane][index];
          window_sat_1[HISTORY+index][lane] <= in.sat[lane][index];
        end
        window_low_1[HISTORY+index] <= in.low_power[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    window_2 <= window_1;
    window_sat_2 <= window_sat_1;
    window_low_2 <= window_low_1;
    window_3 <= window_2;
    window_sat_3 <= window_sat_2;
    window_low_3 <= window_low_2;
  end

  // NCO
  scv_timing_nco #(
      .ADC_PAR(ADC_PAR)
  ) u_nco (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in.valid),
      .step(step),
      .point_valid(point_valid),
      .point_count(point_count),
      .symbol_point(symbol_point),
      .half_point(half_point)
  );

  // Interpolators, two per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [TAP_SPAN-1:0][ADC_LANES-1:0][SAMPLE_W-1:0] symbol_window;
    logic [TAP_SPAN-1:0][ADC_LANES-1:0] symbol_window_sat;
    logic [TAP_SPAN-1:0] symbol_window_low;
    logic [TAP_SPAN-1:0][ADC_LANES-1:0][SAMPLE_W-1:0] half_window;
    logic [TAP_SPAN-1:0][ADC_LANES-1:0] half_window_sat;
    logic [TAP_SPAN-1:0] half_window_low;
    logic [1:0] symbol_select;

    // Symbol point window starts one sample earlier, because its offset can be -1
    for (genvar tap = 0; tap < TAP_SPAN; tap++) begin : g_tap
      localparam int SYMBOL_INDEX = 2 * lane - 1 + tap;
      localparam int HALF_INDEX = 2 * lane + tap;
      if (SYMBOL_INDEX >= 0 && SYMBOL_INDEX < WINDOW) begin : g_symbol
        assign symbol_window[tap] = window_3[SYMBOL_INDEX];
        assign symbol_window_sat[tap] = window_sat_3[SYMBOL_INDEX];
        assign symbol_window_low[tap] = window_low_3[SYMBOL_INDEX];
      end else begin : g_symbol_pad
        assign symbol_window[tap] = '0;
        assign symbol_window_sat[tap] = '0;
        assign symbol_window_low[tap] = 1'b0;
      end
      if (HALF_INDEX < WINDOW) begin : g_half
        assign half_window[tap] = window_3[HALF_INDEX];
        assign half_window_sat[tap] = window_sat_3[HALF_INDEX];
        assign half_window_low[tap] = window_low_3[HALF_INDEX];
      end else begin : g_half_pad
        assign half_window[tap] = '0;
        assign half_window_sat[tap] = '0;
        assign half_window_low[tap] = 1'b0;
      end
    end

    assign symbol_select = symbol_point[lane][POINT_W-1-:2] + 2'd1;

    scv_timing_farrow u_symbol (
        .clk(clk),
        .window(symbol_window),
        .window_sat(symbol_window_sat),
        .window_low(symbol_window_low),
        .select(symbol_select),
        .mu(symbol_point[lane][MU_W-1:0]),
        .sample(symbol_sample[lane]),
        .sat(symbol_point_sat[lane]),
        .low_power(symbol_point_low[lane])
    );

    scv_timing_farrow u_half (
        .clk(clk),
        .window(half_window),
        .window_sat(half_window_sat),
        .window_low(half_window_low),
        .select(half_point[lane][POINT_W-1-:2]),
        .mu(half_point[lane][MU_W-1:0]),
        .sample(half_sample[lane]),
        .sat(half_point_sat[lane]),
        .low_power(half_point_low[lane])
    );

    // Symbol with main-tap flags of both points
    always_comb begin
      block_symbol[lane] = '0;
      for (int pol = 0; pol < POLS; pol++) begin
        for (int iq = 0; iq < IQ; iq++) begin
          block_symbol[lane].data[pol][0][iq] = symbol_sample[lane][pol*IQ+iq];
          block_symbol[lane].data[pol][1][iq] = half_sample[lane][pol*IQ+iq];
          ted_symbol[pol][lane][iq] = symbol_sample[lane][pol*IQ+iq];
          ted_half[pol][lane][iq] = half_sample[lane][pol*IQ+iq];
        end
        block_symbol[lane].sat[pol] = |{symbol_point_sat[lane][pol*IQ+:IQ],
                                        half_point_sat[lane][pol*IQ+:IQ]};
        block_symbol[lane].low_power[pol] = symbol_point_low[lane] || half_point_low[lane];
        ted_sat[pol][lane] = block_symbol[lane].sat[pol];
      end
    end
  end

  // Block valid and count alongside the interpolators
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_valid_pipe <= '0;
    end else begin
      symbol_valid_pipe <= {symbol_valid_pipe[FARROW_LAT-2:0], point_valid};
    end
  end

  always_ff @(posedge clk) begin
    symbol_count_pipe[0] <= point_count;
    for (int stage = 1; stage < FARROW_LAT; stage++) begin
      symbol_count_pipe[stage] <= symbol_count_pipe[stage-1];
    end
  end

  // Interpolated blocks of inputs up to the cycle of a rate change are dropped, 10 cycles from the
  // change. The rate adapter's output register still passes an old block in that cycle.
  logic flushing;

  scv_rate_flush #(
      .CYCLES(10)
  ) u_flush (
      .clk     (clk),
      .rst_n   (rst_n),
      .rate    (control.cfg.rate),
      .flushing(flushing)
  );

  assign block_valid = symbol_valid_pipe[FARROW_LAT-1] && !flushing;
  assign block_count = symbol_count_pipe[FARROW_LAT-1];

  // Gardner detector and loop
  scv_timing_ted #(
      .LANES(LANES)
  ) u_ted (
      .clk(clk),
      .rst_n(rst_n),
      .block_valid(block_valid),
      .block_count(block_count),
      .symbol_sample(ted_symbol),
      .half_sample(ted_half),
      .symbol_sat(ted_sat),
      .error_valid(error_valid),
      .error(error),
      .spread(spread)
  );

  scv_timing_loop #(
      .ADC_PAR(ADC_PAR)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .error_valid(error_valid),
      .error(error),
      .spread(spread),
      .timing_gain(control.cfg.timing_gain),
      .agc_target(control.cfg.agc_target),
      .rate(control.cfg.rate),
      .timing_run(control.ctrl.timing_run),
      .hold(control.ctrl.hold),
      .cold_start(control.ctrl.cold_start),
      .warm_start(control.ctrl.warm_start),
      .snapshot(control.ctrl.snapshot),
      .promote(control.ctrl.promote),
      .step(step),
      .timing_locked(control.timing_locked)
  );

  // Elastic buffer
  scv_timing_elastic_buffer #(
      .LANES(LANES)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .block_valid(block_valid),
      .block_count(block_count),
      .block_symbol(block_symbol),
      .out_valid(out_valid),
      .out_tag(out_tag),
      .out_symbol(out_symbol),
      .fill(buffer_fill)
  );

  // Output block
  assign out.valid = out_valid;
  assign out.tag = out_tag;
  assign out.phase = '0;
  assign out.decision = '0;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        out.data[pol][lane] = out_symbol[lane].data[pol];
        out.flags[pol][lane] = '0;
        out.flags[pol][lane].sat = out_symbol[lane].sat[pol];
        out.flags[pol][lane].low_power = out_symbol[lane].low_power[pol];
      end
    end
  end

endmodule

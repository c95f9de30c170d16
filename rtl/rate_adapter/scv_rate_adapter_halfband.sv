// Half-band decimator by 2 with the taps [2, 0, -9, 0, 39, 64, 39, 0, -9, 0, 2] / 128, built from
// shifts and adds with the zero taps left out. Every valid input of IN_PAR samples per lane gives
// IN_PAR/2 outputs three cycles later. The last 10 input samples are kept as history across
// bubbles, so output j is centered on window sample 2j + 5 and needs no later input.
module scv_rate_adapter_halfband
  import scv_pkg::*;
#(
    parameter  int IN_PAR  = 128,
    localparam int OUT_PAR = IN_PAR / 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [ADC_LANES-1:0][IN_PAR-1:0][SAMPLE_W-1:0] in_data,
    input logic [ADC_LANES-1:0][IN_PAR-1:0] in_sat,
    output logic out_valid,
    output logic [ADC_LANES-1:0][OUT_PAR-1:0][SAMPLE_W-1:0] out_data,
    output logic [ADC_LANES-1:0][OUT_PAR-1:0] out_sat
);

  localparam int HISTORY = 10;
  localparam int HALF_SPAN = HISTORY / 2;
  localparam int MAIN_TAPS = 2;
  localparam int WINDOW = HISTORY + IN_PAR;
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int SUM_W = SAMPLE_W + 8;
  localparam int SHIFT = 7;
  localparam int LATENCY = 3;
  localparam logic signed [SUM_W-1:0] ROUNDING = SUM_W'(1 << (SHIFT - 1));
  localparam logic signed [SUM_W-1:0] SAMPLE_MAX = SUM_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SAMPLE_MIN = -SUM_W'(1 << (SAMPLE_W - 1));

  function automatic logic signed [PAIR_W-1:0] pair_sum(input logic [SAMPLE_W-1:0] early,
                                                        input logic [SAMPLE_W-1:0] late);
    return PAIR_W'($signed(early)) + PAIR_W'($signed(late));
  endfunction

  // History, taken only from valid inputs
  logic [ADC_LANES-1:0][HISTORY-1:0][SAMPLE_W-1:0] history;
  logic [ADC_LANES-1:0][HISTORY-1:0] history_sat;
  logic [ADC_LANES-1:0][WINDOW-1:0][SAMPLE_W-1:0] window;
  logic [ADC_LANES-1:0][WINDOW-1:0] window_sat;

  always_comb begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int index = 0; index < HISTORY; index++) begin
        window[lane][index] = history[lane][index];
        window_sat[lane][index] = history_sat[lane][index];
      end
      for (int index = 0; index < IN_PAR; index++) begin
        window[lane][HISTORY+index] = in_data[lane][index];
        window_sat[lane][HISTORY+index] = in_sat[lane][index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
      history_sat <= '0;
    end else if (in_valid) begin
      for (int lane = 0; lane < ADC_LANES; lane++) begin
        for (int index = 0; index < HISTORY; index++) begin
          history[lane][index] <= window[lane][IN_PAR+index];
          history_sat[lane][index] <= window_sat[lane][IN_PAR+index];
        end
      end
    end
  end

  // Valid pipeline
  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];

  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_lane
    for (genvar out_index = 0; out_index < OUT_PAR; out_index++) begin : g_out
      localparam int CENTER = 2 * out_index + HALF_SPAN;

      // Symmetric pairs and the main-tap flag
      logic signed [PAIR_W-1:0] center_1;
      logic signed [PAIR_W-1:0] pair_1_1;
      logic signed [PAIR_W-1:0] pair_3_1;
      logic signed [PAIR_W-1:0] pair_5_1;
      logic sat_1;
      logic sat_2;

      always_ff @(posedge clk) begin
        center_1 <= PAIR_W'($signed(window[lane][CENTER]));
        pair_1_1 <= pair_sum(window[lane][CENTER-1], window[lane][CENTER+1]);
        pair_3_1 <= pair_sum(window[lane][CENTER-3], window[lane][CENTER+3]);
        pair_5_1 <= pair_sum(window[lane][CENTER-5], window[lane][CENTER+5]);
        sat_1 <= |window_sat[lane][CENTER+MAIN_TAPS:CENTER-MAIN_TAPS];
      end

      // Shifted terms, two adder levels: 64c + 39p1 and 2p5 + 64 - 9p3
      logic signed [SUM_W-1:0] center_term;
      logic signed [SUM_W-1:0] pair_1;
      logic signed [SUM_W-1:0] pair_3;
      logic signed [SUM_W-1:0] pair_5;
      logic signed [SUM_W-1:0] inner_2;
      logic signed [SUM_W-1:0] outer_2;

      assign center_term = SUM_W'(center_1) <<< 6;
      assign pair_1 = SUM_W'(pair_1_1);
      assign pair_3 = SUM_W'(pair_3_1);
      assign pair_5 = SUM_W'(pair_5_1);

      always_ff @(posedge clk) begin
        inner_2 <= (center_term + (pair_1 <<< 5)) + ((pair_1 <<< 3) - pair_1);
        outer_2 <= ((pair_5 <<< 1) + ROUNDING) - ((pair_3 <<< 3) + pair_3);
        sat_2   <= sat_1;
      end

      // Last add, rounding shift and saturation
      logic signed [SUM_W-1:0] total;
      logic signed [SUM_W-1:0] rounded;
      logic [SAMPLE_W-1:0] sample_3;
      logic sat_3;

      assign total   = inner_2 + outer_2;
      assign rounded = total >>> SHIFT;

      always_ff @(posedge clk) begin
        if (rounded > SAMPLE_MAX) begin
          sample_3 <= SAMPLE_MAX[SAMPLE_W-1:0];
        end else if (rounded < SAMPLE_MIN) begin
          sample_3 <= SAMPLE_MIN[SAMPLE_W-1:0];
        end else begin
          sample_3 <= rounded[SAMPLE_W-1:0];
        end
        sat_3 <= sat_2;
      end

      assign out_data[lane][out_index] = sample_3;
      assign out_sat[lane][out_index]  = sat_3;
    end
  end

endmodule

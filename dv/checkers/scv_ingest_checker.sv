// Assertions on the ingest unit's valid timing, saturation flags and clip counters
module scv_ingest_checker
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 128
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][ADC_W-1:0] adc_data,
    input logic [ADC_LANES-1:0][3:0] skew_int,
    input logic [ADC_LANES-1:0][1:0] skew_frac,
    input logic out_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat,
    input logic [ADC_PAR-1:0] out_low_power,
    input logic [ADC_LANES-1:0][COUNT_W-1:0] clip_count,
    input logic clip_event
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam int HISTORY = 18;
  localparam int EXTENDED = HISTORY + ADC_PAR;

  // Fixed latency, nothing valid in or right after reset
  assert property (@(posedge clk) disable iff (!armed || !rst_n) adc_valid |-> ##INGEST_LAT out_valid)
  else $error("ingest: accepted block did not leave after INGEST_LAT cycles");

  assert property (@(posedge clk) disable iff (!armed || !rst_n) out_valid |-> $past(
      adc_valid, INGEST_LAT
  ) && $past(
      rst_n, INGEST_LAT
  ))
  else $error("ingest: output valid without an accepted block");

  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !out_valid)
  else $error("ingest: output valid after a reset cycle");

  assert property (@(posedge clk) disable iff (!armed) out_low_power == '0)
  else $error("ingest: low-power flag set");

  // Reference flags from the main taps of each output sample
  // The skew of a block is the one of its input cycle
  logic [ADC_LANES-1:0][ADC_PAR-1:0] sat_in;
  logic [ADC_LANES-1:0][3:0] skew_int_in;
  logic [ADC_LANES-1:0][1:0] skew_frac_in;
  logic valid_in;
  logic [ADC_LANES-1:0][HISTORY-1:0] sat_history;
  logic [ADC_LANES-1:0][EXTENDED-1:0] sat_extended;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] sat_expected;
  logic [INGEST_LAT-2:0][ADC_LANES-1:0][ADC_PAR-1:0] sat_pipe;

  always_comb begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      sat_extended[lane] = {sat_in[lane], sat_history[lane]};
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        int main_tap;
        main_tap = HISTORY + sample - 1 - int'(skew_int_in[lane]);
        sat_expected[lane][sample] = sat_extended[lane][main_tap];
        if (skew_frac_in[lane] != 2'd0) begin
          sat_expected[lane][sample] |= sat_extended[lane][main_tap-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        sat_in[lane][sample] <= adc_data[lane][sample] == 8'h80 || adc_data[lane][sample] == 8'h7f;
      end
    end
    skew_int_in <= skew_int;
    skew_frac_in <= skew_frac;
    if (!rst_n) begin
      valid_in <= 1'b0;
      sat_history <= '0;
    end else begin
      valid_in <= adc_valid;
      if (valid_in) begin
        for (int lane = 0; lane < ADC_LANES; lane++) begin
          sat_history[lane] <= sat_extended[lane][EXTENDED-1-:HISTORY];
        end
      end
    end
    sat_pipe <= {sat_pipe[INGEST_LAT-3:0], sat_expected};
  end

  assert property (@(posedge clk) disable iff (!armed || !rst_n) out_valid |-> out_sat == sat_pipe[INGEST_LAT-2])
  else $error("ingest: saturation flag differs from its main taps");

  // Clip counters advance by at most one block of samples and only with clip_event
  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!armed || !rst_n) $past(
        rst_n
    ) |-> COUNT_W'(clip_count[lane] - $past(
        clip_count[lane]
    )) <= COUNT_W'(ADC_PAR))
    else $error("ingest: clip counter of lane %0d jumped", lane);

    assert property (@(posedge clk) disable iff (!armed || !rst_n) $past(
        rst_n
    ) && clip_count[lane] != $past(
        clip_count[lane]
    ) |-> clip_event)
    else $error("ingest: clip counter of lane %0d moved without clip_event", lane);

    assert property (@(posedge clk) disable iff (!armed) !rst_n |=> clip_count[lane] == '0)
    else $error("ingest: clip counter of lane %0d not cleared by reset", lane);
  end

  assert property (@(posedge clk) disable iff (!armed || !rst_n) clip_event |-> $past(
      adc_valid, INGEST_LAT
  ) && $past(
      rst_n, INGEST_LAT
  ))
  else $error("ingest: clip_event without an accepted block");

endmodule

// Digital gain. The block waits in a delay line so that it leaves together with its own power
// and low-power flag. It is multiplied by its group's copy of the gain in Q4.12, then rounded and saturated.
module scv_rate_adapter_gain
  import scv_pkg::*;
  import scv_rate_adapter_pkg::*;
#(
    parameter int ADC_PAR = 128,
    parameter int DELAY   = 10
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] in_data,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] in_sat,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][GAIN_W-1:0] gain,
    input logic drop,
    output logic out_valid,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] out_data,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat
);

  localparam int PRODUCT_W = SAMPLE_W + GAIN_W + 1;
  localparam int ROUNDED_W = PRODUCT_W - GAIN_FRAC;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Delay line
  logic [DELAY-1:0] valid_delay;
  logic [DELAY-1:0][ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] data_delay;
  logic [DELAY-1:0][ADC_LANES-1:0][ADC_PAR-1:0] sat_delay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= {valid_delay[DELAY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    data_delay <= {data_delay[DELAY-2:0], in_data};
    sat_delay  <= {sat_delay[DELAY-2:0], in_sat};
  end

  // Multiply
  logic valid_product_q;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][PRODUCT_W-1:0] product;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] sat_product_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_product_q <= 1'b0;
    end else begin
      valid_product_q <= valid_delay[DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        product[lane][sample] <= $signed(data_delay[DELAY-1][lane][sample]) *
            $signed({1'b0, gain[lane][sample]});
      end
    end
    sat_product_q <= sat_delay[DELAY-1];
  end

  // Round and saturate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_product_q && !drop;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        logic signed [ROUNDED_W-1:0] rounded;
        rounded = ROUNDED_W
            '(($signed(product[lane][sample]) + PRODUCT_W'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC);
        if (rounded > ROUNDED_W'(SAMPLE_MAX)) begin
          out_data[lane][sample] <= SAMPLE_MAX;
        end else if (rounded < ROUNDED_W'(SAMPLE_MIN)) begin
          out_data[lane][sample] <= SAMPLE_MIN;
        end else begin
          out_data[lane][sample] <= SAMPLE_W'(rounded);
        end
      end
    end
    out_sat <= sat_product_q;
  end

endmodule

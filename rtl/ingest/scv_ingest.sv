// Front end of the receive chain. Every ADC lane is delayed by a whole and a quarter-sample
// amount to remove skew, its DC offset is removed, and Q is made orthogonal to I in each
// polarization. Codes of -128 and +127 set a saturation flag that travels with the sample, and
// they are counted per lane. The output is a 10-bit sample equal to four times the code before
// the corrections, and the latency is INGEST_LAT cycles.
module scv_ingest
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 128
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][ADC_W-1:0] adc_data,
    scv_sample_if.source out,
    scv_ctrl_if.ingest control
);

  localparam int SUM_W = 16;
  localparam int Y_W = 13;

  localparam logic [ADC_W-1:0] CODE_MIN = {1'b1, {(ADC_W - 1) {1'b0}}};
  localparam logic [ADC_W-1:0] CODE_MAX = {1'b0, {(ADC_W - 1) {1'b1}}};

  // Saturation flags
  logic input_valid;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] input_sat;

  assign input_valid = adc_valid && rst_n;

  always_comb begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        input_sat[lane][sample] = (adc_data[lane][sample] == CODE_MIN)
            || (adc_data[lane][sample] == CODE_MAX);
      end
    end
  end

  // Lane skew, registered beside the input codes so that the selection starts at a local register
  logic [ADC_LANES-1:0][3:0] skew_int;
  logic [ADC_LANES-1:0][1:0] skew_frac;

  always_ff @(posedge clk) begin
    skew_int  <= control.cfg.skew_int;
    skew_frac <= control.cfg.skew_frac;
  end

  // Deskew
  logic deskew_valid;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][SUM_W-1:0] deskew_sum;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] deskew_sat;

  scv_ingest_deskew #(
      .ADC_PAR(ADC_PAR)
  ) u_deskew (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(input_valid),
      .in_data(adc_data),
      .in_sat(input_sat),
      .skew_int(skew_int),
      .skew_frac(skew_frac),
      .out_valid(deskew_valid),
      .out_sum(deskew_sum),
      .out_sat(deskew_sat)
  );

  // DC removal
  logic dc_valid;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][Y_W-1:0] dc_data;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] dc_sat;

  scv_ingest_dc #(
      .ADC_PAR(ADC_PAR),
      .SUM_W  (SUM_W)
  ) u_dc (
      .clk(clk),
      .rst_n(rst_n),
      .hold(control.ctrl.hold),
      .in_valid(deskew_valid),
      .in_sum(deskew_sum),
      .in_sat(deskew_sat),
      .out_valid(dc_valid),
      .out_data(dc_data),
      .out_sat(dc_sat)
  );

  // Orthogonalization
  scv_ingest_orthogonalize #(
      .ADC_PAR(ADC_PAR),
      .Y_W(Y_W)
  ) u_orthogonalize (
      .clk(clk),
      .rst_n(rst_n),
      .hold(control.ctrl.hold),
      .in_valid(dc_valid),
      .in_data(dc_data),
      .in_sat(dc_sat),
      .out_valid(out.valid),
      .out_data(out.data),
      .out_sat(out.sat)
  );

  // The rate adapter owns the low-power flag
  assign out.low_power = '0;

  // Clip counters
  scv_ingest_clip_count #(
      .ADC_PAR(ADC_PAR)
  ) u_clip_count (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(input_valid),
      .in_sat(input_sat),
      .clip_count(control.clip_count),
      .clip_event(control.clip_event)
  );

endmodule

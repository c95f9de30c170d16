// Rate adapter between ingest and timing recovery. In the /2 and /4 modes one or two half-band
// stages decimate every input block and an assembler packs their parts into full blocks, which
// then arrive every second or fourth cycle. The power of every block that goes on is measured
// before gain, drives the log-domain gain control and flags the block as low power, and the block
// is delayed to leave with its flag. Every output leaves from a register of its own.
module scv_rate_adapter
  import scv_pkg::*;
  import scv_rate_adapter_pkg::*;
#(
    parameter int ADC_PAR = 128
) (
    input logic clk,
    input logic rst_n,
    scv_sample_if.sink in,
    scv_sample_if.source out,
    scv_ctrl_if.rate_adapter control
);

  localparam int RATE_LATENCY = RATE_LAT;
  localparam int GAIN_DELAY = RATE_LATENCY - 2;
  localparam int GAIN_COPIES = ADC_LANES * ADC_PAR / GAIN_GROUP;

  logic in_valid;

  assign in_valid = in.valid && rst_n;

  // Half-band stages, both running in every mode
  logic half_valid;
  logic [ADC_LANES-1:0][ADC_PAR/2-1:0][SAMPLE_W-1:0] half_data;
  logic [ADC_LANES-1:0][ADC_PAR/2-1:0] half_sat;
  logic quarter_valid;
  logic [ADC_LANES-1:0][ADC_PAR/4-1:0][SAMPLE_W-1:0] quarter_data;
  logic [ADC_LANES-1:0][ADC_PAR/4-1:0] quarter_sat;

  scv_rate_adapter_halfband #(
      .IN_PAR(ADC_PAR)
  ) u_half (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_data(in.data),
      .in_sat(in.sat),
      .out_valid(half_valid),
      .out_data(half_data),
      .out_sat(half_sat)
  );

  scv_rate_adapter_halfband #(
      .IN_PAR(ADC_PAR / 2)
  ) u_quarter (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(half_valid),
      .in_data(half_data),
      .in_sat(half_sat),
      .out_valid(quarter_valid),
      .out_data(quarter_data),
      .out_sat(quarter_sat)
  );

  // Block assembly
  logic assembled_valid;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] assembled_data;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] assembled_sat;

  scv_rate_adapter_assembler #(
      .ADC_PAR(ADC_PAR)
  ) u_assembler (
      .clk(clk),
      .rst_n(rst_n),
      .rate(control.cfg.rate),
      .half_valid(half_valid),
      .half_data(half_data),
      .half_sat(half_sat),
      .quarter_valid(quarter_valid),
      .quarter_data(quarter_data),
      .quarter_sat(quarter_sat),
      .out_valid(assembled_valid),
      .out_data(assembled_data),
      .out_sat(assembled_sat)
  );

  // Blocks that go on, straight from the input at full rate
  logic full_rate;
  logic block_valid;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] block_data;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] block_sat;

  assign full_rate   = control.cfg.rate == RATE_FULL;
  assign block_valid = full_rate ? in_valid : assembled_valid;
  assign block_data  = full_rate ? in.data : assembled_data;
  assign block_sat   = full_rate ? in.sat : assembled_sat;

  // Drop of blocks in flight across a rate change, applied a cycle ahead of the output registers
  logic flushing;

  scv_rate_flush #(
      .CYCLES(RATE_LATENCY)
  ) u_flush (
      .clk     (clk),
      .rst_n   (rst_n),
      .rate    (control.cfg.rate),
      .flushing(flushing)
  );

  // Power estimate
  logic low_power;
  logic power_valid;
  logic power_sat;
  logic [POWER_W-1:0] power;

  scv_rate_adapter_power #(
      .ADC_PAR(ADC_PAR)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(block_valid),
      .in_data(block_data),
      .in_sat(block_sat),
      .los_threshold(control.ctrl.los_threshold),
      .power_valid(power_valid),
      .power_sat(power_sat),
      .power(power),
      .low_power(low_power)
  );

  // Gain control
  logic gain_update;
  logic [GAIN_W-1:0] gain;

  assign gain_update = power_valid && !flushing;

  scv_rate_adapter_agc u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .power_valid(gain_update),
      .power(power),
      .agc_target(control.cfg.agc_target),
      .rate(control.cfg.rate),
      .agc_run(control.ctrl.agc_run),
      .hold(control.ctrl.hold),
      .cold_start(control.ctrl.cold_start),
      .warm_start(control.ctrl.warm_start),
      .snapshot(control.ctrl.snapshot),
      .promote(control.ctrl.promote),
      .gain(gain),
      .settled(control.agc_settled)
  );

  assign control.agc_gain = gain;

  // Gain copies for the multipliers. Each copy is a cycle behind the gain, and the block is
  // multiplied a cycle later to match. The copies are equal from reset on, and the keep attribute
  // stops synthesis from joining them back into one register that drives every multiplier.
  (* keep *) logic [GAIN_COPIES-1:0][GAIN_W-1:0] gain_copy;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][GAIN_W-1:0] sample_gain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_copy <= {GAIN_COPIES{GAIN_W'(1 << GAIN_FRAC)}};
    end else begin
      gain_copy <= {GAIN_COPIES{gain}};
    end
  end

  always_comb begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        sample_gain[lane][sample] = gain_copy[(lane*ADC_PAR+sample)/GAIN_GROUP];
      end
    end
  end

  // Gain, whose last stage is the output register of the block
  logic out_valid;

  scv_rate_adapter_gain #(
      .ADC_PAR(ADC_PAR),
      .DELAY  (GAIN_DELAY)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(block_valid),
      .in_data(block_data),
      .in_sat(block_sat),
      .gain(sample_gain),
      .drop(flushing),
      .out_valid(out_valid),
      .out_data(out.data),
      .out_sat(out.sat)
  );

  assign out.valid = out_valid;

  // Power and low-power output registers. The low-power flag has a register per sample, kept apart
  // like the gain copies, so that no register drives the flags of a whole block.
  (* keep *) logic [ADC_PAR-1:0] out_low_power;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_low_power <= '0;
      control.power_valid <= 1'b0;
      control.power_sat <= 1'b0;
      control.power <= '0;
    end else begin
      out_low_power <= {ADC_PAR{low_power && !flushing}};
      control.power_valid <= power_valid && !flushing;
      control.power_sat <= power_sat && !flushing;
      control.power <= power;
    end
  end

  assign out.low_power = out_low_power;

endmodule

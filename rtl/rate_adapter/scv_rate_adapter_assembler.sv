// Packs the decimated parts of 2 (/2) or 4 (/4) input blocks into one block of ADC_PAR samples.
// Parts fill the block from sample 0 upward, and the block is valid in the cycle after its last
// part. A change of cfg.rate drops a partly filled block, so the next part starts a new one.
module scv_rate_adapter_assembler
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 128
) (
    input logic clk,
    input logic rst_n,
    input scv_rate_e rate,
    input logic half_valid,
    input logic [ADC_LANES-1:0][ADC_PAR/2-1:0][SAMPLE_W-1:0] half_data,
    input logic [ADC_LANES-1:0][ADC_PAR/2-1:0] half_sat,
    input logic quarter_valid,
    input logic [ADC_LANES-1:0][ADC_PAR/4-1:0][SAMPLE_W-1:0] quarter_data,
    input logic [ADC_LANES-1:0][ADC_PAR/4-1:0] quarter_sat,
    output logic out_valid,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] out_data,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat
);

  localparam int HALF_PAR = ADC_PAR / 2;
  localparam int QUARTER_PAR = ADC_PAR / 4;
  localparam int PART_W = 2;
  localparam logic [PART_W-1:0] HALF_LAST = PART_W'(1);
  localparam logic [PART_W-1:0] QUARTER_LAST = PART_W'(3);

  logic is_half;
  logic is_full;
  logic part_valid;
  logic restart;
  logic last_part;
  scv_rate_e rate_before;
  logic [PART_W-1:0] part_count;
  logic [PART_W-1:0] part_index;

  // Part selection, the unused rate code acts as /4
  assign is_full = rate == RATE_FULL;
  assign is_half = rate == RATE_HALF;
  assign part_valid = is_half ? half_valid : (quarter_valid && !is_full);
  assign restart = rate != rate_before;
  assign part_index = restart ? '0 : part_count;
  assign last_part = part_index == (is_half ? HALF_LAST : QUARTER_LAST);

  // Part counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_before <= RATE_FULL;
      part_count  <= '0;
      out_valid   <= 1'b0;
    end else begin
      rate_before <= rate;
      out_valid   <= part_valid && last_part;
      if (part_valid) begin
        part_count <= last_part ? '0 : part_index + 1'b1;
      end else if (restart || is_full) begin
        part_count <= '0;
      end
    end
  end

  // Block register, written one part at a time
  for (genvar sample = 0; sample < ADC_PAR; sample ++) begin : g_sample
    localparam int HALF_PART = sample / HALF_PAR;
    localparam int QUARTER_PART = sample / QUARTER_PAR;
    logic write;
    logic [ADC_LANES-1:0][SAMPLE_W-1:0] value;
    logic [ADC_LANES-1:0] value_sat;

    assign write = part_valid && (is_half ? part_index == PART_W'(HALF_PART) :
                                            part_index == PART_W'(QUARTER_PART));

    always_ff @(posedge clk) begin
      if (write) begin
        for (int lane = 0; lane < ADC_LANES; lane++) begin
          if (is_half) begin
            value[lane] <= half_data[lane][sample%HALF_PAR];
            value_sat[lane] <= half_sat[lane][sample%HALF_PAR];
          end else begin
            value[lane] <= quarter_data[lane][sample%QUARTER_PAR];
            value_sat[lane] <= quarter_sat[lane][sample%QUARTER_PAR];
          end
        end
      end
    end

    for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_lane
      assign out_data[lane][sample] = value[lane];
      assign out_sat[lane][sample]  = value_sat[lane];
    end
  end

endmodule

// Saturated ADC codes counted per lane into free-running 16-bit counters
module scv_ingest_clip_count
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 128
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] in_sat,
    output logic [ADC_LANES-1:0][COUNT_W-1:0] clip_count,
    output logic clip_event
);

  localparam int TREE_LEVELS = 7;
  localparam int FLAG_W = 2;
  localparam int BLOCK_COUNT_W = FLAG_W + TREE_LEVELS;

  // Input register
  logic valid_q;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] sat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    sat_q <= in_sat;
  end

  // Saturated samples per lane and block
  logic [ADC_LANES-1:0] count_valid;
  logic [ADC_LANES-1:0][BLOCK_COUNT_W-1:0] block_count;

  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_lane
    logic [ADC_PAR-1:0][FLAG_W-1:0] flag;

    for (genvar sample = 0; sample < ADC_PAR; sample ++) begin : g_sample
      assign flag[sample] = {1'b0, sat_q[lane][sample]};
    end

    scv_sum_tree #(
        .SIGNED(1'b1),
        .N(ADC_PAR),
        .W(FLAG_W),
        .LEVELS(TREE_LEVELS),
        .LEVELS_PER_STAGE(2)
    ) u_count (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(valid_q),
        .in_data(flag),
        .out_valid(count_valid[lane]),
        .out_sum(block_count[lane])
    );
  end

  // Counters
  logic block_valid;

  assign block_valid = &count_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_count <= '0;
      clip_event <= 1'b0;
    end else begin
      clip_event <= block_valid && (block_count != '0);
      if (block_valid) begin
        for (int lane = 0; lane < ADC_LANES; lane++) begin
          clip_count[lane] <= clip_count[lane] + COUNT_W'(block_count[lane]);
        end
      end
    end
  end

endmodule

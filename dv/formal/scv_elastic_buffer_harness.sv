// Elastic buffer fed with numbered symbols, for the proof and the simulation
module scv_elastic_buffer_harness
  import scv_pkg::*;
  import scv_timing_pkg::*;
#(
    parameter  int LANES = 9,
    localparam int NUM_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic block_valid,
    input logic [NUM_W-1:0] block_count,
    input scv_timing_symbol_t payload[LANES]
);

  logic [SAMPLE_W-1:0] next_number;
  scv_timing_symbol_t block_symbol[LANES];
  logic out_valid;
  logic [TAG_W-1:0] out_tag;
  scv_timing_symbol_t out_symbol[LANES];
  logic [$clog2(LANES)-1:0] fill;
  logic started = 1'b0;

  // Every run starts in reset
  always_ff @(posedge clk) started <= 1'b1;

  reset_first :
  assume property (@(posedge clk) started || !rst_n);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_number <= '0;
    end else if (block_valid) begin
      next_number <= next_number + SAMPLE_W'(block_count);
    end
  end

  // Lanes past the count carry anything
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      block_symbol[lane] = payload[lane];
      if (lane < block_count) begin
        block_symbol[lane].data[POL_X][0][RE] = next_number + SAMPLE_W'(lane);
      end
    end
  end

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
      .fill(fill)
  );

endmodule

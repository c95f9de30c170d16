// Symbol order and fill bound of the elastic buffer
`include "scv_formal_assert.svh"

module scv_elastic_buffer_checker
  import scv_pkg::*;
  import scv_timing_pkg::*;
#(
    parameter  int LANES  = 65,
    localparam int NUM_W  = $clog2(LANES + 1),
    localparam int FILL_W = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic block_valid,
    input logic [NUM_W-1:0] block_count,
    input scv_timing_symbol_t block_symbol[LANES],
    input scv_timing_symbol_t carry[LANES-1],
    input logic out_valid,
    input logic [TAG_W-1:0] out_tag,
    input logic [TAG_W-1:0] next_tag,
    input scv_timing_symbol_t out_symbol[LANES],
    input logic [FILL_W-1:0] fill
);

  typedef logic [SAMPLE_W-1:0] number_t;

  function automatic number_t number(input scv_timing_symbol_t symbol);
    return symbol.data[POL_X][0][RE];
  endfunction

  number_t symbols_in;
  number_t symbols_out;
  logic [TAG_W-1:0] blocks_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbols_in  <= '0;
      symbols_out <= '0;
      blocks_out  <= '0;
    end else begin
      if (block_valid) begin
        symbols_in <= symbols_in + number_t'(block_count);
      end
      if (out_valid) begin
        symbols_out <= symbols_out + number_t'(LANES);
        blocks_out  <= blocks_out + 1'b1;
      end
    end
  end

  // Stimulus: at most LANES symbols a block, numbered in the first sample word in arrival order
  `SCV_ASSUME(count_range, !block_valid || block_count <= NUM_W'(LANES))

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    `SCV_ASSUME(input_numbered, !block_valid || NUM_W'(lane) >= block_count
        || number(block_symbol[lane]) == symbols_in + number_t'(lane))

    // Every output lane holds the next symbol in order
    `SCV_ASSERT(output_in_order, !out_valid
        || number(out_symbol[lane]) == symbols_out + number_t'(lane))
  end

  // Carried symbols are the newest ones that have not left, oldest first
  for (genvar slot = 0; slot < LANES - 1; slot++) begin : g_slot
    `SCV_ASSERT(carry_in_order, FILL_W'(slot) >= fill
        || number(carry[slot]) == symbols_in - number_t'(fill) + number_t'(slot))
  end

  // Nothing lost or repeated, and the carried fill stays below a block
  `SCV_ASSERT(symbols_conserved,
      symbols_in == symbols_out + (out_valid ? number_t'(LANES) : '0) + number_t'(fill))

  `SCV_ASSERT(fill_bound, fill <= FILL_W'(LANES - 1))

  `SCV_ASSERT(tag_counts_blocks, !out_valid || out_tag == blocks_out)

  `SCV_ASSERT(next_tag_counts_blocks, next_tag == blocks_out + TAG_W'(out_valid))

endmodule

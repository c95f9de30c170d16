// Elastic buffer between the interpolator and the symbol blocks. The new symbols of a block are shifted
// behind the carried ones, a full block of LANES leaves when there are enough, and the rest is carried.
// The fill is the only state that decides anything, and it never exceeds LANES - 1.
module scv_timing_elastic_buffer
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
    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output scv_timing_symbol_t out_symbol[LANES],
    output logic [FILL_W-1:0] fill
);

  localparam int MERGED = 2 * LANES - 1;
  localparam int TOTAL_W = $clog2(MERGED + 1);

  scv_timing_symbol_t carry[LANES-1];
  scv_timing_symbol_t shifted[FILL_W+1][MERGED];
  scv_timing_symbol_t merged[MERGED];
  logic [TOTAL_W-1:0] total;
  logic emit;
  logic [TAG_W-1:0] tag;

  // Fill and emit decision
  assign total = TOTAL_W'(fill) + TOTAL_W'(block_count);
  assign emit  = block_valid && (total >= TOTAL_W'(LANES));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
    end else if (block_valid) begin
      fill <= emit ? FILL_W'(total - TOTAL_W'(LANES)) : FILL_W'(total);
    end
  end

  // New symbols shifted behind the carried ones
  always_comb begin
    for (int slot = 0; slot < MERGED; slot++) begin
      shifted[0][slot] = (slot < LANES) ? block_symbol[slot] : '0;
    end
    for (int bit_index = 0; bit_index < FILL_W; bit_index++) begin
      for (int slot = 0; slot < MERGED; slot++) begin
        if (!fill[bit_index]) begin
          shifted[bit_index+1][slot] = shifted[bit_index][slot];
        end else if (slot >= (1 << bit_index)) begin
          shifted[bit_index+1][slot] = shifted[bit_index][slot-(1<<bit_index)];
        end else begin
          shifted[bit_index+1][slot] = '0;
        end
      end
    end
    for (int slot = 0; slot < MERGED; slot++) begin
      if (slot < LANES - 1 && FILL_W'(slot) < fill) begin
        merged[slot] = carry[slot];
      end else begin
        merged[slot] = shifted[FILL_W][slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid) begin
      for (int slot = 0; slot < LANES - 1; slot++) begin
        carry[slot] <= emit ? merged[LANES+slot] : merged[slot];
      end
    end
  end

  // Output block and tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_tag <= '0;
      tag <= '0;
    end else begin
      out_valid <= emit;
      if (emit) begin
        out_tag <= tag;
        tag <= tag + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int slot = 0; slot < LANES; slot++) begin
        out_symbol[slot] <= merged[slot];
      end
    end
  end

endmodule

// Assertions on the demapper packing and output words
module scv_demapper_checker
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    parameter int OUT_LANES = 64,
    localparam int BUFFER = 2 * OUT_LANES + LANES,
    localparam int FILL_W = $clog2(BUFFER + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [$clog2(LANES+1)-1:0] in_count,
    input logic [FILL_W-1:0] fill,
    input logic [FILL_W-1:0] joined_fill,
    input logic ends_frame,
    input logic first_at_zero,
    input logic first_in_block,
    input logic out_valid,
    input logic out_frame_start,
    input logic [POLS-1:0][OUT_LANES-1:0] out_erasure,
    input logic [POLS-1:0][OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] out_llr
);

  // Packing never overflows
  property no_overflow;
    @(posedge clk) disable iff (!rst_n) in_valid |-> int'(fill) + int'(in_count) <= BUFFER;
  endproperty
  assert property (no_overflow);

  // A frame's first symbol joins at lane 0 or right behind the last symbol of a padded word
  property frame_end_fits;
    @(posedge clk) disable iff (!rst_n) ends_frame |=> fill < FILL_W'(OUT_LANES);
  endproperty
  assert property (frame_end_fits);

  property first_in_lane_zero;
    @(posedge clk) disable iff (!rst_n) first_in_block |-> first_at_zero;
  endproperty
  assert property (first_in_lane_zero);

  property start_with_valid;
    @(posedge clk) disable iff (!rst_n) out_frame_start |-> out_valid;
  endproperty
  assert property (start_with_valid);

  property quiet_in_reset;
    @(posedge clk) !rst_n |=> !out_valid;
  endproperty
  assert property (quiet_in_reset);

  // Erasure implies LLR 0
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar i = 0; i < OUT_LANES; i++) begin : g_lane
      property erased_is_zero;
        @(posedge clk) disable iff (!rst_n) out_valid && out_erasure[p][i] |-> out_llr[p][i] == '0;
      endproperty
      assert property (erased_is_zero);
    end
  end

endmodule

// Assertions on the demapper packing and output words
module scv_demapper_checker
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    parameter int OUT_LANES = 64,
    localparam int RANK_W = $clog2(LANES + 1),
    localparam int RING = 4 * OUT_LANES,
    localparam int RING_W = $clog2(RING)
) (
    input logic clk,
    input logic rst_n,
    input logic rank_valid,
    input logic [LANES-1:0] rank_payload,
    input logic [LANES-1:0] rank_first,
    input logic [LANES-1:0] rank_last,
    input logic [LANES-1:0][RANK_W-1:0] rank_lane,
    input logic [RING_W-1:0] tail,
    input logic [RING_W:0] span_padded,
    input logic [LANES-1:0] first_next,
    input logic out_valid,
    input logic out_frame_start,
    input logic [POLS-1:0][OUT_LANES-1:0] out_erasure,
    input logic [POLS-1:0][OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] out_llr
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam int OFFSET_W = $clog2(OUT_LANES);

  // The ring never overflows
  property no_overflow;
    @(posedge clk) disable iff (!armed || !rst_n) int'(span_padded) <= RING;
  endproperty
  assert property (no_overflow);

  // Frame structure that the packing relies on
  logic payload_after_last;

  always_comb begin
    logic seen;
    seen = 1'b0;
    payload_after_last = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      payload_after_last |= seen && rank_payload[j];
      seen |= rank_payload[j] && rank_last[j];
    end
  end

  property last_ends_block;
    @(posedge clk) disable iff (!armed || !rst_n) rank_valid |-> !payload_after_last;
  endproperty
  assert property (last_ends_block);

  property one_first_a_block;
    @(posedge clk) disable iff (!armed || !rst_n) rank_valid |-> $onehot0(
        rank_first
    );
  endproperty
  assert property (one_first_a_block);

  // A frame's first payload symbol lands in lane 0 of a word
  for (genvar j = 0; j < LANES; j++) begin : g_lane_in
    property first_in_lane_zero;
      @(posedge clk) disable iff (!armed || !rst_n)
          first_next[j] |-> OFFSET_W'(tail + RING_W'(rank_lane[j])) == '0;
    endproperty
    assert property (first_in_lane_zero);
  end

  property start_with_valid;
    @(posedge clk) disable iff (!armed || !rst_n) out_frame_start |-> out_valid;
  endproperty
  assert property (start_with_valid);

  property quiet_in_reset;
    @(posedge clk) disable iff (!armed) !rst_n |=> !out_valid;
  endproperty
  assert property (quiet_in_reset);

  // Erased lanes carry LLR 0, kept lanes a decision
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar i = 0; i < OUT_LANES; i++) begin : g_lane
      property erased_is_zero;
        @(posedge clk) disable iff (!armed || !rst_n) out_valid && out_erasure[p][i] |-> out_llr[p][i] == '0;
      endproperty
      assert property (erased_is_zero);

      property kept_is_decided;
        @(posedge clk) disable iff (!armed || !rst_n) out_valid && !out_erasure[p][i] |-> out_llr[p][i][0] != '0;
      endproperty
      assert property (kept_is_decided);
    end
  end

endmodule

// Payload ranks of a block. We register the flags, then count the payload lanes before each lane by a
// pipelined prefix sum over doubling spans, three spans in the first stage (sums of at most three bits)
// and two in each later one. Ranks and count leave a stage ahead of the LLRs.
module scv_demapper_rank
  import scv_pkg::*;
#(
    parameter  int LANES  = 65,
    localparam int RANK_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input scv_flags_t [LANES-1:0] in_flags,

    output logic out_valid,
    output logic [LANES-1:0] out_payload,
    output logic [LANES-1:0] out_first,
    output logic [LANES-1:0] out_last,
    output logic [LANES-1:0][RANK_W-1:0] out_rank,
    output logic [RANK_W-1:0] out_count
);

  localparam int STAGES = 4;
  localparam int LEVELS = $clog2(LANES);

  typedef logic [RANK_W-1:0] count_t;

  if (LEVELS > 7) begin : g_too_wide
    $error("scv_demapper_rank: the prefix stages cover at most 128 lanes");
  end

  // Inclusive sums over doubling spans, levels from..to-1
  function automatic count_t [LANES-1:0] add_spans(input count_t [LANES-1:0] sums, input int from,
                                                   input int to);
    count_t [LANES-1:0] result;
    count_t [LANES-1:0] previous;
    result = sums;
    for (int level = from; level < to && level < LEVELS; level++) begin
      previous = result;
      for (int j = 1 << level; j < LANES; j++) begin
        result[j] = previous[j] + previous[j-(1<<level)];
      end
    end
    return result;
  endfunction

  logic [STAGES:1] valid;
  logic [STAGES:1][LANES-1:0] payload;
  logic [STAGES:1][LANES-1:0] first;
  logic [STAGES:1][LANES-1:0] last;
  count_t [STAGES:2][LANES-1:0] sums;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  // Flags of the frame, taken from X
  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      payload[1][j] <= in_flags[j].payload;
      first[1][j] <= in_flags[j].frame_first;
      last[1][j] <= in_flags[j].frame_last;
    end
  end

  for (genvar k = 2; k <= STAGES; k++) begin : g_flags
    always_ff @(posedge clk) begin
      payload[k] <= payload[k-1];
      first[k] <= first[k-1];
      last[k] <= last[k-1];
    end
  end

  // Prefix sums
  always_ff @(posedge clk) begin
    count_t [LANES-1:0] ones;
    for (int j = 0; j < LANES; j++) begin
      ones[j] = count_t'(payload[1][j]);
    end
    sums[2] <= add_spans(ones, 0, 3);
    sums[3] <= add_spans(sums[2], 3, 5);
    sums[4] <= add_spans(sums[3], 5, 7);
  end

  assign out_valid = valid[STAGES];
  assign out_payload = payload[STAGES];
  assign out_first = first[STAGES];
  assign out_last = last[STAGES];
  assign out_count = sums[STAGES][LANES-1];

  always_comb begin
    out_rank[0] = '0;
    for (int j = 1; j < LANES; j++) begin
      out_rank[j] = sums[STAGES][j-1];
    end
  end

endmodule

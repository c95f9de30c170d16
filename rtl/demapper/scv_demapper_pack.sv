// Payload packing. Payload lanes are compacted, appended to the packing buffer and leave as words of
// OUT_LANES symbols per polarization. A frame's last word is padded with erased lanes and takes only
// the symbols up to the frame's last, so the next frame starts at lane 0 of a new word.
module scv_demapper_pack
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    parameter int OUT_LANES = 64,
    localparam int RANK_W = $clog2(LANES + 1),
    localparam int BUFFER = 2 * OUT_LANES + LANES,
    localparam int FILL_W = $clog2(BUFFER + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [LANES-1:0] in_payload,
    input logic [LANES-1:0] in_first,
    input logic [LANES-1:0] in_last,
    input logic [LANES-1:0][RANK_W-1:0] in_rank,
    input logic [RANK_W-1:0] in_count,
    input logic [POLS-1:0][LANES-1:0] in_erasure,
    input logic [POLS-1:0][LANES-1:0][LLRS-1:0][LLR_W-1:0] in_llr,

    output logic out_valid,
    output logic out_frame_start,
    output logic [POLS-1:0][OUT_LANES-1:0] out_erasure,
    output logic [POLS-1:0][OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] out_llr
);

  typedef struct packed {
    logic first;
    logic last;
    logic [POLS-1:0] erasure;
    logic [POLS-1:0][LLRS-1:0][LLR_W-1:0] llr;
  } entry_t;

  entry_t [BUFFER-1:0] buffer;
  logic [FILL_W-1:0] fill;
  logic first_pending;

  // Compact the payload lanes and mark a frame's first payload symbol
  entry_t [LANES-1:0] compact;
  logic first_pending_d;

  always_comb begin
    logic pending;
    pending = first_pending;
    compact = '0;
    for (int j = 0; j < LANES; j++) begin
      if (in_first[j]) begin
        pending = 1'b1;
      end
      if (in_payload[j]) begin
        compact[in_rank[j]].first = pending;
        compact[in_rank[j]].last  = in_last[j];
        for (int p = 0; p < POLS; p++) begin
          compact[in_rank[j]].erasure[p] = in_erasure[p][j];
          compact[in_rank[j]].llr[p] = in_llr[p][j];
        end
        pending = 1'b0;
      end
    end
    first_pending_d = in_valid ? pending : first_pending;
  end

  // Append behind the carried symbols
  entry_t [BUFFER-1:0] joined;
  logic   [FILL_W-1:0] joined_fill;

  always_comb begin
    joined = buffer;
    joined_fill = fill;
    if (in_valid) begin
      joined_fill = fill + FILL_W'(in_count);
      for (int i = 0; i < BUFFER; i++) begin
        if (FILL_W'(i) >= fill && FILL_W'(i) < joined_fill) begin
          joined[i] = compact[RANK_W'(FILL_W'(i)-fill)];
        end
      end
    end
  end

  // A word leaves when it is full or when it holds the end of a frame
  logic ends_frame;
  logic [OUT_LANES-1:0] used;
  logic [FILL_W-1:0] taken;

  always_comb begin
    logic seen;
    seen = 1'b0;
    ends_frame = 1'b0;
    taken = FILL_W'(OUT_LANES);
    for (int i = 0; i < OUT_LANES; i++) begin
      used[i] = FILL_W'(i) < joined_fill && !seen;
      if (used[i] && joined[i].last) begin
        seen = 1'b1;
        ends_frame = 1'b1;
        taken = FILL_W'(i + 1);
      end
    end
  end

  logic emit;

  assign emit = ends_frame || joined_fill >= FILL_W'(OUT_LANES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      first_pending <= 1'b0;
      out_valid <= 1'b0;
      out_frame_start <= 1'b0;
    end else begin
      first_pending <= first_pending_d;
      out_valid <= emit;
      out_frame_start <= emit && joined[0].first;
      fill <= emit ? joined_fill - taken : joined_fill;
    end
  end

  // The next frame's first symbols can already sit behind a padded word, so the buffer moves by
  // the number of symbols the word took
  always_ff @(posedge clk) begin
    if (emit) begin
      for (int i = 0; i < BUFFER; i++) begin
        buffer[i] <= (FILL_W'(i) + taken < FILL_W'(BUFFER)) ? joined[FILL_W'(i)+taken] : '0;
      end
    end else begin
      buffer <= joined;
    end
  end

  // Output word, padded lanes are erased with LLR 0
  always_ff @(posedge clk) begin
    for (int i = 0; i < OUT_LANES; i++) begin
      for (int p = 0; p < POLS; p++) begin
        out_erasure[p][i] <= used[i] ? joined[i].erasure[p] : 1'b1;
        out_llr[p][i] <= used[i] ? joined[i].llr[p] : '0;
      end
    end
  end

endmodule

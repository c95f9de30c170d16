// Payload packing into OUT_LANES-symbol words per polarization. We write the payload into a ring of
// four word slots, and a word leaves from the head slot once the tail has passed its end. After a
// frame's last symbol the tail skips to the next slot, so that word is padded with erased lanes. The
// pointers run a stage ahead on the ranks, and the data stage only shifts lanes to their ring places.
module scv_demapper_pack
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    parameter int OUT_LANES = 64,
    localparam int RANK_W = $clog2(LANES + 1),
    localparam int SLOTS = 4,
    localparam int RING = SLOTS * OUT_LANES,
    localparam int RING_W = $clog2(RING),
    localparam int OFFSET_W = $clog2(OUT_LANES),
    localparam int SPAN_W = RING_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Flags and ranks, one stage ahead of the LLRs
    input logic rank_valid,
    input logic [LANES-1:0] rank_payload,
    input logic [LANES-1:0] rank_first,
    input logic [LANES-1:0] rank_last,
    input logic [LANES-1:0][RANK_W-1:0] rank_lane,
    input logic [RANK_W-1:0] rank_count,

    input logic [POLS-1:0][LANES-1:0] in_erasure,
    input logic [POLS-1:0][LANES-1:0][LLRS-1:0][LLR_W-1:0] in_llr,

    output logic out_valid,
    output logic out_frame_start,
    output logic [POLS-1:0][OUT_LANES-1:0] out_erasure,
    output logic [POLS-1:0][OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] out_llr
);

  if (OUT_LANES != 1 << OFFSET_W || LANES > OUT_LANES + 1) begin : g_bad_size
    $error("scv_demapper_pack: OUT_LANES must be a power of two and LANES at most OUT_LANES + 1");
  end

  typedef logic [RING_W-1:0] position_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [OFFSET_W:0] used_t;

  typedef struct packed {
    logic erasure;
    logic [LLRS-1:0][LLR_W-1:0] llr;
  } symbol_t;

  typedef struct packed {
    logic valid;
    logic first;
    position_t shift;
    symbol_t [POLS-1:0] symbol;
  } element_t;

  function automatic position_t round_up(input position_t position);
    return position_t'({
      position[RING_W-1:OFFSET_W] + (RING_W - OFFSET_W)'(|position[OFFSET_W-1:0]), OFFSET_W'(0)
    });
  endfunction

  // Control state: the span runs from the start of the head slot to the tail
  position_t tail;
  span_t span;
  logic [1:0] head;
  logic first_pending;
  used_t [SLOTS-1:0] slot_used;

  // Block summary
  logic has_last;
  logic has_first;
  logic [RANK_W-1:0] first_rank;

  always_comb begin
    has_last   = rank_valid && |(rank_payload & rank_last);
    has_first  = rank_valid && |rank_first;
    first_rank = '0;
    for (int j = 0; j < LANES; j++) begin
      first_rank |= rank_first[j] ? rank_lane[j] : '0;
    end
  end

  // Pointer updates. A block never holds payload after a frame's last symbol (the next frame's first
  // payload comes 66 symbols later), so the skip to the next slot can follow the whole block.
  logic [RANK_W-1:0] added;
  position_t tail_filled;
  position_t tail_next;
  position_t pad;
  span_t span_filled;
  span_t span_padded;
  logic emit;
  logic [1:0] last_slot;
  used_t last_used;
  used_t word_used;

  always_comb begin
    added = rank_valid ? rank_count : '0;
    tail_filled = tail + position_t'(added);
    tail_next = has_last ? round_up(tail_filled) : tail_filled;
    span_filled = span + span_t'(added);
    pad = tail_next - tail_filled;
    span_padded = span_filled + span_t'(pad);
    emit = span_padded >= span_t'(OUT_LANES);

    last_slot = 2'((tail_filled - position_t'(1)) >> OFFSET_W);
    last_used = tail_filled[OFFSET_W-1:0] == '0 ? used_t'(OUT_LANES) : used_t'(tail_filled[OFFSET_W-1:0]);
    word_used = has_last && last_slot == head ? last_used : slot_used[head];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
      span <= '0;
      head <= '0;
      first_pending <= 1'b0;
      slot_used <= {SLOTS{used_t'(OUT_LANES)}};
    end else begin
      tail <= tail_next;
      span <= emit ? span_padded - span_t'(OUT_LANES) : span_padded;
      head <= head + 2'(emit);
      if (rank_valid) begin
        first_pending <= has_first ? first_rank == rank_count : first_pending && rank_count == '0;
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (emit && head == 2'(s)) begin
          slot_used[s] <= used_t'(OUT_LANES);
        end else if (has_last && last_slot == 2'(s)) begin
          slot_used[s] <= last_used;
        end
      end
    end
  end

  // Lane moves and word control for the data stage
  logic [LANES-1:0] first_next;
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_first;
  position_t [LANES-1:0] lane_shift;
  logic word_valid;
  logic [1:0] word_slot;
  logic [OUT_LANES-1:0] word_pad;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      first_next[j] = rank_valid && rank_payload[j]
          && ((first_pending && rank_lane[j] == '0) || (has_first && rank_lane[j] == first_rank));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= '0;
      word_valid <= 1'b0;
    end else begin
      lane_valid <= rank_valid ? rank_payload : '0;
      word_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      lane_first[j] <= first_next[j];
      lane_shift[j] <= tail + position_t'(rank_lane[j]) - position_t'(j);
    end
    word_slot <= head;
    for (int i = 0; i < OUT_LANES; i++) begin
      word_pad[i] <= used_t'(i) >= word_used;
    end
  end

  // Each lane moves right by its shift, one bit per level and lowest bit first. The moves keep the
  // lanes in order and two lanes never meet, so every level is a row of two-input multiplexers.
  for (genvar l = 0; l <= RING_W; l++) begin : g_shift
    element_t [RING-1:0] element;

    if (l == 0) begin : g_load
      always_comb begin
        element = '0;
        for (int j = 0; j < LANES; j++) begin
          element[j].valid = lane_valid[j];
          element[j].first = lane_first[j];
          element[j].shift = lane_shift[j];
          for (int p = 0; p < POLS; p++) begin
            element[j].symbol[p].erasure = in_erasure[p][j];
            element[j].symbol[p].llr = in_llr[p][j];
          end
        end
      end
    end else begin : g_move
      always_comb begin
        for (int e = 0; e < RING; e++) begin
          element_t arriving;
          element_t staying;
          arriving = g_shift[l-1].element[position_t'(e-(1<<(l-1)))];
          staying  = g_shift[l-1].element[e];
          if (arriving.valid && arriving.shift[l-1]) begin
            element[e] = arriving;
          end else begin
            element[e] = staying;
            element[e].valid = staying.valid && !staying.shift[l-1];
          end
        end
      end
    end
  end

  element_t [RING-1:0] image;
  logic [SLOTS-1:0] slot_first;

  assign image = g_shift[RING_W].element;

  // Frame start of the word, from lane 0 of its slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_first <= '0;
      out_valid <= 1'b0;
      out_frame_start <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (image[s*OUT_LANES].valid) begin
          slot_first[s] <= image[s*OUT_LANES].first;
        end
      end
      out_valid <= word_valid;
      out_frame_start <= word_valid && (image[{word_slot, OFFSET_W'(0)}].valid ?
          image[{word_slot, OFFSET_W'(0)}].first : slot_first[word_slot]);
    end
  end

  // Ring and output word, one per polarization. A lane written in this cycle is taken from the
  // shifter, and padded lanes are erased with LLR 0.
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    symbol_t [RING-1:0] ring;

    always_ff @(posedge clk) begin
      for (int e = 0; e < RING; e++) begin
        if (image[e].valid) begin
          ring[e] <= image[e].symbol[p];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < OUT_LANES; i++) begin
        symbol_t symbol;
        symbol = image[{word_slot, OFFSET_W'(i)}].valid ? image[{word_slot, OFFSET_W'(i)}].symbol[p]
            : ring[{word_slot, OFFSET_W'(i)}];
        out_erasure[p][i] <= word_pad[i] || symbol.erasure;
        out_llr[p][i] <= word_pad[i] ? '0 : symbol.llr;
      end
    end
  end

endmodule

// Training-word correlator. Every lane of a block is tried as the last training symbol, against both
// training words on both polarizations and all four quadrant offsets, on the hard decisions. The
// block result names the first lane that passes the detection threshold and, separately, the scores
// at the lane where the flywheel expects the word.
module scv_frame_correlator
  import scv_pkg::*;
  import scv_frame_pilot_pkg::*;
#(
    parameter  int LANES  = 65,
    localparam int LANE_W = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic bpsk,

    input logic in_valid,
    input logic [POLS-1:0][LANES-1:0][1:0] in_decision,
    input logic [POS_W-1:0] in_pos,

    output logic detect,
    output logic detect_warm,
    output logic [LANE_W-1:0] detect_lane,
    output logic detect_swap,
    output logic [POLS-1:0][1:0] detect_offset,
    output logic expect_here,
    output logic [1:0][SCORE_W-1:0] expect_score,
    output logic [1:0][POLS-1:0][1:0] expect_offset
);

  localparam int HIST_LEN = TRAIN_LEN - 1;
  localparam int WINDOW = HIST_LEN + LANES;
  localparam int WORDS = 2;
  localparam int OFFSETS = 4;

  function automatic logic [COUNT7_W-1:0] popcount64(input logic [TRAIN_LEN-1:0] bits);
    logic [7:0][3:0] group;
    logic [3:0][4:0] pair;
    logic [1:0][5:0] quad;
    for (int g = 0; g < 8; g++) begin
      group[g] = '0;
      for (int b = 0; b < 8; b++) begin
        group[g] = group[g] + 4'(bits[8*g+b]);
      end
    end
    for (int g = 0; g < 4; g++) begin
      pair[g] = 5'(group[2*g]) + 5'(group[2*g+1]);
    end
    for (int g = 0; g < 2; g++) begin
      quad[g] = 6'(pair[2*g]) + 6'(pair[2*g+1]);
    end
    return COUNT7_W'(quad[0]) + COUNT7_W'(quad[1]);
  endfunction

  // Decision history
  logic [POLS-1:0][HIST_LEN-1:0][1:0] history;
  logic [POLS-1:0][  WINDOW-1:0][1:0] window;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < WINDOW; k++) begin
        window[p][k] = (k < HIST_LEN) ? history[p][k] : in_decision[p][k-HIST_LEN];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < HIST_LEN; k++) begin
          history[p][k] <= window[p][k+LANES];
        end
      end
    end
  end

  // Expected quadrants of both words
  logic [WORDS-1:0][TRAIN_LEN-1:0][1:0] expected;

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      for (int k = 0; k < TRAIN_LEN; k++) begin
        expected[w][k] = label_quadrant(training_label(w[0], k), bpsk);
      end
    end
  end

  // Match counts
  logic [LANES-1:0][POLS-1:0][WORDS-1:0][OFFSETS-1:0][COUNT7_W-1:0] count_q;
  logic [POS_W-1:0] pos_1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      for (int p = 0; p < POLS; p++) begin
        for (int w = 0; w < WORDS; w++) begin
          for (int o = 0; o < OFFSETS; o++) begin
            logic [TRAIN_LEN-1:0] match;
            for (int k = 0; k < TRAIN_LEN; k++) begin
              match[k] = (window[p][j+k] - expected[w][k]) == 2'(o);
            end
            count_q[j][p][w][o] <= popcount64(match);
          end
        end
      end
    end
    pos_1 <= in_pos;
  end

  // Best offset per stream and word, lowest offset on a tie
  logic [LANES-1:0][POLS-1:0][WORDS-1:0][COUNT7_W-1:0] best_q;
  logic [LANES-1:0][POLS-1:0][WORDS-1:0][1:0] best_offset_q;
  logic [POS_W-1:0] pos_2;

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      for (int p = 0; p < POLS; p++) begin
        for (int w = 0; w < WORDS; w++) begin
          logic [COUNT7_W-1:0] low_count;
          logic [COUNT7_W-1:0] high_count;
          logic [1:0] low_offset;
          logic [1:0] high_offset;
          low_offset  = (count_q[j][p][w][1] > count_q[j][p][w][0]) ? 2'd1 : 2'd0;
          low_count   = count_q[j][p][w][low_offset];
          high_offset = (count_q[j][p][w][3] > count_q[j][p][w][2]) ? 2'd3 : 2'd2;
          high_count  = count_q[j][p][w][high_offset];
          best_q[j][p][w] <= (high_count > low_count) ? high_count : low_count;
          best_offset_q[j][p][w] <= (high_count > low_count) ? high_offset : low_offset;
        end
      end
    end
    pos_2 <= pos_1;
  end

  // Hypotheses per lane: straight (X on word X) or swapped (X on word Y)
  logic [LANES-1:0][1:0][SCORE_W-1:0] score_q;
  logic [LANES-1:0][1:0][POLS-1:0][1:0] offset_q;
  logic [POS_W-1:0] pos_3;

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      score_q[j][0] <= SCORE_W'(best_q[j][POL_X][0]) + SCORE_W'(best_q[j][POL_Y][1]);
      score_q[j][1] <= SCORE_W'(best_q[j][POL_Y][0]) + SCORE_W'(best_q[j][POL_X][1]);
      offset_q[j][0][POL_X] <= best_offset_q[j][POL_X][0];
      offset_q[j][0][POL_Y] <= best_offset_q[j][POL_Y][1];
      offset_q[j][1][POL_X] <= best_offset_q[j][POL_Y][0];
      offset_q[j][1][POL_Y] <= best_offset_q[j][POL_X][1];
    end
    pos_3 <= pos_2;
  end

  // First detecting lane, straight hypothesis on a tie
  logic found;
  logic found_warm;
  logic [LANE_W-1:0] found_lane;
  logic found_swap;
  logic [POLS-1:0][1:0] found_offset;

  always_comb begin
    found = 1'b0;
    found_warm = 1'b0;
    found_lane = '0;
    found_swap = 1'b0;
    found_offset = '0;
    for (int j = LANES - 1; j >= 0; j--) begin
      logic swap;
      logic [SCORE_W-1:0] score;
      swap  = score_q[j][1] > score_q[j][0];
      score = score_q[j][swap];
      if (score >= SCORE_W'(TH_COLD)) begin
        found = 1'b1;
        found_warm = score >= SCORE_W'(TH_WARM);
        found_lane = LANE_W'(j);
        found_swap = swap;
        found_offset = offset_q[j][swap];
      end
    end
  end

  // Lane where the flywheel expects the last training symbol
  logic [POS_W-1:0] expect_index;
  logic [1:0][SCORE_W-1:0] lane_score;
  logic [1:0][POLS-1:0][1:0] lane_offset;

  assign expect_index = POS_W'(TW_LAST) - pos_3;

  always_comb begin
    lane_score  = score_q[0];
    lane_offset = offset_q[0];
    for (int j = 1; j < LANES; j++) begin
      if (expect_index == POS_W'(j)) begin
        lane_score  = score_q[j];
        lane_offset = offset_q[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    detect <= found;
    detect_warm <= found_warm;
    detect_lane <= found_lane;
    detect_swap <= found_swap;
    detect_offset <= found_offset;
    expect_here <= expect_index < POS_W'(LANES);
    expect_score <= lane_score;
    expect_offset <= lane_offset;
  end

endmodule

// Final rotation and LLRs of every symbol of a block, five register stages. In a frame decoded
// differentially the last stage turns the absolute LLRs of each symbol and the one before it into the
// LLRs of their difference.
module scv_demapper_llr
  import scv_pkg::*;
  import scv_demapper_table_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic bpsk,
    input logic diff_decode,
    input logic [POLS-1:0][7:0] llr_scale,

    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] in_phase,
    input scv_flags_t [POLS-1:0][LANES-1:0] in_flags,

    output logic [POLS-1:0][LANES-1:0] out_erasure,
    output logic [POLS-1:0][LANES-1:0][LLRS-1:0][LLR_W-1:0] out_llr
);

  localparam int STAGES = 5;
  localparam int A_W = SYM_W + 1;
  localparam int C_W = ROT_FRAC + 2;
  localparam int P_W = A_W + C_W + 1;
  localparam int Y_W = A_W + 1;
  localparam int S_W = Y_W + 9;
  localparam int LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int GROUP = 8;
  localparam int GROUPS = (LANES + GROUP - 1) / GROUP;

  typedef logic [ROT_STEPS-1:0][C_W-1:0] table_t;

  // Table sums for the three-multiplier form
  function automatic table_t table_sum(input bit subtract);
    table_t result;
    for (int k = 0; k < ROT_STEPS; k++) begin
      result[k] = subtract ? C_W'(ROT_COS[k]) - C_W'(ROT_SIN[k]) : C_W'(ROT_COS[k]) + C_W'(ROT_SIN[k]);
    end
    return result;
  endfunction

  localparam table_t COS_PLUS_SIN = table_sum(1'b0);
  localparam table_t COS_MINUS_SIN = table_sum(1'b1);

  logic [POLS-1:0][LANES-1:0] erasure[STAGES:1];

  // Decoding mode of every lane, switched at the frame's first symbol
  logic [STAGES-1:1] valid;
  logic [LANES-1:0] differential[STAGES-1:1];
  logic mode;
  logic [LANES-1:0] lane_mode;
  logic frame_starts;

  always_comb begin
    frame_starts = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      frame_starts = frame_starts || in_flags[POL_X][j].frame_first;
      lane_mode[j] = frame_starts ? diff_decode : mode;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode  <= 1'b0;
      valid <= '0;
    end else begin
      if (in_valid && frame_starts) begin
        mode <= diff_decode;
      end
      valid <= {valid[STAGES-2:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    differential[1] <= lane_mode;
    for (int k = 2; k < STAGES; k++) begin
      differential[k] <= differential[k-1];
    end
  end

  // Quarter turn by swap and negation, fine angle from the table
  logic signed [POLS-1:0][LANES-1:0][A_W-1:0] re_1;
  logic signed [POLS-1:0][LANES-1:0][A_W-1:0] im_1;
  logic signed [POLS-1:0][LANES-1:0][A_W:0] sum_1;
  logic [POLS-1:0][LANES-1:0][C_W-1:0] cos_1;
  logic [POLS-1:0][LANES-1:0][C_W-1:0] cos_plus_sin_1;
  logic signed [POLS-1:0][LANES-1:0][C_W-1:0] cos_minus_sin_1;

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        logic signed [A_W-1:0] re;
        logic signed [A_W-1:0] im;
        logic signed [A_W-1:0] a;
        logic signed [A_W-1:0] b;
        logic [7:0] fine;
        re = A_W'($signed(in_data[p][j][RE]));
        im = A_W'($signed(in_data[p][j][IM]));
        case (in_phase[p][j][PHASE_W-1-:2])
          2'd0: begin
            a = re;
            b = im;
          end
          2'd1: begin
            a = im;
            b = -re;
          end
          2'd2: begin
            a = -re;
            b = -im;
          end
          default: begin
            a = -im;
            b = re;
          end
        endcase
        fine = in_phase[p][j][7:0];
        re_1[p][j] <= a;
        im_1[p][j] <= b;
        sum_1[p][j] <= (A_W + 1)'(a) + (A_W + 1)'(b);
        cos_1[p][j] <= C_W'(ROT_COS[fine]);
        cos_plus_sin_1[p][j] <= COS_PLUS_SIN[fine];
        cos_minus_sin_1[p][j] <= COS_MINUS_SIN[fine];
      end
    end
  end

  // Erasure flags
  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        erasure[1][p][j] <= in_flags[p][j].sat || in_flags[p][j].burst || in_flags[p][j].low_power ||
            in_flags[p][j].erased;
      end
    end
  end

  for (genvar k = 2; k < STAGES; k++) begin : g_erasure
    always_ff @(posedge clk) begin
      erasure[k] <= erasure[k-1];
    end
  end

  // Three-multiplier rotation by the fine angle
  logic signed [POLS-1:0][LANES-1:0][P_W-1:0] k1_2;
  logic signed [POLS-1:0][LANES-1:0][P_W-1:0] k2_2;
  logic signed [POLS-1:0][LANES-1:0][P_W-1:0] k3_2;

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        k1_2[p][j] <= P_W'($signed(sum_1[p][j])) * P_W'($signed({1'b0, cos_1[p][j]}));
        k2_2[p][j] <= P_W'($signed(re_1[p][j])) * P_W'($signed({1'b0, cos_plus_sin_1[p][j]}));
        k3_2[p][j] <= P_W'($signed(im_1[p][j])) * P_W'($signed(cos_minus_sin_1[p][j]));
      end
    end
  end

  // Rotated symbol, rounded back to symbol units
  logic signed [POLS-1:0][LANES-1:0][IQ-1:0][Y_W-1:0] rotated_3;

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        logic signed [P_W-1:0] real_part;
        logic signed [P_W-1:0] imag_part;
        real_part = $signed(k1_2[p][j]) - $signed(k3_2[p][j]) + P_W'(1 << (ROT_FRAC - 1));
        imag_part = $signed(k1_2[p][j]) - $signed(k2_2[p][j]) + P_W'(1 << (ROT_FRAC - 1));
        rotated_3[p][j][RE] <= Y_W'(real_part >>> ROT_FRAC);
        rotated_3[p][j][IM] <= Y_W'(imag_part >>> ROT_FRAC);
      end
    end
  end

  // The noise scale comes from a port and reaches every multiplier of the block, so we register it
  // and keep one copy per group of lanes.
  logic [GROUPS-1:0][POLS-1:0][7:0] scale_3;

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      scale_3[g] <= llr_scale;
    end
  end

  // Noise scaling
  logic signed [POLS-1:0][LANES-1:0][IQ-1:0][S_W-1:0] scaled_4;
  logic [POLS-1:0][LANES-1:0][IQ-1:0] negative_4;

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        for (int d = 0; d < IQ; d++) begin
          scaled_4[p][j][d] <= S_W'($signed(rotated_3[p][j][d])) *
              S_W'($signed({1'b0, scale_3[j/GROUP][p]}));
          negative_4[p][j][d] <= rotated_3[p][j][d][Y_W-1];
        end
      end
    end
  end

  // Round and saturate
  logic [POLS-1:0][LANES-1:0][LLRS-1:0][LLR_W-1:0] absolute;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        for (int d = 0; d < IQ; d++) begin
          logic signed [S_W-1:0] level;
          level = ($signed(scaled_4[p][j][d]) + S_W'(512)) >>> 10;
          if (erasure[4][p][j] || (bpsk && d == IM)) begin
            absolute[p][j][d] = '0;
          end else if (level > S_W'(LLR_MAX)) begin
            absolute[p][j][d] = LLR_W'(LLR_MAX);
          end else if (level < -S_W'(LLR_MAX)) begin
            absolute[p][j][d] = LLR_W'(-LLR_MAX);
          end else if (level == '0) begin
            // Zero is kept for erased lanes, so a small value leaves as +1 or -1. The sign comes from
            // the rotated value, because a scale of 0 leaves no sign in the product.
            absolute[p][j][d] = negative_4[p][j][d] ? LLR_W'(-1) : LLR_W'(1);
          end else begin
            absolute[p][j][d] = LLR_W'(level);
          end
        end
      end
    end
  end

  // Last symbol of the previous valid block, the reference of lane 0
  logic [POLS-1:0][LLRS-1:0][LLR_W-1:0] carry_llr;
  logic [POLS-1:0] carry_erased;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_llr <= '0;
      carry_erased <= '1;
    end else if (valid[4]) begin
      for (int p = 0; p < POLS; p++) begin
        carry_llr[p] <= absolute[p][LANES-1];
        carry_erased[p] <= erasure[4][p][LANES-1];
      end
    end
  end

  // Difference of two hard quadrants, as sure as the weaker of their four decisions
  function automatic logic [LLR_W-1:0] magnitude(input logic [LLR_W-1:0] value);
    return value[LLR_W-1] ? -value : value;
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        logic [LLRS-1:0][LLR_W-1:0] previous;
        logic erased_previous;
        logic [1:0] quadrant;
        logic [1:0] quadrant_previous;
        logic [1:0] step;
        logic [LLRS-1:0] bits;
        logic [LLR_W-1:0] size;
        previous = j == 0 ? carry_llr[p] : absolute[p][(j+LANES-1)%LANES];
        erased_previous = j == 0 ? carry_erased[p] : erasure[4][p][(j+LANES-1)%LANES];
        quadrant = {absolute[p][j][1][LLR_W-1],
                    absolute[p][j][0][LLR_W-1] ^ absolute[p][j][1][LLR_W-1]};
        quadrant_previous = {previous[1][LLR_W-1], previous[0][LLR_W-1] ^ previous[1][LLR_W-1]};
        step = quadrant - quadrant_previous;
        bits = {step[1], bpsk ? step[0] : step[1] ^ step[0]};
        size = magnitude(absolute[p][j][0]);
        if (magnitude(previous[0]) < size) size = magnitude(previous[0]);
        if (!bpsk && magnitude(absolute[p][j][1]) < size) size = magnitude(absolute[p][j][1]);
        if (!bpsk && magnitude(previous[1]) < size) size = magnitude(previous[1]);
        if (!differential[4][j]) begin
          out_llr[p][j] <= absolute[p][j];
          erasure[5][p][j] <= erasure[4][p][j];
        end else if (erasure[4][p][j] || erased_previous) begin
          out_llr[p][j] <= '0;
          erasure[5][p][j] <= 1'b1;
        end else begin
          out_llr[p][j][0] <= bits[0] ? -size : size;
          out_llr[p][j][1] <= bpsk ? '0 : bits[1] ? -size : size;
          erasure[5][p][j] <= 1'b0;
        end
      end
    end
  end

  assign out_erasure = erasure[STAGES];

endmodule

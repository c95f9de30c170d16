// Final rotation and LLRs of every symbol of a block, five register stages
module scv_demapper_llr
  import scv_pkg::*;
  import scv_demapper_table_pkg::*;
#(
    parameter  int LANES  = 65,
    localparam int RANK_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic bpsk,
    input logic [POLS-1:0][7:0] llr_scale,

    input logic in_valid,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] in_phase,
    input scv_flags_t [POLS-1:0][LANES-1:0] in_flags,

    output logic out_valid,
    output logic [LANES-1:0] out_payload,
    output logic [LANES-1:0] out_first,
    output logic [LANES-1:0] out_last,
    output logic [LANES-1:0][RANK_W-1:0] out_rank,
    output logic [RANK_W-1:0] out_count,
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

  typedef struct packed {
    logic [LANES-1:0] payload;
    logic [LANES-1:0] frame_first;
    logic [LANES-1:0] frame_last;
    logic [LANES-1:0][RANK_W-1:0] rank;
    logic [RANK_W-1:0] count;
    logic [POLS-1:0][LANES-1:0] erasure;
  } side_t;

  logic [STAGES:1] valid;
  side_t side[STAGES:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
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
        cos_plus_sin_1[p][j] <= C_W'(ROT_COS[fine]) + C_W'(ROT_SIN[fine]);
        cos_minus_sin_1[p][j] <= C_W'(ROT_COS[fine]) - C_W'(ROT_SIN[fine]);
      end
    end
  end

  // Side information and payload ranks
  always_ff @(posedge clk) begin
    logic [RANK_W-1:0] rank;
    rank = '0;
    for (int j = 0; j < LANES; j++) begin
      side[1].payload[j] <= in_flags[POL_X][j].payload;
      side[1].frame_first[j] <= in_flags[POL_X][j].frame_first;
      side[1].frame_last[j] <= in_flags[POL_X][j].frame_last;
      side[1].rank[j] <= rank;
      rank = rank + RANK_W'(in_flags[POL_X][j].payload);
      for (int p = 0; p < POLS; p++) begin
        side[1].erasure[p][j] <= in_flags[p][j].sat || in_flags[p][j].low_power
            || in_flags[p][j].erased;
      end
    end
    side[1].count <= rank;
  end

  for (genvar k = 2; k <= STAGES; k++) begin : g_side
    always_ff @(posedge clk) begin
      side[k] <= side[k-1];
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

  // Noise scaling
  logic signed [POLS-1:0][LANES-1:0][IQ-1:0][S_W-1:0] scaled_4;

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        for (int d = 0; d < IQ; d++) begin
          scaled_4[p][j][d] <= S_W'($signed(rotated_3[p][j][d])) *
              S_W'($signed({1'b0, llr_scale[p]}));
        end
      end
    end
  end

  // Round, saturate and erase
  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        for (int d = 0; d < IQ; d++) begin
          logic signed [S_W-1:0] level;
          level = ($signed(scaled_4[p][j][d]) + S_W'(512)) >>> 10;
          if (side[4].erasure[p][j] || (bpsk && d == IM)) begin
            out_llr[p][j][d] <= '0;
          end else if (level > S_W'(LLR_MAX)) begin
            out_llr[p][j][d] <= LLR_W'(LLR_MAX);
          end else if (level < -S_W'(LLR_MAX)) begin
            out_llr[p][j][d] <= LLR_W'(-LLR_MAX);
          end else begin
            out_llr[p][j][d] <= LLR_W'(level);
          end
        end
      end
    end
  end

  assign out_valid = valid[STAGES];
  assign out_payload = side[STAGES].payload;
  assign out_first = side[STAGES].frame_first;
  assign out_last = side[STAGES].frame_last;
  assign out_rank = side[STAGES].rank;
  assign out_count = side[STAGES].count;
  assign out_erasure = side[STAGES].erasure;

endmodule

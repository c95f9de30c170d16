// Final rotation and LLRs of every symbol of a block, five register stages
module scv_demapper_llr
  import scv_pkg::*;
  import scv_demapper_table_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic bpsk,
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
        erasure[1][p][j] <= in_flags[p][j].sat || in_flags[p][j].low_power || in_flags[p][j].erased;
      end
    end
  end

  for (genvar k = 2; k <= STAGES; k++) begin : g_erasure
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

  // Round, saturate and erase
  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        for (int d = 0; d < IQ; d++) begin
          logic signed [S_W-1:0] level;
          level = ($signed(scaled_4[p][j][d]) + S_W'(512)) >>> 10;
          if (erasure[4][p][j] || (bpsk && d == IM)) begin
            out_llr[p][j][d] <= '0;
          end else if (level > S_W'(LLR_MAX)) begin
            out_llr[p][j][d] <= LLR_W'(LLR_MAX);
          end else if (level < -S_W'(LLR_MAX)) begin
            out_llr[p][j][d] <= LLR_W'(-LLR_MAX);
          end else if (level == '0) begin
            // Zero is kept for erased lanes, so a small value leaves as +1 or -1. The sign comes from
            // the rotated value, because a scale of 0 leaves no sign in the product.
            out_llr[p][j][d] <= negative_4[p][j][d] ? LLR_W'(-1) : LLR_W'(1);
          end else begin
            out_llr[p][j][d] <= LLR_W'(level);
          end
        end
      end
    end
  end

  assign out_erasure = erasure[STAGES];

endmodule

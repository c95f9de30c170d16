// Pilot checker. The lanes that sit on the 32-symbol pilot grid are picked out of each block and
// their angle against the expected pilot is measured. For every possible correction we sum the
// four-pilot window that ends at each pilot and pick the best slip ahead of the slip chain, so the
// chain itself only selects precomputed bits.
module scv_frame_pilot_check
  import scv_pkg::*;
  import scv_frame_pilot_pkg::*;
#(
    parameter int LANES = 65,
    localparam int SLOTS_PER_BLOCK = (LANES + PILOT_SPACING - 1) / PILOT_SPACING
) (
    input logic clk,
    input logic rst_n,
    input logic bpsk,
    input logic realign,

    input logic in_valid,
    input logic in_aligned,
    input logic in_swap,
    input logic [POS_W-1:0] in_pos,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] in_phase,
    input logic [POLS-1:0][LANES-1:0][1:0] in_decision,

    output logic out_valid,
    output logic out_aligned,
    output logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][1:0] out_offset,
    output logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][1:0] out_slip,
    output logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0] out_confirm,
    output logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0] out_strong,
    output logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][1:0] out_lean,
    output logic [SLOTS_PER_BLOCK-1:0][3:0][3:0][1:0] out_pair,
    output logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] out_mixed,
    output logic [SLOTS_PER_BLOCK-1:0] out_slot_valid,
    output logic [SLOTS_PER_BLOCK-1:0][POS_W-1:0] out_index
);

  localparam int LAST = CHAIN_STAGE;
  localparam int ANGLE_STAGE = 7;

  // Both outputs' errors of a pilot summed to a mean of 45 degrees, toward either side
  localparam int SPLIT_LIMIT = 256;

  typedef struct packed {
    logic [SLOTS_PER_BLOCK-1:0] slot_valid;
    logic [SLOTS_PER_BLOCK-1:0][POS_W-1:0] index;
    logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][1:0] offset;
  } meta_t;

  logic [LAST:1] valid;
  logic [LAST:1] aligned;
  meta_t meta[LAST:1];

  // Block valid and alignment, cleared in flight when the frame alignment moves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= '0;
      aligned <= '0;
    end else begin
      valid   <= {valid[LAST-1:1], in_valid};
      aligned <= realign ? '0 : {aligned[LAST-1:1], in_aligned};
    end
  end

  // Lane select on the pilot grid
  logic [4:0] first_lane;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][IQ-1:0][SYM_W-1:0] pick_data;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][PHASE_W-1:0] pick_phase;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][1:0] pick_decision;

  assign first_lane = 5'(-in_pos);

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
      int lane;
      lane = int'(first_lane) + PILOT_SPACING * s;
      meta[1].slot_valid[s] <= lane < LANES;
      meta[1].index[s] <= in_pos + POS_W'(lane);
      for (int p = 0; p < POLS; p++) begin
        int source;
        source = p ^ int'(in_swap);
        pick_data[p][s] <= '0;
        pick_phase[p][s] <= '0;
        pick_decision[p][s] <= '0;
        for (int j = 0; j < LANES; j++) begin
          if (j == lane) begin
            pick_data[p][s] <= in_data[source][j];
            pick_phase[p][s] <= in_phase[source][j];
            pick_decision[p][s] <= in_decision[source][j];
          end
        end
      end
    end
    meta[1].offset <= '0;
  end

  // Pilot angles
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][11:0] angle;

  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar s = 0; s < SLOTS_PER_BLOCK; s++) begin : g_slot
      scv_frame_cordic u_cordic (
          .clk(clk),
          .in_data(pick_data[p][s]),
          .angle(angle[p][s])
      );
    end
  end

  // Reference angle and hard offset against the pilot table
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][PHASE_W-1:0] reference[ANGLE_STAGE-1:2];

  always_ff @(posedge clk) begin
    meta[2].slot_valid <= meta[1].slot_valid;
    meta[2].index <= meta[1].index;
    for (int p = 0; p < POLS; p++) begin
      for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
        logic [1:0] quadrant;
        quadrant = label_quadrant(pilot_label(p[0], pilot_number(meta[1].index[s])), bpsk);
        meta[2].offset[p][s] <= pick_decision[p][s] - quadrant;
        reference[2][p][s]   <= pick_phase[p][s] + {quadrant, ~bpsk, 7'd0};
      end
    end
  end

  for (genvar k = 3; k < ANGLE_STAGE; k++) begin : g_carry
    always_ff @(posedge clk) begin
      meta[k] <= meta[k-1];
      reference[k] <= reference[k-1];
    end
  end

  // Angle error against correction 0, rounded to the phase grid
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][PHASE_W-1:0] error_q;

  always_ff @(posedge clk) begin
    meta[ANGLE_STAGE] <= meta[ANGLE_STAGE-1];
    for (int p = 0; p < POLS; p++) begin
      for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
        error_q[p][s] <= PHASE_W'((angle[p][s] + 12'd2) >> 2) - reference[ANGLE_STAGE-1][p][s];
      end
    end
  end

  // Wrapped magnitude, strong flag and lean for each correction
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][ABS_W-1:0] magnitude_q;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0] strong_error[LAST-1:8];
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][1:0] lean[LAST-1:8];
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] mixed[LAST:8];
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][PHASE_W-1:0] error_pipe[LAST-1:8];

  always_ff @(posedge clk) begin
    meta[8] <= meta[7];
    error_pipe[8] <= error_q;
    for (int p = 0; p < POLS; p++) begin
      for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
        logic [7:0] folded;
        folded = error_q[p][s][7:0];
        mixed[8][p][s] <= folded[7] ? 8'(-folded) >= 8'(MIXED_LIMIT) : folded >= 8'(MIXED_LIMIT);
        for (int c = 0; c < 4; c++) begin
          logic [PHASE_W-1:0] shifted;
          logic [  ABS_W-1:0] magnitude;
          shifted   = error_q[p][s] - {2'(c), 8'd0};
          magnitude = shifted[PHASE_W-1] ? ABS_W'(-shifted) : ABS_W'(shifted);
          magnitude_q[p][s][c] <= magnitude;
          strong_error[8][p][s][c] <= magnitude > ABS_W'(STRONG_LIMIT);
          lean[8][p][s][c][LEAN_UP] <= $signed(shifted) >= $signed(PHASE_W'(LEAN_LIMIT));
          lean[8][p][s][c][LEAN_DOWN] <= $signed(shifted) <= -$signed(PHASE_W'(LEAN_LIMIT));
        end
      end
    end
  end

  for (genvar k = 9; k < LAST; k++) begin : g_strong
    always_ff @(posedge clk) begin
      strong_error[k] <= strong_error[k-1];
      lean[k] <= lean[k-1];
      mixed[k] <= mixed[k-1];
      error_pipe[k] <= error_pipe[k-1];
    end
  end

  always_ff @(posedge clk) begin
    mixed[LAST] <= mixed[LAST-1];
  end

  // The outputs feed the frame chain and are reset, like the other registers that it reads. The
  // pair bits are formed for every combination of the two corrections, so that the chain only
  // selects them with the corrections it holds when it takes the pilot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_strong <= '0;
      out_lean   <= '0;
      out_pair   <= '0;
    end else begin
      out_strong <= strong_error[LAST-1];
      out_lean   <= lean[LAST-1];
      for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
        for (int x = 0; x < 4; x++) begin
          for (int y = 0; y < 4; y++) begin
            logic [PHASE_W-1:0] error_x;
            logic [PHASE_W-1:0] error_y;
            logic [  PHASE_W:0] sum;
            error_x = error_pipe[LAST-1][POL_X][s] - {2'(x), 8'd0};
            error_y = error_pipe[LAST-1][POL_Y][s] - {2'(y), 8'd0};
            sum = {error_x[PHASE_W-1], error_x} + {error_y[PHASE_W-1], error_y};
            out_pair[s][x][y][LEAN_UP] <= $signed(sum) >= $signed((PHASE_W + 1)'(SPLIT_LIMIT));
            out_pair[s][x][y][LEAN_DOWN] <= $signed(sum) <= -$signed((PHASE_W + 1)'(SPLIT_LIMIT));
          end
        end
      end
    end
  end

  // Magnitudes summed over this pilot and the three before it on the grid
  logic [POLS-1:0][SLIP_WINDOW-2:0][3:0][ABS_W-1:0] recent;
  logic [POLS-1:0][SLIP_WINDOW-2:0][3:0][ABS_W-1:0] next_recent;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][QUAD_W-1:0] quad_sum;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      logic [SLIP_WINDOW-2:0][3:0][ABS_W-1:0] window;
      window = recent[p];
      for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
        for (int c = 0; c < 4; c++) begin
          quad_sum[p][s][c] = (QUAD_W'(window[0][c]) + QUAD_W'(window[1][c]))
              + (QUAD_W'(window[2][c]) + QUAD_W'(magnitude_q[p][s][c]));
        end
        if (meta[8].slot_valid[s]) begin
          window = {magnitude_q[p][s], window[SLIP_WINDOW-2:1]};
        end
      end
      next_recent[p] = window;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent <= '0;
    end else if (valid[8]) begin
      recent <= next_recent;
    end
  end

  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][QUAD_W-1:0] quad_q;

  always_ff @(posedge clk) begin
    meta[9] <= meta[8];
    quad_q  <= quad_sum;
  end

  // Window sum for correction c and slip m, sum over k of |e_k(c)| - |e_k(c + m)|
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][3:1][SUM_W-1:0] gain_q;

  always_ff @(posedge clk) begin
    meta[10] <= meta[9];
    for (int p = 0; p < POLS; p++) begin
      for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
        for (int c = 0; c < 4; c++) begin
          for (int m = 1; m < 4; m++) begin
            gain_q[p][s][c][m] <= SUM_W'(quad_q[p][s][c]) - SUM_W'(quad_q[p][s][(c+m)%4]);
          end
        end
      end
    end
  end

  // Best slip and its limit, the lowest m on a tie
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta[LAST] <= '0;
      out_slip <= '0;
      out_confirm <= '0;
    end else begin
      meta[LAST] <= meta[10];
      for (int p = 0; p < POLS; p++) begin
        for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
          for (int c = 0; c < 4; c++) begin
            logic signed [SUM_W-1:0] one;
            logic signed [SUM_W-1:0] two;
            logic signed [SUM_W-1:0] three;
            one   = $signed(gain_q[p][s][c][1]);
            two   = $signed(gain_q[p][s][c][2]);
            three = $signed(gain_q[p][s][c][3]);
            if (bpsk || (two > one && two >= three)) begin
              out_slip[p][s][c] <= 2'd2;
              out_confirm[p][s][c] <= two > $signed(SUM_W'(HALF_LIMIT));
            end else if (one >= three) begin
              out_slip[p][s][c] <= 2'd1;
              out_confirm[p][s][c] <= one > $signed(SUM_W'(QUARTER_LIMIT));
            end else begin
              out_slip[p][s][c] <= 2'd3;
              out_confirm[p][s][c] <= three > $signed(SUM_W'(QUARTER_LIMIT));
            end
          end
        end
      end
    end
  end

  assign out_valid = valid[LAST];
  assign out_aligned = aligned[LAST];
  assign out_offset = meta[LAST].offset;
  assign out_mixed = mixed[LAST];
  assign out_slot_valid = meta[LAST].slot_valid;
  assign out_index = meta[LAST].index;

endmodule

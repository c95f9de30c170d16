// Gradient terms e_p * conj(z_q), correlator terms y_p * conj(d_q) and error power of one group
module scv_pol_demux_grad
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
#(
    parameter int GRAD_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic seed,
    input logic period_end,

    // Buffer data and errors of one group, five cycles after issue
    input logic pair_valid,
    input logic pair_dd,
    input logic [GRAD_LANES-1:0][POLS-1:0][TAPS-1:0][IQ-1:0][SAMPLE_W-1:0] pair_window,
    input logic [GRAD_LANES-1:0] pair_sat,
    input logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] pair_y,
    input logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] pair_err,
    input logic [GRAD_LANES-1:0][POLS-1:0] pair_mask,

    // Lane sums, eleven cycles after issue
    output logic grad_valid,
    output logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][ACC_W-1:0] grad_term,

    output logic [POLS-1:0][POLS-1:0][IQ-1:0][ACC_W-1:0] kcorr_sum,
    output logic [ACC_W-1:0] error_power_sum
);

  localparam int LAT = 3 + LANE_TREE_LEVELS;
  localparam int ESUM_W = ERR_W + 1;
  localparam int GPROD_W = SAMPLE_W + ESUM_W;
  localparam int GTERM_W = GPROD_W + 1;
  localparam int DATA_W = SYM_W + 1;
  localparam int DSUM_W = DATA_W + 1;
  localparam int KPROD_W = DATA_W + DSUM_W;
  localparam int KTERM_W = KPROD_W + 1;
  localparam int ESQ_W = 2 * ERR_W - 1;
  localparam int ETERM_W = ESQ_W + 3;

  logic [LAT:1] valid_pipe;
  logic [LAT:1] dd_pipe;
  logic [GRAD_LANES-1:0][FILTERS-1:0][TAPS-1:0][IQ-1:0][GTERM_W-1:0] lane_term;
  logic [GRAD_LANES-1:0][POLS-1:0][POLS-1:0][IQ-1:0][KTERM_W-1:0] lane_kterm;
  logic [GRAD_LANES-1:0][ETERM_W-1:0] lane_eterm;

  always_ff @(posedge clk) begin
    if (!rst_n || seed) begin
      valid_pipe <= '0;
      dd_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LAT-1:1], pair_valid};
      dd_pipe <= {dd_pipe[LAT-1:1], pair_valid && pair_dd};
    end
  end

  for (genvar k = 0; k < GRAD_LANES; k++) begin : g_lane
    logic [POLS-1:0] keep;
    logic signed [POLS-1:0][ERR_W-1:0] e_re;
    logic signed [POLS-1:0][ERR_W-1:0] e_im;
    logic [POLS-1:0][IQ-1:0][ESQ_W-1:0] e_square;
    logic signed [POLS-1:0][ESUM_W-1:0] e_dmc;
    logic signed [POLS-1:0][ESUM_W-1:0] e_cpd;
    logic [POLS-1:0][TAPS-1:0][IQ-1:0][SAMPLE_W-1:0] z;
    logic [POLS-1:0][TAPS-1:0][SAMPLE_W:0] z_sum;
    logic [POLS-1:0][DATA_W-1:0] y_re;
    logic [POLS-1:0][DATA_W-1:0] y_im;
    logic [POLS-1:0][DATA_W-1:0] y_sum;
    logic [POLS-1:0][DATA_W-1:0] d_re;
    logic [POLS-1:0][DSUM_W-1:0] d_pd;
    logic [POLS-1:0][DSUM_W-1:0] d_md;
    logic [POLS-1:0][POLS-1:0] use1;
    logic [POLS-1:0][POLS-1:0] use2;
    logic [POLS-1:0][POLS-1:0][TAPS-1:0][GPROD_W-1:0] gk1;
    logic [POLS-1:0][POLS-1:0][TAPS-1:0][GPROD_W-1:0] gk2;
    logic [POLS-1:0][POLS-1:0][TAPS-1:0][GPROD_W-1:0] gk3;
    logic [POLS-1:0][POLS-1:0][KPROD_W-1:0] kk1;
    logic [POLS-1:0][POLS-1:0][KPROD_W-1:0] kk2;
    logic [POLS-1:0][POLS-1:0][KPROD_W-1:0] kk3;

    for (genvar p = 0; p < POLS; p++) begin : g_keep
      assign keep[p] = pair_mask[k][p] && !pair_sat[k];
    end

    // Masked error and its sums, conj(z) sums, d = y + e and its sums
    always_ff @(posedge clk) begin
      for (int p = 0; p < POLS; p++) begin
        e_re[p] <= keep[p] ? pair_err[k][p][RE] : '0;
        e_im[p] <= keep[p] ? pair_err[k][p][IM] : '0;
        e_dmc[p] <= keep[p] ? ESUM_W'($signed(
            pair_err[k][p][IM]
        )) - ESUM_W'($signed(
            pair_err[k][p][RE]
        )) : '0;
        e_cpd[p] <= keep[p] ? ESUM_W'($signed(
            pair_err[k][p][RE]
        )) + ESUM_W'($signed(
            pair_err[k][p][IM]
        )) : '0;
        for (int i = 0; i < TAPS; i++) begin
          z_sum[p][i] <= $signed(pair_window[k][p][i][RE]) - $signed(pair_window[k][p][i][IM]);
        end
        y_re[p] <= DATA_W'($signed(pair_y[k][p][RE]));
        y_im[p] <= DATA_W'($signed(pair_y[k][p][IM]));
        y_sum[p] <= $signed(pair_y[k][p][RE]) + $signed(pair_y[k][p][IM]);
        d_re[p] <= $signed(pair_y[k][p][RE]) + $signed(pair_err[k][p][RE]);
        d_pd[p] <= DSUM_W'($signed(
            pair_y[k][p][RE]
        )) + DSUM_W'($signed(
            pair_err[k][p][RE]
        )) + DSUM_W'($signed(
            pair_y[k][p][IM]
        )) + DSUM_W'($signed(
            pair_err[k][p][IM]
        ));
        d_md[p] <= DSUM_W'($signed(
            pair_y[k][p][RE]
        )) + DSUM_W'($signed(
            pair_err[k][p][RE]
        )) - DSUM_W'($signed(
            pair_y[k][p][IM]
        )) - DSUM_W'($signed(
            pair_err[k][p][IM]
        ));
        for (int q = 0; q < POLS; q++) begin
          use1[p][q] <= keep[p] && keep[q];
        end
      end
      z <= pair_window[k];
    end

    // Products
    always_ff @(posedge clk) begin
      use2 <= use1;
      for (int p = 0; p < POLS; p++) begin
        e_square[p][RE] <= ESQ_W'($signed(e_re[p]) * $signed(e_re[p]));
        e_square[p][IM] <= ESQ_W'($signed(e_im[p]) * $signed(e_im[p]));
        for (int q = 0; q < POLS; q++) begin
          for (int i = 0; i < TAPS; i++) begin
            gk1[p][q][i] <= $signed(e_re[p]) * $signed(z_sum[q][i]);
            gk2[p][q][i] <= $signed(z[q][i][RE]) * $signed(e_dmc[p]);
            gk3[p][q][i] <= $signed(z[q][i][IM]) * $signed(e_cpd[p]);
          end
          kk1[p][q] <= $signed(d_re[q]) * $signed(y_sum[p]);
          kk2[p][q] <= $signed(y_re[p]) * $signed(d_pd[q]);
          kk3[p][q] <= $signed(y_im[p]) * $signed(d_md[q]);
        end
      end
    end

    // Re = k1 + k3, Im = k1 + k2 for the gradient, Re = k1 - k3, Im = k1 - k2 for K
    always_ff @(posedge clk) begin
      lane_eterm[k] <= (ETERM_W'(e_square[POL_X][RE]) + ETERM_W'(e_square[POL_X][IM])) +
          (ETERM_W'(e_square[POL_Y][RE]) + ETERM_W'(e_square[POL_Y][IM]));
      for (int p = 0; p < POLS; p++) begin
        for (int q = 0; q < POLS; q++) begin
          for (int i = 0; i < TAPS; i++) begin
            lane_term[k][p*POLS+q][i][RE] <= GTERM_W'($signed(
                gk1[p][q][i]
            )) + GTERM_W'($signed(
                gk3[p][q][i]
            ));
            lane_term[k][p*POLS+q][i][IM] <= GTERM_W'($signed(
                gk1[p][q][i]
            )) + GTERM_W'($signed(
                gk2[p][q][i]
            ));
          end
          lane_kterm[k][p][q][RE] <= use2[p][q] ? KTERM_W'($signed(
              kk1[p][q]
          )) - KTERM_W'($signed(
              kk3[p][q]
          )) : '0;
          lane_kterm[k][p][q][IM] <= use2[p][q] ? KTERM_W'($signed(
              kk1[p][q]
          )) - KTERM_W'($signed(
              kk2[p][q]
          )) : '0;
        end
      end
    end
  end

  // Lane sums
  for (genvar f = 0; f < FILTERS; f++) begin : g_filter
    for (genvar i = 0; i < TAPS; i++) begin : g_tap
      for (genvar c = 0; c < IQ; c++) begin : g_part
        logic [GRAD_LANES-1:0][GTERM_W-1:0] terms;
        for (genvar k = 0; k < GRAD_LANES; k++) begin : g_term
          assign terms[k] = lane_term[k][f][i][c];
        end
        scv_pol_demux_adder_tree #(
            .TERMS (GRAD_LANES),
            .IN_W  (GTERM_W),
            .OUT_W (ACC_W),
            .LEVELS(LANE_TREE_LEVELS)
        ) u_tree (
            .clk  (clk),
            .terms(terms),
            .sum  (grad_term[f][i][c])
        );
      end
    end
  end

  assign grad_valid = valid_pipe[LAT];

  // Correlator K over the update period
  for (genvar p = 0; p < POLS; p++) begin : g_kp
    for (genvar q = 0; q < POLS; q++) begin : g_kq
      for (genvar c = 0; c < IQ; c++) begin : g_kc
        logic [GRAD_LANES-1:0][KTERM_W-1:0] terms;
        logic [ACC_W-1:0] lanes_sum;
        logic [ACC_W-1:0] acc;
        logic [ACC_W-1:0] acc_next;
        for (genvar k = 0; k < GRAD_LANES; k++) begin : g_term
          assign terms[k] = lane_kterm[k][p][q][c];
        end
        scv_pol_demux_adder_tree #(
            .TERMS (GRAD_LANES),
            .IN_W  (KTERM_W),
            .OUT_W (ACC_W),
            .LEVELS(LANE_TREE_LEVELS)
        ) u_tree (
            .clk  (clk),
            .terms(terms),
            .sum  (lanes_sum)
        );

        assign acc_next = acc + (dd_pipe[LAT] ? lanes_sum : '0);

        always_ff @(posedge clk) begin
          if (!rst_n || seed || period_end) begin
            acc <= '0;
          end else begin
            acc <= acc_next;
          end
        end

        always_ff @(posedge clk) begin
          if (period_end) begin
            kcorr_sum[p][q][c] <= acc_next;
          end
        end
      end
    end
  end

  // Decision-error power over the update period
  logic [ACC_W-1:0] error_lanes;
  logic [ACC_W-1:0] error_acc;
  logic [ACC_W-1:0] error_next;

  scv_pol_demux_adder_tree #(
      .TERMS (GRAD_LANES),
      .IN_W  (ETERM_W),
      .OUT_W (ACC_W),
      .LEVELS(LANE_TREE_LEVELS)
  ) u_error_tree (
      .clk  (clk),
      .terms(lane_eterm),
      .sum  (error_lanes)
  );

  assign error_next = error_acc + (dd_pipe[LAT] ? error_lanes : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || seed || period_end) begin
      error_acc <= '0;
    end else begin
      error_acc <= error_next;
    end
  end

  always_ff @(posedge clk) begin
    if (period_end) begin
      error_power_sum <= error_next;
    end
  end

endmodule

// Output side of the gradient lanes: CMA error, dispersion, powers, cross-correlation, convergence
module scv_pol_demux_stats
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
#(
    parameter int GRAD_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic seed,
    input logic period_end,

    // One group of output symbols, issued in cycle i
    input logic issue_valid,
    input logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] issue_y,
    input logic [GRAD_LANES-1:0] issue_sat,

    // CMA error of that group in cycle i + 5
    output logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] cma_err,

    // Period sums
    output logic [ACC_W-1:0] disp_sum,
    output logic [7:0] disp_count,
    output logic [POLS-1:0][ACC_W-1:0] power_sum,
    output logic [IQ-1:0][ACC_W-1:0] xcorr_sum,
    output logic cma_converged
);

  localparam int STAT_LAT = 4 + LANE_TREE_LEVELS;
  localparam int XPROD_W = 2 * SYM_W + 1;
  localparam int XC_W = XPROD_W + 1;
  localparam int DISP_W = DEV_W + 1;
  localparam int TALLY_W = 8;
  localparam int CMA_ROUND_W = CMA_RAW_W - CMA_ERR_SHIFT + 1;
  localparam logic signed [CMA_ROUND_W-1:0] ERR_MAX = CMA_ROUND_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [CMA_ROUND_W-1:0] ERR_MIN = -CMA_ROUND_W'(1 << (ERR_W - 1));

  logic [STAT_LAT:1] valid_pipe;
  logic [GRAD_LANES-1:0][DISP_W-1:0] disp_term;
  logic [GRAD_LANES-1:0][POLS-1:0][POWER_SQ_W:0] power_term;
  logic [GRAD_LANES-1:0][IQ-1:0][XC_W-1:0] xcorr_term;
  logic [GRAD_LANES-1:0][TALLY_W-1:0] count_term;
  logic [ACC_W-1:0] disp_lanes;
  logic [TALLY_W-1:0] count_lanes;
  logic [POLS-1:0][ACC_W-1:0] power_lanes;
  logic [IQ-1:0][ACC_W-1:0] xcorr_lanes;

  always_ff @(posedge clk) begin
    if (!rst_n || seed) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAT_LAT-1:1], issue_valid};
    end
  end

  for (genvar k = 0; k < GRAD_LANES; k++) begin : g_lane
    logic signed [POLS-1:0][IQ-1:0][SYM_W-1:0] y1;
    logic signed [POLS-1:0][IQ-1:0][SYM_W-1:0] y2;
    logic signed [POLS-1:0][IQ-1:0][SYM_W-1:0] y3;
    logic [3:1] sat_pipe;
    logic signed [SYM_W:0] x_sum;
    logic signed [SYM_W:0] y_dmc;
    logic signed [SYM_W:0] y_cpd;
    logic signed [POLS-1:0][IQ-1:0][POWER_SQ_W-1:0] square;
    logic signed [XPROD_W-1:0] xk1;
    logic signed [XPROD_W-1:0] xk2;
    logic signed [XPROD_W-1:0] xk3;
    logic signed [POLS-1:0][DEV_W-1:0] dev;
    logic signed [POLS-1:0][DEV_W-1:0] dev_abs;
    logic [POLS-1:0][POWER_SQ_W:0] power;
    logic signed [IQ-1:0][XC_W-1:0] xc;
    logic signed [POLS-1:0][IQ-1:0][CMA_RAW_W-1:0] err_raw;

    // Select and pre-add for y_x * conj(y_y)
    always_ff @(posedge clk) begin
      y1 <= issue_y[k];
      sat_pipe[1] <= issue_sat[k];
      x_sum <= $signed(issue_y[k][POL_X][RE]) + $signed(issue_y[k][POL_X][IM]);
      y_dmc <= -$signed(issue_y[k][POL_Y][IM]) - $signed(issue_y[k][POL_Y][RE]);
      y_cpd <= $signed(issue_y[k][POL_Y][RE]) - $signed(issue_y[k][POL_Y][IM]);
    end

    // Squares and cross products
    always_ff @(posedge clk) begin
      y2 <= y1;
      sat_pipe[2] <= sat_pipe[1];
      for (int p = 0; p < POLS; p++) begin
        for (int c = 0; c < IQ; c++) begin
          square[p][c] <= $signed(y1[p][c]) * $signed(y1[p][c]);
        end
      end
      xk1 <= $signed(y1[POL_Y][RE]) * x_sum;
      xk2 <= $signed(y1[POL_X][RE]) * y_dmc;
      xk3 <= $signed(y1[POL_X][IM]) * y_cpd;
    end

    // Power, distance from the radius, cross-correlation
    always_ff @(posedge clk) begin
      y3 <= y2;
      sat_pipe[3] <= sat_pipe[2];
      for (int p = 0; p < POLS; p++) begin
        power[p] <= (POWER_SQ_W + 1)'($unsigned(
            square[p][RE]
        )) + (POWER_SQ_W + 1)'($unsigned(
            square[p][IM]
        ));
        dev[p] <= DEV_W'(CMA_RADIUS2) - DEV_W'($signed(
            square[p][RE]
        )) - DEV_W'($signed(
            square[p][IM]
        ));
      end
      xc[RE] <= XC_W'(xk1) - XC_W'(xk3);
      xc[IM] <= XC_W'(xk1) + XC_W'(xk2);
    end

    for (genvar p = 0; p < POLS; p++) begin : g_abs
      assign dev_abs[p] = dev[p][DEV_W-1] ? -dev[p] : dev[p];
    end

    // CMA error before rounding, and masked statistics
    always_ff @(posedge clk) begin
      for (int p = 0; p < POLS; p++) begin
        for (int c = 0; c < IQ; c++) begin
          err_raw[p][c] <= $signed(y3[p][c]) * $signed(dev[p]);
        end
      end
      disp_term[k]  <= sat_pipe[3] ? '0 : DISP_W'(dev_abs[POL_X]);
      power_term[k] <= sat_pipe[3] ? '0 : power;
      xcorr_term[k] <= sat_pipe[3] ? '0 : xc;
      count_term[k] <= sat_pipe[3] ? '0 : TALLY_W'(1);
    end

    // Round and saturate the CMA error
    for (genvar p = 0; p < POLS; p++) begin : g_err
      for (genvar c = 0; c < IQ; c++) begin : g_part
        logic signed [CMA_ROUND_W-1:0] rounded;
        assign rounded = CMA_ROUND_W'(($signed(
            err_raw[p][c]
        ) + CMA_RAW_W'(1 << (CMA_ERR_SHIFT - 1))) >>> CMA_ERR_SHIFT);
        always_ff @(posedge clk) begin
          cma_err[k][p][c] <= (rounded > ERR_MAX) ? ERR_W'(ERR_MAX) :
              (rounded < ERR_MIN) ? ERR_W'(ERR_MIN) : ERR_W'(rounded);
        end
      end
    end
  end

  // Sums over the lanes of a group
  scv_pol_demux_adder_tree #(
      .TERMS (GRAD_LANES),
      .IN_W  (DISP_W),
      .OUT_W (ACC_W),
      .LEVELS(LANE_TREE_LEVELS)
  ) u_disp_tree (
      .clk  (clk),
      .terms(disp_term),
      .sum  (disp_lanes)
  );

  scv_pol_demux_adder_tree #(
      .TERMS (GRAD_LANES),
      .IN_W  (TALLY_W),
      .OUT_W (TALLY_W),
      .LEVELS(LANE_TREE_LEVELS)
  ) u_count_tree (
      .clk  (clk),
      .terms(count_term),
      .sum  (count_lanes)
  );

  for (genvar p = 0; p < POLS; p++) begin : g_power
    logic [GRAD_LANES-1:0][POWER_SQ_W+1:0] terms;
    for (genvar k = 0; k < GRAD_LANES; k++) begin : g_term
      assign terms[k] = {1'b0, power_term[k][p]};
    end
    scv_pol_demux_adder_tree #(
        .TERMS (GRAD_LANES),
        .IN_W  (POWER_SQ_W + 2),
        .OUT_W (ACC_W),
        .LEVELS(LANE_TREE_LEVELS)
    ) u_tree (
        .clk  (clk),
        .terms(terms),
        .sum  (power_lanes[p])
    );
  end

  for (genvar c = 0; c < IQ; c++) begin : g_xcorr
    logic [GRAD_LANES-1:0][XC_W-1:0] terms;
    for (genvar k = 0; k < GRAD_LANES; k++) begin : g_term
      assign terms[k] = xcorr_term[k][c];
    end
    scv_pol_demux_adder_tree #(
        .TERMS (GRAD_LANES),
        .IN_W  (XC_W),
        .OUT_W (ACC_W),
        .LEVELS(LANE_TREE_LEVELS)
    ) u_tree (
        .clk  (clk),
        .terms(terms),
        .sum  (xcorr_lanes[c])
    );
  end

  // Period accumulators
  logic term_valid;
  logic [ACC_W-1:0] disp_acc;
  logic [TALLY_W-1:0] count_acc;
  logic [POLS-1:0][ACC_W-1:0] power_acc;
  logic [IQ-1:0][ACC_W-1:0] xcorr_acc;
  logic [ACC_W-1:0] disp_next;
  logic [TALLY_W-1:0] count_next;
  logic [POLS-1:0][ACC_W-1:0] power_next;
  logic [IQ-1:0][ACC_W-1:0] xcorr_next;
  logic dump_valid;
  logic [CONV_W-1:0] conv_count;

  assign term_valid = valid_pipe[STAT_LAT];
  assign disp_next  = disp_acc + (term_valid ? disp_lanes : '0);
  assign count_next = count_acc + (term_valid ? count_lanes : '0);
  for (genvar p = 0; p < POLS; p++) begin : g_power_next
    assign power_next[p] = power_acc[p] + (term_valid ? power_lanes[p] : '0);
  end
  for (genvar c = 0; c < IQ; c++) begin : g_xcorr_next
    assign xcorr_next[c] = xcorr_acc[c] + (term_valid ? xcorr_lanes[c] : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || seed) begin
      disp_acc   <= '0;
      count_acc  <= '0;
      power_acc  <= '0;
      xcorr_acc  <= '0;
      dump_valid <= 1'b0;
    end else if (period_end) begin
      disp_acc   <= '0;
      count_acc  <= '0;
      power_acc  <= '0;
      xcorr_acc  <= '0;
      dump_valid <= 1'b1;
    end else begin
      disp_acc   <= disp_next;
      count_acc  <= count_next;
      power_acc  <= power_next;
      xcorr_acc  <= xcorr_next;
      dump_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (period_end) begin
      disp_sum   <= disp_next;
      disp_count <= count_next;
      power_sum  <= power_next;
      xcorr_sum  <= xcorr_next;
    end
  end

  // Convergence: mean X dispersion under R2/2 for CONV_PERIODS periods in a row. Only X counts,
  // because the constrained Y row cannot equalize PDL and sits off the radius until DD.
  always_ff @(posedge clk) begin
    if (!rst_n || seed) begin
      conv_count <= '0;
    end else if (dump_valid) begin
      if (disp_count != '0 && disp_sum < (ACC_W'(disp_count) << CONV_LEVEL_SHIFT)) begin
        conv_count <= (conv_count == CONV_W'(CONV_PERIODS)) ? conv_count : conv_count + 1'b1;
      end else begin
        conv_count <= '0;
      end
    end
  end

  assign cma_converged = (conv_count == CONV_W'(CONV_PERIODS));

endmodule

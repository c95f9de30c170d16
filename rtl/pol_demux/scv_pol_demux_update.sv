// Tap update: 8-cycle gradient periods, long taps, CMA constraint, seeding, saved taps, short taps
module scv_pol_demux_update
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seed,
    input logic [SEED_W-1:0] seed_index,
    input logic warm_start,
    input logic snapshot,
    input logic promote,
    input logic eq_run,
    input logic hold,
    input logic eq_dd,
    input logic [STEP_W-1:0] cma_step,
    input logic [STEP_W-1:0] dd_step,

    input logic grad_valid,
    input logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][ACC_W-1:0] grad_term,

    output logic period_end,
    output logic tap_update,
    output logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][LONG_W-1:0] long_taps,
    output logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][SHORT_W-1:0] short_taps,
    output logic [FILTERS-1:0][TAPS-1:0][SHORT_W-1:0] tap_re,
    output logic [FILTERS-1:0][TAPS-1:0][COEF_SUM_W-1:0] tap_dmc,
    output logic [FILTERS-1:0][TAPS-1:0][COEF_SUM_W-1:0] tap_cpd,

    // Center-tap determinant and norm of the short taps
    output logic [IQ-1:0][2*SHORT_W+1:0] center_det,
    output logic [2*SHORT_W+2:0] center_norm
);

  localparam int XX = 0;
  localparam int XY = 1;
  localparam int YX = 2;
  localparam int YY = 3;
  localparam logic signed [LONG_W-1:0] LONG_MAX = {1'b0, {(LONG_W - 1) {1'b1}}};
  localparam logic signed [LONG_W-1:0] LONG_MIN = {1'b1, {(LONG_W - 1) {1'b0}}};
  localparam int SUM_W = LONG_W + 1;
  localparam int ROUND_W = SHORT_W + 1;
  localparam logic signed [ROUND_W-1:0] SHORT_MAX = ROUND_W'((1 << (SHORT_W - 1)) - 1);

  function automatic logic signed [LONG_W-1:0] clamp(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(LONG_MAX)) return LONG_MAX;
    if (value < SUM_W'(LONG_MIN)) return LONG_MIN;
    return value[LONG_W-1:0];
  endfunction

  typedef logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][LONG_W-1:0] scv_pd_taps_t;

  function automatic scv_pd_taps_t first_seed_taps();
    scv_pd_taps_t taps;
    for (int f = 0; f < FILTERS; f++) begin
      for (int i = 0; i < TAPS; i++) begin
        for (int c = 0; c < IQ; c++) begin
          taps[f][i][c] = (i == CENTER) ? seed_value(SEED_W'(0), f, c) : '0;
        end
      end
    end
    return taps;
  endfunction

  localparam scv_pd_taps_t FIRST_SEED_TAPS = first_seed_taps();

  // Seeding and warm start restart the short-term state alike
  logic restart;

  assign restart = seed || warm_start;

  // Period counter
  logic [PERIOD_W-1:0] period;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      period <= '0;
    end else begin
      period <= period + 1'b1;
    end
  end

  assign period_end = (period == PERIOD_W'(PERIOD - 1));

  // Accumulate and dump
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][ACC_W-1:0] acc;
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][ACC_W-1:0] acc_next;
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][ACC_W-1:0] dump;
  logic dump_valid;
  logic dump_apply;
  logic dump_cma;
  logic [STEP_W-1:0] dump_shift;

  for (genvar f = 0; f < FILTERS; f++) begin : g_acc_f
    for (genvar i = 0; i < TAPS; i++) begin : g_acc_i
      for (genvar c = 0; c < IQ; c++) begin : g_acc_c
        logic [ACC_W-1:0] next;
        assign next = grad_valid ? acc[f][i][c] + grad_term[f][i][c] : acc[f][i][c];
        assign acc_next[f][i][c] = next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart || period_end) begin
      acc <= '0;
    end else begin
      acc <= acc_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      dump_valid <= 1'b0;
      dump_apply <= 1'b0;
      dump_cma   <= 1'b0;
      dump_shift <= '0;
    end else begin
      dump_valid <= period_end;
      dump_apply <= eq_run && !hold;
      dump_cma   <= !eq_dd;
      dump_shift <= eq_dd ? dd_step : cma_step;
    end
  end

  always_ff @(posedge clk) begin
    if (period_end) begin
      dump <= acc_next;
    end
  end

  // Step: round half up, then shift
  logic delta_valid;
  logic delta_cma;
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][ACC_W-1:0] delta;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      delta_valid <= 1'b0;
      delta_cma   <= 1'b0;
    end else begin
      delta_valid <= dump_valid && dump_apply;
      delta_cma   <= dump_cma;
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int i = 0; i < TAPS; i++) begin
        for (int c = 0; c < IQ; c++) begin
          delta[f][i][c] <= ($signed(dump[f][i][c]) + $signed(ACC_W'((1 << dump_shift) >> 1))) >>>
              dump_shift;
        end
      end
    end
  end

  // Long taps: add, saturate, and in CMA replace Y by the constrained X row
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][LONG_W-1:0] long_sum;
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][LONG_W-1:0] saved_taps;
  logic apply;

  // An update already on its way is dropped if hold rises before it lands.
  assign apply = delta_valid && !hold;

  for (genvar f = 0; f < FILTERS; f++) begin : g_sum_f
    for (genvar i = 0; i < TAPS; i++) begin : g_sum_i
      for (genvar c = 0; c < IQ; c++) begin : g_sum_c
        logic signed [ACC_W:0] wide;
        assign wide = (ACC_W + 1)'($signed(
            long_taps[f][i][c]
        )) + (ACC_W + 1)'($signed(
            delta[f][i][c]
        ));
        assign long_sum[f][i][c] = (wide > (ACC_W + 1)'(LONG_MAX)) ? LONG_MAX :
            (wide < (ACC_W + 1)'(LONG_MIN)) ? LONG_MIN : wide[LONG_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_taps <= FIRST_SEED_TAPS;
    end else if (seed) begin
      for (int f = 0; f < FILTERS; f++) begin
        for (int i = 0; i < TAPS; i++) begin
          for (int c = 0; c < IQ; c++) begin
            long_taps[f][i][c] <= (i == CENTER) ? seed_value(seed_index, f, c) : '0;
          end
        end
      end
    end else if (warm_start) begin
      long_taps <= saved_taps;
    end else if (apply) begin
      long_taps[XX] <= long_sum[XX];
      long_taps[XY] <= long_sum[XY];
      if (delta_cma) begin
        for (int i = 0; i < TAPS; i++) begin
          long_taps[YX][i][RE] <= clamp(-SUM_W'($signed(long_sum[XY][TAPS-1-i][RE])));
          long_taps[YX][i][IM] <= long_sum[XY][TAPS-1-i][IM];
          long_taps[YY][i][RE] <= long_sum[XX][TAPS-1-i][RE];
          long_taps[YY][i][IM] <= clamp(-SUM_W'($signed(long_sum[XX][TAPS-1-i][IM])));
        end
      end else begin
        long_taps[YX] <= long_sum[YX];
        long_taps[YY] <= long_sum[YY];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_update <= 1'b0;
    end else begin
      tap_update <= apply && !restart;
    end
  end

  // Snapshot and saved copy, cleared by rst_n only to the first start matrix
  scv_saved_state #(
      .WIDTH($bits(saved_taps)),
      .RESET_VALUE(FIRST_SEED_TAPS)
  ) u_saved (
      .clk     (clk),
      .rst_n   (rst_n),
      .snapshot(snapshot),
      .promote (promote),
      .live    (long_taps),
      .saved   (saved_taps)
  );

  // Short taps and coefficient sums, one cycle each
  always_ff @(posedge clk) begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int i = 0; i < TAPS; i++) begin
        for (int c = 0; c < IQ; c++) begin
          if (!rst_n) begin
            short_taps[f][i][c] <= (i == CENTER && (f == XX || f == YY) && c == RE) ?
                SHORT_W'(1 << (SHORT_W - 3)) : '0;
          end else begin
            short_taps[f][i][c] <= short_of(long_taps[f][i][c]);
          end
        end
      end
    end
  end

  function automatic logic [SHORT_W-1:0] short_of(input logic [LONG_W-1:0] long_value);
    logic signed [ROUND_W-1:0] rounded;
    rounded = ROUND_W'(((LONG_W + 1)'($signed(long_value)) +
                        (LONG_W + 1)'(1 << (LONG_TO_SHORT - 1))) >>> LONG_TO_SHORT);
    return (rounded > SHORT_MAX) ? SHORT_MAX[SHORT_W-1:0] : rounded[SHORT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int i = 0; i < TAPS; i++) begin
        if (!rst_n) begin
          tap_re[f][i] <= (i == CENTER && (f == XX || f == YY)) ? SHORT_W'(1 << (SHORT_W - 3)) : '0;
          tap_dmc[f][i] <= (i == CENTER && (f == XX || f == YY)) ?
              -COEF_SUM_W'(1 << (SHORT_W - 3)) : '0;
          tap_cpd[f][i] <= (i == CENTER && (f == XX || f == YY)) ?
              COEF_SUM_W'(1 << (SHORT_W - 3)) : '0;
        end else begin
          tap_re[f][i] <= short_taps[f][i][RE];
          tap_dmc[f][i] <= COEF_SUM_W'($signed(
              short_taps[f][i][IM]
          )) - COEF_SUM_W'($signed(
              short_taps[f][i][RE]
          ));
          tap_cpd[f][i] <= COEF_SUM_W'($signed(
              short_taps[f][i][RE]
          )) + COEF_SUM_W'($signed(
              short_taps[f][i][IM]
          ));
        end
      end
    end
  end

  // Center-tap determinant xx*yy - xy*yx, three multiplies per product
  localparam int CPROD_W = 2 * SHORT_W + 2;
  localparam int SQ_W = 2 * SHORT_W;
  logic [FILTERS-1:0][SHORT_W-1:0] center_im;
  logic [1:0][2:0][CPROD_W-1:0] det_k;
  logic [1:0][IQ-1:0][CPROD_W-1:0] det_prod;
  logic [FILTERS-1:0][IQ-1:0][SQ_W-1:0] center_sq;
  logic [FILTERS-1:0][SQ_W:0] norm_filter;
  logic [1:0][SQ_W+1:0] norm_row;

  // Imaginary parts aligned with the coefficient sums
  always_ff @(posedge clk) begin
    for (int f = 0; f < FILTERS; f++) begin
      center_im[f] <= short_taps[f][CENTER][IM];
    end
  end

  for (genvar n = 0; n < 2; n++) begin : g_det
    localparam int A = (n == 0) ? XX : XY;
    localparam int B = (n == 0) ? YY : YX;
    always_ff @(posedge clk) begin
      det_k[n][0] <= $signed(tap_re[B][CENTER]) * $signed(tap_cpd[A][CENTER]);
      det_k[n][1] <= $signed(tap_re[A][CENTER]) * $signed(tap_dmc[B][CENTER]);
      det_k[n][2] <= $signed(center_im[A]) * $signed(tap_cpd[B][CENTER]);
      det_prod[n][RE] <= $signed(det_k[n][0]) - $signed(det_k[n][2]);
      det_prod[n][IM] <= $signed(det_k[n][0]) + $signed(det_k[n][1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < IQ; c++) begin
      center_det[c] <= (2 * SHORT_W + 2)'($signed(det_prod[0][c])) -
          (2 * SHORT_W + 2)'($signed(det_prod[1][c]));
    end
  end

  // Norm: squares, then one add per stage
  always_ff @(posedge clk) begin
    for (int f = 0; f < FILTERS; f++) begin
      for (int c = 0; c < IQ; c++) begin
        center_sq[f][c] <= $signed(short_taps[f][CENTER][c]) * $signed(short_taps[f][CENTER][c]);
      end
      norm_filter[f] <= (SQ_W + 1)'(center_sq[f][RE]) + (SQ_W + 1)'(center_sq[f][IM]);
    end
    norm_row[0] <= (SQ_W + 2)'(norm_filter[XX]) + (SQ_W + 2)'(norm_filter[XY]);
    norm_row[1] <= (SQ_W + 2)'(norm_filter[YX]) + (SQ_W + 2)'(norm_filter[YY]);
    center_norm <= (SQ_W + 3)'(norm_row[0]) + (SQ_W + 3)'(norm_row[1]);
  end

endmodule

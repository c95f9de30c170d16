// Coarse frequency estimate from the T/2-lag autocorrelation of the timing-recovery samples. Every
// T/2 sample is multiplied by the conjugate of the one before it, across symbols and blocks, and the
// products of both polarizations are summed over a window of cycles. The angle of the sum is pi times
// the offset over the symbol rate, so it is unambiguous to +-Rs. A pipelined CORDIC takes the angle.
module scv_freq_coarse
  import scv_pkg::*;
  import scv_freq_pkg::*;
  import scv_freq_table_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,

    input logic sample_valid,
    input logic [POLS-1:0][LANES-1:0][1:0][IQ-1:0][SAMPLE_W-1:0] sample_data,
    input scv_flags_t [POLS-1:0][LANES-1:0] sample_flags,
    input logic hold,
    input logic cold_start,

    output logic [FREQ_W-1:0] coarse_freq
);

  localparam int POINTS = 2 * LANES;
  localparam int TERMS = POLS * POINTS;
  localparam int POST_STAGES = COARSE_POST_STAGES;

  // Tree geometry: groups of four for the narrow levels, pairs after them
  function automatic int level_radix(input int level);
    return level < COARSE_RADIX4_LEVELS ? 4 : 2;
  endfunction

  function automatic int level_count(input int level);
    int count = TERMS;
    for (int l = 0; l < level; l++) begin
      count = level_radix(l) == 4 ? (count + 3) >> 2 : (count + 1) >> 1;
    end
    return count;
  endfunction

  function automatic int level_width(input int level);
    int width = COARSE_TERM_W;
    for (int l = 0; l < level; l++) begin
      width += level_radix(l) == 4 ? 2 : 1;
    end
    return width;
  endfunction

  function automatic int tree_levels();
    int levels = 0;
    while (level_count(
        levels
    ) > 1) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = tree_levels();

  function automatic logic signed [COARSE_SAMPLE_W-1:0] reduce(input logic [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W:0] rounded;
    rounded = ($signed({value[SAMPLE_W-1], value}) +
               $signed((SAMPLE_W + 1)'(1 << (COARSE_SAMPLE_SHIFT - 1)))) >>> COARSE_SAMPLE_SHIFT;
    if (rounded > (SAMPLE_W + 1)'(COARSE_SAMPLE_MAX)) begin
      return COARSE_SAMPLE_W'(COARSE_SAMPLE_MAX);
    end else if (rounded < (SAMPLE_W + 1)'(-COARSE_SAMPLE_MAX)) begin
      return COARSE_SAMPLE_W'(-COARSE_SAMPLE_MAX);
    end
    return rounded[COARSE_SAMPLE_W-1:0];
  endfunction

  // Input register
  logic in_valid;
  logic [POLS-1:0][LANES-1:0][1:0][IQ-1:0][SAMPLE_W-1:0] in_data;
  logic [POLS-1:0][LANES-1:0] in_excluded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= sample_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= sample_data;
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < LANES; k++) begin
        in_excluded[p][k] <= sample_flags[p][k].sat || sample_flags[p][k].low_power;
      end
    end
  end

  // Last sample of the previous valid block
  logic signed [COARSE_SAMPLE_W-1:0] history_re[POLS];
  logic signed [COARSE_SAMPLE_W-1:0] history_im[POLS];
  logic [POLS-1:0] history_usable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_usable <= '0;
    end else if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        history_usable[p] <= !in_excluded[p][LANES-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        history_re[p] <= reduce(in_data[p][LANES-1][1][RE]);
        history_im[p] <= reduce(in_data[p][LANES-1][1][IM]);
      end
    end
  end

  // Reduced samples and pre-adds of the three-multiplier product
  logic pre_valid;
  logic signed [COARSE_SAMPLE_W-1:0] pre_a[TERMS];
  logic signed [COARSE_SAMPLE_W-1:0] pre_b[TERMS];
  logic signed [COARSE_SAMPLE_W-1:0] pre_c[TERMS];
  logic signed [COARSE_SUM_W-1:0] pre_ab[TERMS];
  logic signed [COARSE_SUM_W-1:0] pre_dc[TERMS];
  logic signed [COARSE_SUM_W-1:0] pre_cd[TERMS];
  logic pre_used[TERMS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
    end else begin
      pre_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int n = 0; n < POINTS; n++) begin
        logic signed [COARSE_SAMPLE_W-1:0] a;
        logic signed [COARSE_SAMPLE_W-1:0] b;
        logic signed [COARSE_SAMPLE_W-1:0] c;
        logic signed [COARSE_SAMPLE_W-1:0] d;
        logic previous_usable;
        a = reduce(in_data[p][n>>1][n&1][RE]);
        b = reduce(in_data[p][n>>1][n&1][IM]);
        if (n == 0) begin
          c = history_re[p];
          d = -history_im[p];
          previous_usable = history_usable[p];
        end else begin
          c = reduce(in_data[p][(n-1)>>1][(n-1)&1][RE]);
          d = -reduce(in_data[p][(n-1)>>1][(n-1)&1][IM]);
          previous_usable = !in_excluded[p][(n-1)>>1];
        end
        pre_a[p*POINTS+n]    <= a;
        pre_b[p*POINTS+n]    <= b;
        pre_c[p*POINTS+n]    <= c;
        pre_ab[p*POINTS+n]   <= COARSE_SUM_W'(a) + COARSE_SUM_W'(b);
        pre_dc[p*POINTS+n]   <= COARSE_SUM_W'(d) - COARSE_SUM_W'(c);
        pre_cd[p*POINTS+n]   <= COARSE_SUM_W'(c) + COARSE_SUM_W'(d);
        pre_used[p*POINTS+n] <= previous_usable && !in_excluded[p][n>>1];
      end
    end
  end

  // Three products
  logic product_valid;
  logic signed [COARSE_TERM_W-1:0] product_1[TERMS];
  logic signed [COARSE_TERM_W-1:0] product_2[TERMS];
  logic signed [COARSE_TERM_W-1:0] product_3[TERMS];
  logic product_used[TERMS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= pre_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TERMS; i++) begin
      product_1[i] <= COARSE_TERM_W'(pre_c[i] * pre_ab[i]);
      product_2[i] <= COARSE_TERM_W'(pre_a[i] * pre_dc[i]);
      product_3[i] <= COARSE_TERM_W'(pre_b[i] * pre_cd[i]);
      product_used[i] <= pre_used[i];
    end
  end

  // Lag products, zero where left out
  logic term_valid;
  logic signed [COARSE_TERM_W-1:0] term_re[TERMS];
  logic signed [COARSE_TERM_W-1:0] term_im[TERMS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TERMS; i++) begin
      if (product_used[i]) begin
        term_re[i] <= product_1[i] - product_3[i];
        term_im[i] <= product_1[i] + product_2[i];
      end else begin
        term_re[i] <= '0;
        term_im[i] <= '0;
      end
    end
  end

  // Sum tree
  logic [LEVELS-1:0] level_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_valid <= '0;
    end else begin
      level_valid <= {level_valid[LEVELS-2:0], term_valid};
    end
  end

  for (genvar l = 0; l < LEVELS; l++) begin : level
    localparam int IN_COUNT = level_count(l);
    localparam int OUT_COUNT = level_count(l + 1);
    localparam int RADIX = level_radix(l);
    localparam int OUT_W = level_width(l + 1);

    logic signed [OUT_W-1:0] padded_re[OUT_COUNT*RADIX];
    logic signed [OUT_W-1:0] padded_im[OUT_COUNT*RADIX];
    logic signed [OUT_W-1:0] sum_re[OUT_COUNT];
    logic signed [OUT_W-1:0] sum_im[OUT_COUNT];

    logic signed [OUT_W-1:0] source_re[IN_COUNT];
    logic signed [OUT_W-1:0] source_im[IN_COUNT];

    if (l == 0) begin : from_terms
      always_comb begin
        for (int i = 0; i < IN_COUNT; i++) begin
          source_re[i] = OUT_W'(term_re[i]);
          source_im[i] = OUT_W'(term_im[i]);
        end
      end
    end else begin : from_level
      always_comb begin
        for (int i = 0; i < IN_COUNT; i++) begin
          source_re[i] = OUT_W'(level[l-1].sum_re[i]);
          source_im[i] = OUT_W'(level[l-1].sum_im[i]);
        end
      end
    end

    always_comb begin
      for (int i = 0; i < OUT_COUNT * RADIX; i++) begin
        padded_re[i] = i < IN_COUNT ? source_re[i] : '0;
        padded_im[i] = i < IN_COUNT ? source_im[i] : '0;
      end
    end

    always_ff @(posedge clk) begin
      for (int j = 0; j < OUT_COUNT; j++) begin
        if (RADIX == 4) begin
          sum_re[j] <= (padded_re[4*j] + padded_re[4*j+1]) + (padded_re[4*j+2] + padded_re[4*j+3]);
          sum_im[j] <= (padded_im[4*j] + padded_im[4*j+1]) + (padded_im[4*j+2] + padded_im[4*j+3]);
        end else begin
          sum_re[j] <= padded_re[2*j] + padded_re[2*j+1];
          sum_im[j] <= padded_im[2*j] + padded_im[2*j+1];
        end
      end
    end
  end

  // Window accumulator
  logic signed [COARSE_ACC_W-1:0] add_re;
  logic signed [COARSE_ACC_W-1:0] add_im;
  logic [COARSE_WINDOW_W-1:0] window_count;
  logic signed [COARSE_ACC_W-1:0] sum_re;
  logic signed [COARSE_ACC_W-1:0] sum_im;
  logic window_done;
  logic signed [COARSE_ACC_W-1:0] window_re;
  logic signed [COARSE_ACC_W-1:0] window_im;

  assign add_re = level_valid[LEVELS-1] ? COARSE_ACC_W'(level[LEVELS-1].sum_re[0]) : '0;
  assign add_im = level_valid[LEVELS-1] ? COARSE_ACC_W'(level[LEVELS-1].sum_im[0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      window_count <= '0;
      sum_re <= '0;
      sum_im <= '0;
      window_done <= 1'b0;
    end else begin
      window_done <= 1'b0;
      if (!hold) begin
        window_count <= window_count + 1'b1;
        if (window_count == '1) begin
          sum_re <= '0;
          sum_im <= '0;
          window_done <= 1'b1;
        end else begin
          sum_re <= sum_re + add_re;
          sum_im <= sum_im + add_im;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!hold && window_count == '1) begin
      window_re <= sum_re + add_re;
      window_im <= sum_im + add_im;
    end
  end

  // Angle pipeline
  logic [POST_STAGES-1:0] post_done;

  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      post_done <= '0;
    end else begin
      post_done <= {post_done[POST_STAGES-2:0], window_done};
    end
  end

  // Quadrant fold
  logic [1:0] fold_quadrant;
  logic [COARSE_ACC_W-1:0] fold_m;
  logic [COARSE_ACC_W-1:0] fold_n;

  always_ff @(posedge clk) begin
    if (window_re > 0 && window_im >= 0) begin
      fold_quadrant <= 2'd0;
      fold_m <= window_re;
      fold_n <= window_im;
    end else if (window_re <= 0 && window_im > 0) begin
      fold_quadrant <= 2'd1;
      fold_m <= window_im;
      fold_n <= -window_re;
    end else if (window_re < 0 && window_im <= 0) begin
      fold_quadrant <= 2'd2;
      fold_m <= -window_re;
      fold_n <= -window_im;
    end else begin
      fold_quadrant <= 2'd3;
      fold_m <= -window_im;
      fold_n <= window_re;
    end
  end

  // Normalization
  logic [1:0] shift_quadrant;
  logic [COARSE_ACC_W-1:0] shift_m;
  logic [COARSE_ACC_W-1:0] shift_n;
  logic [COARSE_SHIFT_W-1:0] shift_amount;
  logic [1:0] norm_quadrant;
  logic [COARSE_NORM_W-1:0] norm_m;
  logic [COARSE_NORM_W-1:0] norm_n;

  always_ff @(posedge clk) begin
    logic [COARSE_ACC_W-1:0] both;
    both = fold_m | fold_n;
    shift_amount <= '0;
    for (int b = COARSE_NORM_W; b < COARSE_ACC_W; b++) begin
      if (both[b]) begin
        shift_amount <= COARSE_SHIFT_W'(b - COARSE_NORM_W + 1);
      end
    end
    shift_quadrant <= fold_quadrant;
    shift_m <= fold_m;
    shift_n <= fold_n;
  end

  always_ff @(posedge clk) begin
    norm_quadrant <= shift_quadrant;
    norm_m <= COARSE_NORM_W'(shift_m >> shift_amount);
    norm_n <= COARSE_NORM_W'(shift_n >> shift_amount);
  end

  // CORDIC, one step per stage
  logic [1:0] cordic_quadrant[CORDIC_STEPS];
  // Only the angle leaves the last stage, and synthesis drops its x and y.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [CORDIC_W-1:0] cordic_x[CORDIC_STEPS];
  logic signed [CORDIC_W-1:0] cordic_y[CORDIC_STEPS];
  // verilator lint_on UNUSEDSIGNAL
  logic signed [CORDIC_ANGLE_W-1:0] cordic_z[CORDIC_STEPS];

  for (genvar s = 0; s < CORDIC_STEPS; s++) begin : cordic
    logic [1:0] quadrant;
    logic signed [CORDIC_W-1:0] x_in;
    logic signed [CORDIC_W-1:0] y_in;
    logic signed [CORDIC_ANGLE_W-1:0] z_in;

    if (s == 0) begin : first
      assign quadrant = norm_quadrant;
      assign x_in = CORDIC_W'(norm_m);
      assign y_in = CORDIC_W'(norm_n);
      assign z_in = '0;
    end else begin : chained
      assign quadrant = cordic_quadrant[s-1];
      assign x_in = cordic_x[s-1];
      assign y_in = cordic_y[s-1];
      assign z_in = cordic_z[s-1];
    end

    always_ff @(posedge clk) begin
      cordic_quadrant[s] <= quadrant;
      if (!y_in[CORDIC_W-1]) begin
        cordic_x[s] <= x_in + (y_in >>> s);
        cordic_y[s] <= y_in - (x_in >>> s);
        cordic_z[s] <= z_in + CORDIC_ANGLE_W'(CORDIC_ANGLE_TABLE[s]);
      end else begin
        cordic_x[s] <= x_in - (y_in >>> s);
        cordic_y[s] <= y_in + (x_in >>> s);
        cordic_z[s] <= z_in - CORDIC_ANGLE_W'(CORDIC_ANGLE_TABLE[s]);
      end
    end
  end

  // Angle of the lag in turns, then the offset per symbol at twice that
  logic signed [CORDIC_ANGLE_W-1:0] lag_angle;

  always_ff @(posedge clk) begin
    lag_angle <= {cordic_quadrant[CORDIC_STEPS-1], (CORDIC_ANGLE_W - 2)'(0)}
        + cordic_z[CORDIC_STEPS-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cold_start) begin
      coarse_freq <= '0;
    end else if (post_done[POST_STAGES-1]) begin
      if (lag_angle >= (1 <<< (CORDIC_ANGLE_W - 2))) begin
        coarse_freq <= {1'b0, {(FREQ_W - 1) {1'b1}}};
      end else if (lag_angle < -(1 <<< (CORDIC_ANGLE_W - 2))) begin
        coarse_freq <= {1'b1, {(FREQ_W - 1) {1'b0}}};
      end else begin
        coarse_freq <= {lag_angle[CORDIC_ANGLE_W-2:0], (FREQ_W - CORDIC_ANGLE_W + 1)'(0)};
      end
    end
  end

endmodule

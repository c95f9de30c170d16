// Decision-directed error for the equalizer. The decision point is placed at the unwrapped
// estimate plus the decision angle, the symbol is subtracted, and the difference is rotated by the
// NCO phase of its lane, which turns it into an error against the equalizer output.
module scv_cpe_dd_err
  import scv_pkg::*;
#(
    parameter int LANES   = 65,
    parameter int LATENCY = 10
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] gamma,
    input logic [POLS-1:0][LANES-1:0][1:0] decision,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] symbol,
    input logic [LANES-1:0][PHASE_W-1:0] nco_phase,
    input logic [POLS-1:0][LANES-1:0] usable,
    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [POLS-1:0][LANES-1:0][IQ-1:0][ERR_W-1:0] err,
    output logic [POLS-1:0][LANES-1:0] err_valid
);

  localparam int STAGES = 7;
  localparam int ALIGN = LATENCY - STAGES;
  localparam int COEF_W = 11;
  localparam int COEF_SUM_W = COEF_W + 1;
  localparam int DIFF_W = 12;
  localparam int DIFF_SUM_W = DIFF_W + 1;
  localparam int PRODUCT_W = 25;
  localparam int SCALE = 10;
  localparam logic signed [ERR_W-1:0] ERR_MAX = (1 <<< (ERR_W - 1)) - 1;
  localparam logic signed [ERR_W-1:0] ERR_MIN = -(1 <<< (ERR_W - 1));

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [COEF_SUM_W-1:0] coef_sum_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  logic [STAGES-1:0] stage_valid;
  logic [TAG_W-1:0] stage_tag[STAGES];
  logic [POLS-1:0][LANES-1:0] usable_q[STAGES];

  // Stage 1
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] alpha_q;
  logic [LANES-1:0][COEF_W-1:0] nco_cos, nco_sin;
  coef_t nco_cos_q[LANES], nco_sin_q[LANES];
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] symbol_q1, symbol_q2;

  // Stage 2
  logic [POLS-1:0][LANES-1:0][COEF_W-1:0] point_cos, point_sin;
  coef_t point_cos_q[POLS][LANES], point_sin_q[POLS][LANES];
  coef_t cos_q2[LANES], cos_q3[LANES], cos_q4[LANES];
  coef_sum_t cos_plus_sin_q2[LANES], cos_plus_sin_q3[LANES], cos_plus_sin_q4[LANES];
  coef_sum_t sin_minus_cos_q2[LANES], sin_minus_cos_q3[LANES], sin_minus_cos_q4[LANES];

  // Stages 3 to 7
  diff_t re_q3[POLS][LANES], im_q3[POLS][LANES], re_q4[POLS][LANES], im_q4[POLS][LANES];
  logic signed [DIFF_SUM_W-1:0] re_plus_im_q4[POLS][LANES];
  product_t k1_q5[POLS][LANES], k2_q5[POLS][LANES], k3_q5[POLS][LANES];
  product_t rotated_re_q6[POLS][LANES], rotated_im_q6[POLS][LANES];
  logic [POLS-1:0][LANES-1:0][IQ-1:0][ERR_W-1:0] err_q7;

  // Valid, tag and usable bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0] <= in_tag;
    usable_q[0]  <= usable;
    for (int s = 1; s < STAGES; s++) begin
      stage_tag[s] <= stage_tag[s-1];
      usable_q[s]  <= usable_q[s-1];
    end
  end

  // Decision angle and NCO phasor
  for (genvar i = 0; i < LANES; i++) begin : g_nco
    scv_cpe_phasor u_phasor (
        .angle (nco_phase[i]),
        .cosine(nco_cos[i]),
        .sine  (nco_sin[i])
    );
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        alpha_q[p][i] <= gamma[p][i] + {decision[p][i], 8'd0};
      end
    end
    for (int i = 0; i < LANES; i++) begin
      nco_cos_q[i] <= nco_cos[i];
      nco_sin_q[i] <= nco_sin[i];
    end
    symbol_q1 <= symbol;
  end

  // Decision point and coefficient sums
  for (genvar p = 0; p < POLS; p++) begin : g_point_pol
    for (genvar i = 0; i < LANES; i++) begin : g_point
      scv_cpe_phasor u_phasor (
          .angle (alpha_q[p][i]),
          .cosine(point_cos[p][i]),
          .sine  (point_sin[p][i])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      cos_q2[i] <= nco_cos_q[i];
      cos_plus_sin_q2[i] <= COEF_SUM_W'(nco_cos_q[i]) + COEF_SUM_W'(nco_sin_q[i]);
      sin_minus_cos_q2[i] <= COEF_SUM_W'(nco_sin_q[i]) - COEF_SUM_W'(nco_cos_q[i]);
      for (int p = 0; p < POLS; p++) begin
        point_cos_q[p][i] <= point_cos[p][i];
        point_sin_q[p][i] <= point_sin[p][i];
      end
    end
    symbol_q2 <= symbol_q1;
  end

  // Difference in half-LSB units
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      cos_q3[i] <= cos_q2[i];
      cos_plus_sin_q3[i] <= cos_plus_sin_q2[i];
      sin_minus_cos_q3[i] <= sin_minus_cos_q2[i];
      for (int p = 0; p < POLS; p++) begin
        re_q3[p][i] <= DIFF_W'(point_cos_q[p][i]) - DIFF_W'($signed({symbol_q2[p][i][RE], 1'b0}));
        im_q3[p][i] <= DIFF_W'(point_sin_q[p][i]) - DIFF_W'($signed({symbol_q2[p][i][IM], 1'b0}));
      end
    end
  end

  // Pre-add of the three-multiplier product
  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      cos_q4[i] <= cos_q3[i];
      cos_plus_sin_q4[i] <= cos_plus_sin_q3[i];
      sin_minus_cos_q4[i] <= sin_minus_cos_q3[i];
      for (int p = 0; p < POLS; p++) begin
        re_q4[p][i] <= re_q3[p][i];
        im_q4[p][i] <= im_q3[p][i];
        re_plus_im_q4[p][i] <= DIFF_SUM_W'(re_q3[p][i]) + DIFF_SUM_W'(im_q3[p][i]);
      end
    end
  end

  // Products
  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        k1_q5[p][i] <= PRODUCT_W'(cos_q4[i] * re_plus_im_q4[p][i]);
        k2_q5[p][i] <= PRODUCT_W'(re_q4[p][i] * sin_minus_cos_q4[i]);
        k3_q5[p][i] <= PRODUCT_W'(im_q4[p][i] * cos_plus_sin_q4[i]);
      end
    end
  end

  // Post-adds
  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        rotated_re_q6[p][i] <= k1_q5[p][i] - k3_q5[p][i];
        rotated_im_q6[p][i] <= k1_q5[p][i] + k2_q5[p][i];
      end
    end
  end

  // Rounding and saturation
  function automatic logic [ERR_W-1:0] scale_error(product_t value);
    product_t scaled;
    logic [ERR_W-1:0] result;
    scaled = (value + PRODUCT_W'(1 << (SCALE - 1))) >>> SCALE;
    if (scaled > PRODUCT_W'(ERR_MAX)) result = ERR_W'(ERR_MAX);
    else if (scaled < PRODUCT_W'(ERR_MIN)) result = ERR_W'(ERR_MIN);
    else result = ERR_W'(scaled);
    return result;
  endfunction

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        err_q7[p][i][RE] <= scale_error(rotated_re_q6[p][i]);
        err_q7[p][i][IM] <= scale_error(rotated_im_q6[p][i]);
      end
    end
  end

  // Alignment to the error latency
  scv_cpe_delay #(
      .WIDTH(POLS * LANES * IQ * ERR_W + POLS * LANES + TAG_W),
      .DEPTH(ALIGN)
  ) u_align (
      .clk(clk),
      .in ({err_q7, usable_q[STAGES-1], stage_tag[STAGES-1]}),
      .out({err, err_valid, out_tag})
  );

  scv_cpe_valid_delay #(
      .DEPTH(ALIGN)
  ) u_align_valid (
      .clk(clk),
      .rst_n(rst_n),
      .in(stage_valid[STAGES-1]),
      .out(out_valid)
  );

endmodule

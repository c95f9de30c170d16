// I/Q orthogonalization per polarization, Gram-Schmidt style. The output Q is Q - c * I, and
// c integrates the block sum of output I times output Q, so it settles where the two are
// uncorrelated. The loop gain scales with the I power because there is no divide, which is
// acceptable for a slow loop. The coefficient freezes while hold is asserted.
module scv_ingest_orthogonalize
  import scv_pkg::*;
#(
    parameter int ADC_PAR = 128,
    parameter int Y_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic in_valid,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0][Y_W-1:0] in_data,
    input logic [ADC_LANES-1:0][ADC_PAR-1:0] in_sat,
    output logic out_valid,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0][SAMPLE_W-1:0] out_data,
    output logic [ADC_LANES-1:0][ADC_PAR-1:0] out_sat
);

  // Coefficient in Q1.11, accumulator scaled so that a block adds its raw correlation sum
  localparam int COEF_W = 12;
  localparam int COEF_FRAC = COEF_W - 1;
  localparam int ORTHO_SHIFT = 21;
  localparam int ACC_FRAC = $clog2(ADC_PAR) + ORTHO_SHIFT;
  localparam int ACC_W = ACC_FRAC + 1;
  localparam int PRODUCT_W = Y_W + COEF_W;
  localparam int CORR_W = 2 * SAMPLE_W;
  localparam int TREE_LEVELS = 7;
  localparam int BLOCK_SUM_W = CORR_W + TREE_LEVELS;
  localparam int NEXT_W = (ACC_W > BLOCK_SUM_W ? ACC_W : BLOCK_SUM_W) + 1;
  localparam int Q_W = Y_W + 1;

  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam logic signed [COEF_W:0] COEF_MAX = (1 << COEF_FRAC) - 1;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  function automatic logic [SAMPLE_W-1:0] saturate(input logic signed [Q_W-1:0] value);
    if (value > Q_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (value < Q_W'(SAMPLE_MIN)) begin
      return SAMPLE_MIN;
    end else begin
      return SAMPLE_W'(value);
    end
  endfunction

  logic [POLS-1:0][COEF_W-1:0] coef;

  // Product stage
  logic valid_product_q;
  logic [POLS-1:0][ADC_PAR-1:0][PRODUCT_W-1:0] product;
  logic [ADC_LANES-1:0][ADC_PAR-1:0][Y_W-1:0] data_q;
  logic [ADC_LANES-1:0][ADC_PAR-1:0] sat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_product_q <= 1'b0;
    end else begin
      valid_product_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        product[pol][sample] <= $signed(coef[pol]) * $signed(in_data[2*pol][sample]);
      end
    end
    data_q <= in_data;
    sat_q  <= in_sat;
  end

  // Subtract and saturate
  logic valid_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_out_q <= 1'b0;
    end else begin
      valid_out_q <= valid_product_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        logic signed [Q_W-1:0] rounded;
        rounded =
            Q_W'(($signed(product[pol][sample]) + PRODUCT_W'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC);
        out_data[2*pol][sample]   <= saturate(Q_W'($signed(data_q[2*pol][sample])));
        out_data[2*pol+1][sample] <= saturate(Q_W'($signed(data_q[2*pol+1][sample])) - rounded);
      end
    end
    out_sat <= sat_q;
  end

  assign out_valid = valid_out_q;

  // Correlation loop per polarization
  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    logic valid_corr_q;
    logic [ADC_PAR-1:0][CORR_W-1:0] correlation;
    logic sum_valid;
    logic signed [BLOCK_SUM_W-1:0] block_sum;
    logic signed [ACC_W-1:0] coef_acc;
    logic signed [NEXT_W-1:0] coef_next;
    logic signed [ACC_W+1:0] coef_rounded;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_corr_q <= 1'b0;
      end else begin
        valid_corr_q <= valid_out_q;
      end
    end

    always_ff @(posedge clk) begin
      for (int sample = 0; sample < ADC_PAR; sample ++) begin
        correlation[sample] <= $signed(out_data[2*pol][sample]) *
            $signed(out_data[2*pol+1][sample]);
      end
    end

    scv_sum_tree #(
        .SIGNED(1'b1),
        .N(ADC_PAR),
        .W(CORR_W),
        .LEVELS(TREE_LEVELS),
        .LEVELS_PER_STAGE(1)
    ) u_sum (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(valid_corr_q),
        .in_data(correlation),
        .out_valid(sum_valid),
        .out_sum(block_sum)
    );

    // Saturating accumulate keeps c within [-1, 1)
    assign coef_next = NEXT_W'(coef_acc) + NEXT_W'(block_sum);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        coef_acc <= '0;
      end else if (sum_valid && !hold) begin
        if (coef_next > NEXT_W'(ACC_MAX)) begin
          coef_acc <= ACC_MAX;
        end else if (coef_next < NEXT_W'(ACC_MIN)) begin
          coef_acc <= ACC_MIN;
        end else begin
          coef_acc <= ACC_W'(coef_next);
        end
      end
    end

    assign coef_rounded = ((ACC_W + 2)'(coef_acc) + (ACC_W + 2)'(1 << (ACC_FRAC - COEF_FRAC - 1)))
        >>> (ACC_FRAC - COEF_FRAC);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        coef[pol] <= '0;
      end else if (coef_rounded > (ACC_W + 2)'(COEF_MAX)) begin
        coef[pol] <= COEF_W'(COEF_MAX);
      end else begin
        coef[pol] <= COEF_W'(coef_rounded);
      end
    end
  end

endmodule

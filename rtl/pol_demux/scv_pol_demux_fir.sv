// Butterfly of four complex 9-tap T/2 filters over every lane, with three-multiplier products.
// The captured block and the short taps are registered once more before the products, the taps in
// one copy per group of lanes, so that no tap register drives the multipliers of all lanes. The
// rounding offset enters the k1 adder tree as a constant term, which leaves rounding without a stage
// of its own and keeps the latency at PD_LAT.
module scv_pol_demux_fir
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
#(
    parameter int LANES = 65,
    localparam int EXT = HIST_SAMPLES + 2 * LANES,
    localparam int PRODUCTS = POLS * TAPS
) (
    input logic clk,
    input logic rst_n,

    // Captured block, valid in the cycle after the input
    input logic capture_valid,
    input logic [TAG_W-1:0] capture_tag,
    input scv_flags_t [POLS-1:0][LANES-1:0] capture_flags,
    input logic [POLS-1:0][EXT-1:0][IQ-1:0][SAMPLE_W-1:0] ext_z,
    input logic [POLS-1:0][EXT-1:0][DATA_SUM_W-1:0] ext_sum,

    // Short taps as c, d - c and c + d
    input logic [FILTERS-1:0][TAPS-1:0][SHORT_W-1:0] tap_re,
    input logic [FILTERS-1:0][TAPS-1:0][COEF_SUM_W-1:0] tap_dmc,
    input logic [FILTERS-1:0][TAPS-1:0][COEF_SUM_W-1:0] tap_cpd,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output scv_flags_t [POLS-1:0][LANES-1:0] out_flags,
    output logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] out_data
);

  localparam int TREE_LEVELS = $clog2(PRODUCTS + 1);
  localparam int STAGES = PD_LAT - 2;
  localparam int GROUP_LANES = 8;
  localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam int REIM_W = FIR_SUM_W + 1;
  localparam int ROUND_W = REIM_W - OUT_SHIFT;
  localparam logic signed [ROUND_W-1:0] SYM_MAX = ROUND_W'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] SYM_MIN = -ROUND_W'(1 << (SYM_W - 1));
  localparam logic [FIR_PROD_W-1:0] HALF = FIR_PROD_W'(1 << (OUT_SHIFT - 1));

  logic [STAGES:1] valid_pipe;
  logic [STAGES:1][TAG_W-1:0] tag_pipe;
  scv_flags_t [STAGES:1][POLS-1:0][LANES-1:0] flags_pipe;

  // Valid, tag and flags alongside the data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-1:1], capture_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe   <= {tag_pipe[STAGES-1:1], capture_tag};
    flags_pipe <= {flags_pipe[STAGES-1:1], capture_flags};
  end

  // Block again, one copy for all lanes
  logic [POLS-1:0][EXT-1:0][IQ-1:0][SAMPLE_W-1:0] data_z;
  logic [POLS-1:0][EXT-1:0][DATA_SUM_W-1:0] data_sum;

  always_ff @(posedge clk) begin
    data_z   <= ext_z;
    data_sum <= ext_sum;
  end

  for (genvar p = 0; p < POLS; p++) begin : g_pol

    // Tap copies, one per group of lanes
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      // The copies are equal from reset on, so synthesis would join them back into one register
      // with the full fan-out. The keep attribute holds each copy apart.
      (* keep *) logic [POLS-1:0][TAPS-1:0][SHORT_W-1:0] coef_re;
      (* keep *) logic [POLS-1:0][TAPS-1:0][COEF_SUM_W-1:0] coef_dmc;
      (* keep *) logic [POLS-1:0][TAPS-1:0][COEF_SUM_W-1:0] coef_cpd;

      always_ff @(posedge clk) begin
        for (int q = 0; q < POLS; q++) begin
          coef_re[q]  <= tap_re[p*POLS+q];
          coef_dmc[q] <= tap_dmc[p*POLS+q];
          coef_cpd[q] <= tap_cpd[p*POLS+q];
        end
      end
    end

    for (genvar j = 0; j < LANES; j++) begin : g_lane
      localparam int G = j * GROUPS / LANES;
      logic [PRODUCTS-1:0][FIR_PROD_W-1:0] k1;
      logic [PRODUCTS-1:0][FIR_PROD_W-1:0] k2;
      logic [PRODUCTS-1:0][FIR_PROD_W-1:0] k3;
      logic [FIR_SUM_W-1:0] sum_k1;
      logic [FIR_SUM_W-1:0] sum_k2;
      logic [FIR_SUM_W-1:0] sum_k3;
      logic signed [REIM_W-1:0] acc_re;
      logic signed [REIM_W-1:0] acc_im;
      logic signed [ROUND_W-1:0] round_re;
      logic signed [ROUND_W-1:0] round_im;
      logic [IQ-1:0][SYM_W-1:0] y;

      // Products k1 = c(a+b), k2 = a(d-c), k3 = b(c+d)
      for (genvar q = 0; q < POLS; q++) begin : g_src
        for (genvar i = 0; i < TAPS; i++) begin : g_tap
          localparam int S = 2 * j + i;
          always_ff @(posedge clk) begin
            k1[q*TAPS+i] <= FIR_PROD_W'($signed(
                g_group[G].coef_re[q][i]
            ) * $signed(
                data_sum[q][S]
            ));
            k2[q*TAPS+i] <= FIR_PROD_W'($signed(
                data_z[q][S][RE]
            ) * $signed(
                g_group[G].coef_dmc[q][i]
            ));
            k3[q*TAPS+i] <= FIR_PROD_W'($signed(
                data_z[q][S][IM]
            ) * $signed(
                g_group[G].coef_cpd[q][i]
            ));
          end
        end
      end

      // The k1 tree also adds the rounding offset. No sum comes near the tree's width, so the
      // offset gives the same bits as adding it after Re and Im.
      scv_pol_demux_adder_tree #(
          .TERMS (PRODUCTS + 1),
          .IN_W  (FIR_PROD_W),
          .OUT_W (FIR_SUM_W),
          .LEVELS(TREE_LEVELS)
      ) u_tree_k1 (
          .clk  (clk),
          .terms({HALF, k1}),
          .sum  (sum_k1)
      );

      scv_pol_demux_adder_tree #(
          .TERMS (PRODUCTS),
          .IN_W  (FIR_PROD_W),
          .OUT_W (FIR_SUM_W),
          .LEVELS(TREE_LEVELS)
      ) u_tree_k2 (
          .clk  (clk),
          .terms(k2),
          .sum  (sum_k2)
      );

      scv_pol_demux_adder_tree #(
          .TERMS (PRODUCTS),
          .IN_W  (FIR_PROD_W),
          .OUT_W (FIR_SUM_W),
          .LEVELS(TREE_LEVELS)
      ) u_tree_k3 (
          .clk  (clk),
          .terms(k3),
          .sum  (sum_k3)
      );

      // Re and Im
      always_ff @(posedge clk) begin
        acc_re <= REIM_W'($signed(sum_k1)) - REIM_W'($signed(sum_k3));
        acc_im <= REIM_W'($signed(sum_k1)) + REIM_W'($signed(sum_k2));
      end

      // Round half up and saturate
      assign round_re = ROUND_W'(acc_re >>> OUT_SHIFT);
      assign round_im = ROUND_W'(acc_im >>> OUT_SHIFT);

      assign y[RE] = (round_re > SYM_MAX) ? SYM_W'(SYM_MAX) :
          (round_re < SYM_MIN) ? SYM_W'(SYM_MIN) : SYM_W'(round_re);
      assign y[IM] = (round_im > SYM_MAX) ? SYM_W'(SYM_MAX) :
          (round_im < SYM_MIN) ? SYM_W'(SYM_MIN) : SYM_W'(round_im);

      // Output register holds its block until the next valid one
      always_ff @(posedge clk) begin
        if (valid_pipe[STAGES]) begin
          out_data[p][j] <= y;
        end
      end
    end
  end

  // Copies, products, tree and Re/Im must add up to the fixed latency
  if (2 + TREE_LEVELS + 1 != STAGES) begin : g_latency_check
    $error("FIR pipeline depth does not match PD_LAT");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_pipe[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[STAGES]) begin
      out_tag   <= tag_pipe[STAGES];
      out_flags <= flags_pipe[STAGES];
    end
  end

endmodule

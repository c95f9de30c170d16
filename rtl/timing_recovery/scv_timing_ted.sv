// Gardner timing error detector over every lane pair of a block, both polarizations, I and Q. It sums
// the terms and their magnitudes in trees of two levels per stage, and the magnitude sum gives the lock
// detector a scale that does not depend on the signal level.
module scv_timing_ted
  import scv_pkg::*;
  import scv_timing_pkg::*;
#(
    parameter int LANES = 65,
    localparam int NUM_W = $clog2(LANES + 1),
    localparam int TERMS = POLS * IQ * (LANES - 1),
    localparam int LEVELS = $clog2(TERMS),
    localparam int TREE_STAGES = (LEVELS + 1) / 2
) (
    input logic clk,
    input logic rst_n,
    input logic block_valid,
    input logic [NUM_W-1:0] block_count,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SAMPLE_W-1:0] symbol_sample,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SAMPLE_W-1:0] half_sample,
    input logic [POLS-1:0][LANES-1:0] symbol_sat,
    output logic error_valid,
    output logic signed [ERROR_W-1:0] error,
    output logic [ERROR_W-1:0] spread
);

  localparam int SIZE = 2 ** LEVELS;
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int PRODUCT_W = SAMPLE_W + DIFF_W;

  logic valid_1;
  logic signed [DIFF_W-1:0] diff_1[TERMS];
  logic signed [SAMPLE_W-1:0] half_1[TERMS];
  logic keep_1[TERMS];

  logic valid_2;
  logic signed [PRODUCT_W-1:0] product_2[TERMS];
  logic keep_2[TERMS];

  logic valid_3;
  logic signed [TERM_W-1:0] term_3[SIZE];
  logic [TERM_W-1:0] magnitude_3[SIZE];

  logic [TREE_STAGES-1:0] tree_valid;

  // Symbol differences and pair masks
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int iq = 0; iq < IQ; iq++) begin
        for (int lane = 1; lane < LANES; lane++) begin
          diff_1[(pol*IQ+iq)*(LANES-1)+lane-1] <= DIFF_W'($signed(
              symbol_sample[pol][lane-1][iq]
          )) - DIFF_W'($signed(
              symbol_sample[pol][lane][iq]
          ));
          half_1[(pol*IQ+iq)*(LANES-1)+lane-1] <= $signed(half_sample[pol][lane-1][iq]);
          keep_1[(pol*IQ+iq)*(LANES-1)+lane-1] <= (NUM_W'(lane) < block_count) &&
              !symbol_sat[pol][lane-1] && !symbol_sat[pol][lane];
        end
      end
    end
  end

  // Products
  always_ff @(posedge clk) begin
    for (int index = 0; index < TERMS; index++) begin
      product_2[index] <= PRODUCT_W'(half_1[index]) * PRODUCT_W'(diff_1[index]);
      keep_2[index] <= keep_1[index];
    end
  end

  // Rounded terms and magnitudes. A plain floor would bias every term by half an LSB, and with a
  // large carrier offset that bias outweighs the detector's pull and walks the loop off lock.
  localparam logic signed [PRODUCT_W-1:0] TERM_HALF = PRODUCT_W'(1) <<< (TERM_SHIFT - 1);

  always_ff @(posedge clk) begin
    for (int index = 0; index < SIZE; index++) begin
      logic signed [PRODUCT_W-1:0] scaled;
      if (index < TERMS && keep_2[index]) begin
        scaled = (product_2[index] + TERM_HALF) >>> TERM_SHIFT;
        term_3[index] <= scaled[TERM_W-1:0];
        magnitude_3[index] <= scaled[PRODUCT_W-1] ? TERM_W'(-scaled) : TERM_W'(scaled);
      end else begin
        term_3[index] <= '0;
        magnitude_3[index] <= '0;
      end
    end
  end

  // Valids
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      tree_valid <= '0;
    end else begin
      valid_1 <= block_valid;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      tree_valid <= {tree_valid[TREE_STAGES-2:0], valid_3};
    end
  end

  // Adder trees, registered after every second level and after the last
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int NODES = SIZE >> (level + 1);
    localparam int SUM_W = TERM_W + level + 1;
    logic signed [SUM_W-1:0] error_next[NODES];
    logic [SUM_W-1:0] spread_next[NODES];
    logic signed [SUM_W-1:0] error_sum[NODES];
    logic [SUM_W-1:0] spread_sum[NODES];

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 0) begin : g_leaf
        assign error_next[node]  = SUM_W'(term_3[2*node]) + SUM_W'(term_3[2*node+1]);
        assign spread_next[node] = SUM_W'(magnitude_3[2*node]) + SUM_W'(magnitude_3[2*node+1]);
      end else begin : g_inner
        assign error_next[node] = SUM_W'(g_level[level-1].error_sum[2*node]) +
            SUM_W'(g_level[level-1].error_sum[2*node+1]);
        assign spread_next[node] = SUM_W'(g_level[level-1].spread_sum[2*node]) +
            SUM_W'(g_level[level-1].spread_sum[2*node+1]);
      end
    end

    if (level % 2 == 1 || level == LEVELS - 1) begin : g_register
      always_ff @(posedge clk) begin
        error_sum  <= error_next;
        spread_sum <= spread_next;
      end
    end else begin : g_pass
      assign error_sum  = error_next;
      assign spread_sum = spread_next;
    end
  end

  assign error_valid = tree_valid[TREE_STAGES-1];
  assign error = ERROR_W'(g_level[LEVELS-1].error_sum[0]);
  assign spread = ERROR_W'(g_level[LEVELS-1].spread_sum[0]);

endmodule

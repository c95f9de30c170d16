// Window average of the leaf angles of one polarization, for every output lane of a block. The
// trees share partial averages between neighboring symbols: A1 to A4 span 2, 3, 5 and 9 leaves, and
// the estimate of each lane is one more cell over two A3 or two A4 values picked by N. A partial
// average with no reliable leaf beneath it enters the next cell as unreliable, whatever R its own
// cell gave it, so that averages of saturated symbols never outweigh reliable ones. Each estimate
// goes out with a clean bit, set when a valid reliable leaf lies beneath either of its two halves.
// The A4 value of lane x - 4, which is the estimate that N = 4 gives, leaves beside it with its own
// clean bit for the excursion rule of the narrow windows.
module scv_cpe_tree
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    localparam int LEAVES = LANES + CPE_HISTORY,
    localparam int LEAF_W = 8,
    localparam int ESTIMATE_W = LEAF_W + 5
) (
    input logic clk,
    input logic [LEAVES-1:0][LEAF_W-1:0] leaf,
    input logic [LEAVES-1:0] leaf_reliable,
    input logic [LEAVES-1:0] leaf_valid,
    input logic [3:0] window_n,
    output logic [LANES-1:0][ESTIMATE_W-1:0] estimate,
    output logic [LANES-1:0] estimate_clean,
    output logic [LANES-1:0][ESTIMATE_W-2:0] near_estimate,
    output logic [LANES-1:0] near_clean
);

  localparam int A1_COUNT = LEAVES - 1;
  localparam int A2_COUNT = LEAVES - 2;
  localparam int A3_COUNT = LEAVES - 4;
  localparam int A4_COUNT = LEAVES - 8;
  localparam int SELECT_W = LEAF_W + 4;

  typedef struct packed {
    logic [LEAF_W:0] angle;
    logic reliable;
    logic valid;
  } level1_t;

  typedef struct packed {
    logic [LEAF_W+1:0] angle;
    logic reliable;
    logic valid;
  } level2_t;

  typedef struct packed {
    logic [LEAF_W+2:0] angle;
    logic reliable;
    logic valid;
  } level3_t;

  typedef struct packed {
    logic [SELECT_W-1:0] angle;
    logic reliable;
    logic valid;
  } level4_t;

  level1_t [A1_COUNT-1:0] a1, a1_q;
  level2_t [A2_COUNT-1:0] a2, a2_q;
  level3_t [A3_COUNT-1:0] a3, a3_q, a3_hold_q;
  level4_t [A4_COUNT-1:0] a4, a4_q;
  level4_t [LANES-1:0] left, right, left_q, right_q;
  logic [LANES-1:0][ESTIMATE_W-1:0] final_mean;

  // A reliable leaf lies beneath
  logic [A1_COUNT-1:0] s1, s1_q;
  logic [A2_COUNT-1:0] s2, s2_q;
  logic [A3_COUNT-1:0] s3, s3_q, s3_hold_q;
  logic [A4_COUNT-1:0] s4, s4_q;
  logic [LANES-1:0] left_supported, right_supported, left_supported_q, right_supported_q;
  logic [LANES-1:0] final_valid;
  logic [LANES-1:0] final_reliable;
  logic [LANES-1:0][ESTIMATE_W-2:0] near_q;
  logic [LANES-1:0] near_clean_q;

  // Level A1
  for (genvar j = 0; j < A1_COUNT; j++) begin : g_a1
    scv_cpe_cell #(
        .WIDTH(LEAF_W)
    ) u_cell (
        .a(leaf[j]),
        .a_reliable(leaf_reliable[j]),
        .a_valid(leaf_valid[j]),
        .b(leaf[j+1]),
        .b_reliable(leaf_reliable[j+1]),
        .b_valid(leaf_valid[j+1]),
        .mean(a1[j].angle),
        .mean_reliable(a1[j].reliable),
        .mean_valid(a1[j].valid)
    );
  end

  always_comb begin
    for (int j = 0; j < A1_COUNT; j++) begin
      s1[j] = (leaf_reliable[j] && leaf_valid[j]) || (leaf_reliable[j+1] && leaf_valid[j+1]);
    end
  end

  always_ff @(posedge clk) begin
    a1_q <= a1;
    s1_q <= s1;
  end

  // Level A2
  for (genvar j = 0; j < A2_COUNT; j++) begin : g_a2
    scv_cpe_cell #(
        .WIDTH(LEAF_W + 1)
    ) u_cell (
        .a(a1_q[j].angle),
        .a_reliable(a1_q[j].reliable && s1_q[j]),
        .a_valid(a1_q[j].valid),
        .b(a1_q[j+1].angle),
        .b_reliable(a1_q[j+1].reliable && s1_q[j+1]),
        .b_valid(a1_q[j+1].valid),
        .mean(a2[j].angle),
        .mean_reliable(a2[j].reliable),
        .mean_valid(a2[j].valid)
    );
  end

  always_comb begin
    for (int j = 0; j < A2_COUNT; j++) begin
      s2[j] = s1_q[j] || s1_q[j+1];
    end
  end

  always_ff @(posedge clk) begin
    a2_q <= a2;
    s2_q <= s2;
  end

  // Level A3
  for (genvar j = 0; j < A3_COUNT; j++) begin : g_a3
    scv_cpe_cell #(
        .WIDTH(LEAF_W + 2)
    ) u_cell (
        .a(a2_q[j].angle),
        .a_reliable(a2_q[j].reliable && s2_q[j]),
        .a_valid(a2_q[j].valid),
        .b(a2_q[j+2].angle),
        .b_reliable(a2_q[j+2].reliable && s2_q[j+2]),
        .b_valid(a2_q[j+2].valid),
        .mean(a3[j].angle),
        .mean_reliable(a3[j].reliable),
        .mean_valid(a3[j].valid)
    );
  end

  always_comb begin
    for (int j = 0; j < A3_COUNT; j++) begin
      s3[j] = s2_q[j] || s2_q[j+2];
    end
  end

  always_ff @(posedge clk) begin
    a3_q <= a3;
    s3_q <= s3;
  end

  // Level A4
  for (genvar j = 0; j < A4_COUNT; j++) begin : g_a4
    scv_cpe_cell #(
        .WIDTH(LEAF_W + 3)
    ) u_cell (
        .a(a3_q[j].angle),
        .a_reliable(a3_q[j].reliable && s3_q[j]),
        .a_valid(a3_q[j].valid),
        .b(a3_q[j+4].angle),
        .b_reliable(a3_q[j+4].reliable && s3_q[j+4]),
        .b_valid(a3_q[j+4].valid),
        .mean(a4[j].angle),
        .mean_reliable(a4[j].reliable),
        .mean_valid(a4[j].valid)
    );
  end

  always_comb begin
    for (int j = 0; j < A4_COUNT; j++) begin
      s4[j] = s3_q[j] || s3_q[j+4];
    end
  end

  always_ff @(posedge clk) begin
    a4_q <= a4;
    a3_hold_q <= a3_q;
    s4_q <= s4;
    s3_hold_q <= s3_q;
  end

  // Window select, output lane i sits at leaf i + CPE_LAG
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      left[i] = '0;
      right[i] = '0;
      left_supported[i] = 1'b0;
      right_supported[i] = 1'b0;
      for (int window = CPE_N_MIN; window <= 4; window++) begin
        if (window_n == 4'(window)) begin
          left[i] = '{
              angle: {a3_hold_q[i+CPE_LAG-window].angle, 1'b0},
              reliable: a3_hold_q[i+CPE_LAG-window].reliable,
              valid: a3_hold_q[i+CPE_LAG-window].valid
          };
          right[i] = '{
              angle: {a3_hold_q[i+CPE_LAG+window-4].angle, 1'b0},
              reliable: a3_hold_q[i+CPE_LAG+window-4].reliable,
              valid: a3_hold_q[i+CPE_LAG+window-4].valid
          };
          left_supported[i] = s3_hold_q[i+CPE_LAG-window];
          right_supported[i] = s3_hold_q[i+CPE_LAG+window-4];
        end
      end
      for (int window = 5; window <= CPE_N_MAX; window++) begin
        if (window_n == 4'(window)) begin
          left[i] = a4_q[i+CPE_LAG-window];
          right[i] = a4_q[i+CPE_LAG+window-8];
          left_supported[i] = s4_q[i+CPE_LAG-window];
          right_supported[i] = s4_q[i+CPE_LAG+window-8];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    left_q <= left;
    right_q <= right;
    left_supported_q <= left_supported;
    right_supported_q <= right_supported;
    for (int i = 0; i < LANES; i++) begin
      near_q[i] <= a4_q[i+CPE_LAG-4].angle;
      near_clean_q[i] <= s4_q[i+CPE_LAG-4];
    end
  end

  // Final cell
  for (genvar i = 0; i < LANES; i++) begin : g_final
    scv_cpe_cell #(
        .WIDTH(SELECT_W)
    ) u_cell (
        .a(left_q[i].angle),
        .a_reliable(left_q[i].reliable && left_supported_q[i]),
        .a_valid(left_q[i].valid),
        .b(right_q[i].angle),
        .b_reliable(right_q[i].reliable && right_supported_q[i]),
        .b_valid(right_q[i].valid),
        .mean(final_mean[i]),
        .mean_reliable(final_reliable[i]),
        .mean_valid(final_valid[i])
    );
  end

  // Only the clean bit of the estimate is used after the last cell. Leaves with the burst flag are
  // already unreliable, so a window with a supported half is a clean one, and the hold that follows
  // decides what a window without one puts out.
  // verilator lint_off UNUSEDSIGNAL
  logic [LANES-1:0] unused_reliable;
  logic [LANES-1:0] unused_valid;
  assign unused_reliable = final_reliable;
  assign unused_valid = final_valid;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    estimate <= final_mean;
    estimate_clean <= left_supported_q | right_supported_q;
    near_estimate <= near_q;
    near_clean <= near_clean_q;
  end

endmodule

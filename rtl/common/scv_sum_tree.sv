// Pipelined adder tree over a block of signed or unsigned values, with the same stage count in
// every build because short blocks are padded with zeros to 2**LEVELS leaves
module scv_sum_tree #(
    parameter int N = 16,
    parameter int W = 8,
    parameter int LEVELS = 7,
    parameter int LEVELS_PER_STAGE = 2,
    parameter bit SIGNED = 1'b0,
    localparam int STAGES = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE,
    localparam int SUM_W = W + LEVELS
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [N-1:0][W-1:0] in_data,
    output logic out_valid,
    output logic [SUM_W-1:0] out_sum
);

  localparam int LEAVES = 2 ** LEVELS;

  // Leaves, extended by sign or by zeros
  logic [SUM_W-1:0] leaf[LEAVES];

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    if (i >= N) begin : g_pad
      assign leaf[i] = '0;
    end else if (SIGNED) begin : g_signed
      assign leaf[i] = SUM_W'($signed(in_data[i]));
    end else begin : g_unsigned
      assign leaf[i] = SUM_W'(in_data[i]);
    end
  end

  // Node i adds nodes 2i and 2i+1, node 1 is the root. A node is registered when its
  // height above the leaves is a multiple of LEVELS_PER_STAGE, and the root always is.
  // The sum is the same bit pattern in both signedness modes, so the nodes are plain vectors.
  for (genvar i = 1; i < LEAVES; i++) begin : g_node
    localparam int HEIGHT = LEVELS - $clog2(i + 1) + 1;
    logic [SUM_W-1:0] left;
    logic [SUM_W-1:0] right;
    logic [SUM_W-1:0] value;

    if (2 * i < LEAVES) begin : g_inner
      assign left  = g_node[2*i].value;
      assign right = g_node[2*i+1].value;
    end else begin : g_bottom
      assign left  = leaf[2*i-LEAVES];
      assign right = leaf[2*i+1-LEAVES];
    end

    if (HEIGHT % LEVELS_PER_STAGE == 0 || i == 1) begin : g_reg
      always_ff @(posedge clk) begin
        value <= left + right;
      end
    end else begin : g_comb
      assign value = left + right;
    end
  end

  assign out_sum = g_node[1].value;

  // Valid pipeline
  logic [STAGES-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[STAGES-1];

endmodule

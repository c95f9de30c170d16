// Registered signed adder tree, one add per level; extra levels only delay
module scv_pol_demux_adder_tree #(
    parameter int TERMS  = 18,
    parameter int IN_W   = 23,
    parameter int OUT_W  = 28,
    parameter int LEVELS = $clog2(TERMS)
) (
    input logic clk,
    input logic [TERMS-1:0][IN_W-1:0] terms,
    output logic [OUT_W-1:0] sum
);

  function automatic int nodes_at(input int level);
    int count = TERMS;
    for (int l = 0; l < level; l++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int NODES = nodes_at(level);
    logic signed [OUT_W-1:0] node[NODES];

    if (level == 0) begin : g_leaf
      for (genvar k = 0; k < NODES; k++) begin : g_term
        assign node[k] = OUT_W'($signed(terms[k]));
      end
    end else begin : g_add
      localparam int BELOW = nodes_at(level - 1);
      for (genvar k = 0; k < NODES; k++) begin : g_node
        if (2 * k + 1 < BELOW) begin : g_pair
          always_ff @(posedge clk) begin
            node[k] <= g_level[level-1].node[2*k] + g_level[level-1].node[2*k+1];
          end
        end else begin : g_pass
          always_ff @(posedge clk) begin
            node[k] <= g_level[level-1].node[2*k];
          end
        end
      end
    end
  end

  assign sum = g_level[LEVELS].node[0];

endmodule

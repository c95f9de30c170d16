// Cover points of the phase estimator's trees and unwrapping
module scv_cpe_tree_cover #(
    parameter int LANES = 65,
    parameter int LEAVES = 73,
    parameter int LEAF_W = 8
) (
    input logic clk,
    input logic [LEAVES-1:0][LEAF_W-1:0] leaf,
    input logic [LEAVES-1:0] leaf_valid,
    input logic [LANES-1:0] final_valid,
    input logic [LANES-1:0] supported
);

  default clocking cb @(posedge clk);
  endclocking

  // Two valid leaves exactly half a period apart, which is pi/4 in QPSK (the tie of the cell)
  logic [LEAVES-2:0] tie;

  always_comb begin
    for (int j = 0; j < LEAVES - 1; j++) begin
      tie[j] = leaf_valid[j] && leaf_valid[j+1] && LEAF_W'(leaf[j] - leaf[j+1]) == LEAF_W'(1) << (LEAF_W - 1);
    end
  end

  cell_input_difference_quarter_pi: cover property (|tie);
  window_without_reliable_leaf: cover property (|(final_valid & ~supported));

endmodule

module scv_cpe_unwrap_cover (
    input logic clk,
    input logic rst_n,
    input logic block_valid,
    input logic jump_at_edge,
    input logic wide_step_at_edge
);

  // Armed by the first edge in reset, because $past reads random history before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!armed || !rst_n);

  // Lane 0 against the last symbol of the previous block
  quadrant_jump_at_block_edge: cover property (block_valid && jump_at_edge);
  quarter_step_at_block_edge: cover property (block_valid && wide_step_at_edge);

endmodule

module scv_cpe_hold_cover (
    input logic clk,
    input logic rst_n,
    input logic block_valid,
    input logic held_at_edge,
    input logic held_before_reliable
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Lane 0 without support takes the estimate carried from an earlier block
  estimate_held_from_previous_block: cover property (block_valid && held_at_edge);
  unsupported_before_first_estimate: cover property (block_valid && held_before_reliable);

endmodule

module scv_cpe_lean_cover (
    input logic clk,
    input logic rst_n,
    input logic block_valid,
    input logic run_from_previous_block,
    input logic limit_at_floor
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Lanes 0 to 2 flagged by a run that started in the previous block
  lean_run_across_block_edge: cover property (block_valid && run_from_previous_block);
  lean_limit_at_floor: cover property (block_valid && limit_at_floor);

endmodule
